module dtau_frame_count (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  dtau_pkg::dtau_link_t [1:0] link_tx,
    output logic                 [3:0] word_o,  // index of the word on link_tx
    output logic                 [4:0] sent_o   // valid candidates of both links up to it
);

  import dtau_pkg::*;

  localparam int unsigned FirstCandWord = 2;
  localparam int unsigned LastCandWord = 7;

  // FRAME POSITION AND SENT CANDIDATES
  logic [3:0] word_q;  // index of the next word
  logic [4:0] sent_q;

  assign word_o = link_tx[0].sof ? '0 : word_q;

  always_comb begin
    sent_o = link_tx[0].sof ? '0 : sent_q;
    if (link_tx[0].valid && word_o >= FirstCandWord && word_o <= LastCandWord) begin
      sent_o = sent_o + 5'(link_tx[0].data[CandValidBit]) + 5'(link_tx[1].data[CandValidBit]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      sent_q <= '0;
    end else if (link_tx[0].valid) begin
      word_q <= word_o + 1'b1;
      sent_q <= sent_o;
    end
  end

endmodule

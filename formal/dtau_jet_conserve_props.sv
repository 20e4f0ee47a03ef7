module dtau_jet_conserve_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input dtau_pkg::dtau_link_t [1:0] link_tx
);

  import dtau_pkg::*;

  localparam int unsigned SummaryWord = 8;
  localparam int unsigned FirstCandWord = 2;
  localparam int unsigned LastCandWord = 7;

  // FRAME POSITION AND SENT JETS
  logic [3:0] word_q;  // index of the next word
  logic [4:0] sent_q;
  logic [3:0] word;
  logic [4:0] sent;

  assign word = link_tx[0].sof ? '0 : word_q;

  always_comb begin
    sent = link_tx[0].sof ? '0 : sent_q;
    if (link_tx[0].valid && word >= FirstCandWord && word <= LastCandWord) begin
      sent = sent + 5'(link_tx[0].data[CandValidBit]) + 5'(link_tx[1].data[CandValidBit]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      sent_q <= '0;
    end else if (link_tx[0].valid) begin
      word_q <= word + 1'b1;
      sent_q <= sent;
    end
  end

  // SUMMARY FIELDS
  logic [JetCountBits-1:0] jets;
  logic [             4:0] overflow;

  assign jets     = link_tx[0].data[6:0];
  assign overflow = link_tx[0].data[18:14];

  always_comb begin
    if (rst_ni && link_tx[0].valid && word == SummaryWord) begin
      jets_conserved : assert (8'(jets) == 8'(sent) + 8'(overflow));
      jets_sent_first :
      assert (8'(sent) == ((8'(jets) < 8'(Cfg.NumOut)) ? 8'(jets) : 8'(Cfg.NumOut)));
    end
  end

endmodule

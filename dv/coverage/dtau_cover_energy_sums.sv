// Cover point of a bank swap while the jet sums take an older crossing.
module dtau_cover_energy_sums (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             xing_valid_i,  // newest crossing at the tower sums
    input logic             xing_bank_i,
    input logic             jet_valid_i,
    input logic [1:0][31:0] jet_word_i,
    input logic             jet_bank_i     // crossing of the jet pairs
);

  localparam int unsigned ValidBit = dtau_pkg::CandValidBit;

  logic seen_q;
  logic newest_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q        <= 1'b0;
      newest_bank_q <= 1'b0;
    end else if (xing_valid_i) begin
      seen_q        <= 1'b1;
      newest_bank_q <= xing_bank_i;
    end
  end

  // A newer crossing already carries the other bank, and this pair still
  // reads HT_THR and the coefficients of its own.
  c_sums_commit_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      jet_valid_i && seen_q && jet_bank_i != newest_bank_q &&
      (jet_word_i[0][ValidBit] || jet_word_i[1][ValidBit]));

endmodule

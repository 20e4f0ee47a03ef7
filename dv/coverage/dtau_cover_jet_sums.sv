// Cover points of the jet sums at the HT threshold.
module dtau_cover_jet_sums (
    input logic clk_i,
    input logic rst_ni,
    input logic stage_i,  // pair in the threshold stage
    input logic [1:0] jet_i,
    input logic [1:0][dtau_pkg::JetCalEtBits-1:0] et_i,
    input logic [dtau_pkg::HtThrBits-1:0] ht_thr_i  // of the crossing bank
);

  logic at_threshold;

  assign at_threshold = (jet_i[0] && et_i[0] == ht_thr_i) || (jet_i[1] && et_i[1] == ht_thr_i);

  c_sums_ht_threshold_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stage_i && at_threshold);

endmodule

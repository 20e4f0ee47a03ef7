module dtau_ditau_best #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input logic                                                                    clk_i,
    input logic                                                                    rst_ni,
    input logic                                                                    xing_start_i,
    input dtau_pkg::dtau_tag_t                                                     xing_tag_i,
    input dtau_pkg::dtau_pair_rule_t [                       1:0]                  rule_i,
    input logic                                                                    tau_valid_i,
    input logic                      [              PairBits-1:0]                  tau_index_i,
    input logic                      [                       1:0][     31:0]       tau_word_i,
    input logic                      [dtau_pkg::NumExchLanes-1:0][Pairs-1:0][31:0] lane_tau_i,
    input logic                      [dtau_pkg::NumExchLanes-1:0]                  lane_used_i
);

  import dtau_pkg::*;

  // BANK AS HELD BY THE EXCHANGE, R + 49 TO R + 58
  dtau_tag_t held_tag;

  dtau_held_tag u_held_tag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_start_i(xing_start_i),
      .xing_tag_i  (xing_tag_i),
      .tag_o       (held_tag)
  );

  logic                     pair_valid;
  logic [             31:0] lead;
  logic [             31:0] sub;
  logic [PairCountBits-1:0] count;
  logic [      Dr2Bits-1:0] dr2;

  dtau_ditau #(
      .Cfg(Cfg)
  ) u_ditau (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_start_i(xing_start_i),
      .bank_i      (held_tag.bank),
      .rule_i      (rule_i),
      .tau_valid_i (tau_valid_i),
      .tau_index_i (tau_index_i),
      .tau_word_i  (tau_word_i),
      .lane_tau_i  (lane_tau_i),
      .lane_used_i (lane_used_i),
      .pair_valid_o(pair_valid),
      .lead_o      (lead),
      .sub_o       (sub),
      .count_o     (count),
      .dr2_o       (dr2)
  );

  // ENVIRONMENT AND PROPERTIES
  dtau_ditau_env u_env (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_start_i(xing_start_i),
      .xing_tag_i  (xing_tag_i),
      .rule_i      (rule_i),
      .tau_valid_i (tau_valid_i),
      .tau_index_i (tau_index_i),
      .tau_word_i  (tau_word_i),
      .lane_tau_i  (lane_tau_i)
  );

  dtau_ditau_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_start_i(xing_start_i),
      .xing_tag_i  (xing_tag_i),
      .rule_i      (rule_i),
      .tau_word_i  (tau_word_i),
      .lane_tau_i  (lane_tau_i),
      .lane_used_i (lane_used_i),
      .pair_valid_o(pair_valid),
      .lead_o      (lead),
      .sub_o       (sub),
      .count_o     (count),
      .dr2_o       (dr2)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

module dtau_ditau_boundary #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2),
    localparam int unsigned Lanes = dtau_pkg::NumExchLanes
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 xing_start_i,
    input dtau_pkg::dtau_tag_t                                  xing_tag_i,
    input dtau_pkg::dtau_pair_rule_t [     1:0]                 rule_i,
    input logic                      [     1:0]                 tau_valid_i,  // region below, above
    input logic                      [     1:0][PairBits-1:0]   tau_index_i,
    input logic                      [     1:0][     1:0][31:0] tau_word_i,
    input logic                      [     1:0][Pairs-1:0][1:0][31:0] far_tau_i,  // lanes facing away
    input logic                      [     1:0][Lanes-1:0]      lane_used_i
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

  // OWN TAUS OF BOTH REGIONS
  logic [14:1]                       start_q;
  logic [1:0][Pairs-1:0][1:0][31:0] own_pair_q;
  logic [1:0][NumOut-1:0][31:0]     own;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[13:1], xing_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Pairs; k++) begin
      if (start_q[1+k]) own_pair_q[0][k] <= tau_word_i[0];
      if (start_q[1+k]) own_pair_q[1][k] <= tau_word_i[1];
    end
  end

  always_comb begin
    for (int region = 0; region < 2; region++) begin
      for (int rank = 0; rank < NumOut; rank++) begin
        own[region][rank] = own_pair_q[region][rank%Pairs][rank/Pairs];
      end
    end
  end

  // EXCHANGE WIRING
  // Link 0 of a region carries ranks 0 to Pairs - 1 and link 1 the rest.
  // The region below takes the taus above on lanes 2 and 3, the region
  // above takes the taus below on lanes 0 and 1.
  logic [1:0][Lanes-1:0][Pairs-1:0][31:0] lane_tau;

  always_comb begin
    for (int k = 0; k < Pairs; k++) begin
      for (int link = 0; link < 2; link++) begin
        lane_tau[0][link][k]   = far_tau_i[0][k][link];
        lane_tau[0][2+link][k] = own[1][link*Pairs+k];
        lane_tau[1][link][k]   = own[0][link*Pairs+k];
        lane_tau[1][2+link][k] = far_tau_i[1][k][link];
      end
    end
  end

  // TWO FINDERS
  for (genvar region = 0; region < 2; region++) begin : gen_region
    dtau_ditau #(
        .Cfg(Cfg)
    ) u_ditau (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .xing_start_i(xing_start_i),
        .bank_i      (held_tag.bank),
        .rule_i      (rule_i),
        .tau_valid_i (tau_valid_i[region]),
        .tau_index_i (tau_index_i[region]),
        .tau_word_i  (tau_word_i[region]),
        .lane_tau_i  (lane_tau[region]),
        .lane_used_i (lane_used_i[region]),
        .pair_valid_o(),
        .lead_o      (),
        .sub_o       (),
        .count_o     (),
        .dr2_o       ()
    );

    dtau_ditau_env u_env (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .xing_start_i(xing_start_i),
        .xing_tag_i  (xing_tag_i),
        .rule_i      (rule_i),
        .tau_valid_i (tau_valid_i[region]),
        .tau_index_i (tau_index_i[region]),
        .tau_word_i  (tau_word_i[region]),
        .lane_tau_i  (lane_tau[region])
    );
  end

  // PROPERTIES
  dtau_ditau_boundary_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_start_i(xing_start_i),
      .xing_bank_i (xing_tag_i.bank),
      .rule_i      (rule_i),
      .tau_word_i  (tau_word_i),
      .own_i       (own),
      .fold_sel_i  (gen_region[0].u_ditau.fold_sel),
      .below_pass_i(gen_region[0].u_ditau.lane_pass_q),
      .above_pass_i(gen_region[1].u_ditau.lane_pass_q)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

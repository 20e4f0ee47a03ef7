module dtau_ditau_boundary_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned Lanes = dtau_pkg::NumExchLanes
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  xing_start_i,
    input logic                                                  xing_bank_i,
    input dtau_pkg::dtau_pair_rule_t [     1:0]                  rule_i,
    input logic                      [     1:0][     1:0][31:0]  tau_word_i,
    input logic                      [     1:0][NumOut-1:0][31:0] own_i,  // region below, above
    input logic                      [ Pairs-1:0]                fold_sel_i,
    input logic                      [ Lanes-1:0][NumOut-1:0]    below_pass_i,
    input logic                      [ Lanes-1:0][NumOut-1:0]    above_pass_i
);

  import dtau_pkg::*;
  import dtau_ditau_rule_pkg::*;

  localparam int unsigned TestFirst = 7;  // R + 52, after the start at R + 45

  // OWN TAUS IN THE CORE
  // The specification places every own tau in a core row.
  for (genvar region = 0; region < 2; region++) begin : g_region
    for (genvar link = 0; link < 2; link++) begin : g_link
      always_comb begin
        if (tau_word_i[region][link][CandValidBit]) begin
          own_tau_in_core :
          assume (int'(tau_word_i[region][link][CandPhiLsb+:PhiIdxBits]) < CoreRows);
        end
      end
    end
  end

  // RULE OF THE CROSSING
  logic [TestFirst:1] start_q;
  logic               bank_q;
  dtau_pair_rule_t    rule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[TestFirst-1:1], xing_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (xing_start_i) bank_q <= xing_bank_i;
    if (start_q[TestFirst]) rule_q <= rule_i[bank_q];
  end

  // PAIR RESULTS OF BOTH FINDERS
  logic [Pairs-1:0][Lanes-1:0][NumOut-1:0] below_at_q;
  logic [Pairs-1:0][Lanes-1:0][NumOut-1:0] above_at_q;
  logic [Pairs-1:0][Lanes-1:0][NumOut-1:0] below_at;
  logic [Pairs-1:0][Lanes-1:0][NumOut-1:0] above_at;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Pairs; k++) begin
      if (fold_sel_i[k]) begin
        below_at_q[k] <= below_pass_i;
        above_at_q[k] <= above_pass_i;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < Pairs; k++) begin
      below_at[k] = fold_sel_i[k] ? below_pass_i : below_at_q[k];
      above_at[k] = fold_sel_i[k] ? above_pass_i : above_at_q[k];
    end
  end

  // PROPERTIES
  // Tau j above meets the region below on lane 2 + j / Pairs in fold cycle
  // j % Pairs, and tau i below meets the region above on lane i / Pairs in
  // fold cycle i % Pairs.
  for (genvar below = 0; below < NumOut; below++) begin : g_below
    for (genvar above = 0; above < NumOut; above++) begin : g_above
      always_comb begin
        if (rst_ni && fold_sel_i[Pairs-1]) begin
          pair_found_once :
          assert (2'(below_at[above%Pairs][2+above/Pairs][below]) +
                  2'(above_at[below%Pairs][below/Pairs][above]) ==
                  2'(boundary_qualifies(own_i[0][below], own_i[1][above], rule_q)));
        end
      end
    end
  end

endmodule

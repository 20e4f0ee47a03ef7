// Cover points of the di-tau pair finder result.
module dtau_cover_ditau #(
    parameter int unsigned MaxCount = 354
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                last_test_i,   // last pair test of a crossing
    input dtau_pkg::dtau_pair_rule_t           rule_i,        // rule of the tests
    input logic                                pair_valid_i,
    input logic [1:0]                          sub_source_i,
    input logic [dtau_pkg::PairCountBits-1:0]  count_i,
    input logic [dtau_pkg::Dr2Bits-1:0]        dr2_i
);

  import dtau_pkg::*;

  // RULE OF THE CROSSING
  // The next crossing may take the other bank before the result, so the
  // rule is held from the last test.
  dtau_pair_rule_t rule_q;
  logic            pair_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_q <= '0;
    end else if (last_test_i) begin
      rule_q <= rule_i;
    end
  end

  assign pair_found = pair_valid_i && count_i != '0;

  // SOURCES OF THE BEST PAIR
  c_no_pair :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_valid_i && count_i == '0);

  c_own_own :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pair_found && sub_source_i == SourceOwn);

  c_own_below :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pair_found && sub_source_i == SourceBelow);

  c_own_above :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pair_found && sub_source_i == SourceAbove);

  // WORKING POINTS
  c_lead_wp_none :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_found && rule_q.wp_lead == 2'd0);

  c_lead_wp_loose :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_found && rule_q.wp_lead == 2'd1);

  c_lead_wp_tight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_found && rule_q.wp_lead == 2'd2);

  c_lead_wp_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_found && rule_q.wp_lead == 2'd3);

  c_sub_wp_none :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_found && rule_q.wp_sub == 2'd0);

  c_sub_wp_loose :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_found && rule_q.wp_sub == 2'd1);

  c_sub_wp_tight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_found && rule_q.wp_sub == 2'd2);

  c_sub_wp_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_found && rule_q.wp_sub == 2'd3);

  // DR2 WINDOW EDGES
  c_dr2_at_min :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pair_found && dr2_i == Dr2Bits'(rule_q.dr2_min));

  c_dr2_at_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pair_found && dr2_i == Dr2Bits'(rule_q.dr2_max));

  // LARGEST COUNT
  c_count_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pair_valid_i && 32'(count_i) == MaxCount);

endmodule

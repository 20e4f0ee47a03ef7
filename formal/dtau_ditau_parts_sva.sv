module dtau_ditau_parts_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned RankBits = $clog2(Cfg.NumOut),
    localparam int unsigned Testers = Cfg.NumOut - 1,
    localparam int unsigned Lanes = dtau_pkg::NumExchLanes
) (
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    input logic                                                          xing_start_i,
    input logic                      [1:0][31:0]                         tau_word_i,
    input logic                      [Lanes-1:0][Pairs-1:0][31:0]        lane_tau_i,
    input logic                      [Lanes-1:0]                         lane_used_i,
    input logic                                                          pair_valid_o,
    input logic                      [31:0]                              lead_o,
    input logic                      [31:0]                              sub_o,
    input logic                      [dtau_pkg::PairCountBits-1:0]       count_o,
    input logic                      [dtau_pkg::Dr2Bits-1:0]             dr2_o,
    input logic                      [Pairs-1:0]                         test_sel,
    input logic                      [Pairs-1:0]                         fold_sel,
    input dtau_pkg::dtau_pair_rule_t                                     rule,
    input logic                      [NumOut-1:0][31:0]                  own_q,
    input logic                      [Lanes-1:0][31:0]                   lane_word,
    input logic                      [Lanes-1:0][31:0]                   lane_word_q,
    input logic                      [Lanes-1:0][NumOut-1:0]             lane_pass_q,
    input logic [Lanes-1:0][NumOut-1:0][dtau_pkg::Dr2Bits-1:0]           lane_dr2_q,
    input logic                      [Testers-1:0]                       own_pass_q,
    input logic                      [Testers-1:0][dtau_pkg::Dr2Bits-1:0] own_dr2_q,
    input logic                      [Testers-1:0][2*RankBits-1:0]       own_order_of_q,
    input logic [Lanes:0][dtau_pkg::CalEtBits+6+dtau_pkg::EtaIdxBits+RankBits+64+dtau_pkg::Dr2Bits:0] best_q
);

  import dtau_pkg::*;
  import dtau_ditau_rule_pkg::*;

  localparam int unsigned TestFirst = 7;  // R + 52, after the start at R + 45
  localparam int unsigned ResultDelay = 14;  // R + 59

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // SCHEDULE
  for (genvar k = 0; k < Pairs; k++) begin : g_cycle
    test_on_time :
    assert property (xing_start_i |-> ##(TestFirst + k) test_sel[k]);

    test_only_on_time :
    assert property (test_sel[k] |-> $past(xing_start_i, TestFirst + k));

    fold_on_time :
    assert property (test_sel[k] |=> fold_sel[k]);

    fold_only_on_time :
    assert property (fold_sel[k] |-> $past(test_sel[k]));
  end

  // INPUTS OF THE TESTS
  // Own pair p comes at R + 46 + p, so 6 - p cycles before the first test.
  logic [TestFirst-1:1][1:0][31:0] tau_word_q;
  logic [   NumOut-1:0]     [31:0] own_due;

  always_ff @(posedge clk_i) begin
    tau_word_q <= {tau_word_q[TestFirst-2:1], tau_word_i};
  end

  for (genvar rank = 0; rank < NumOut; rank++) begin : g_own_due
    assign own_due[rank] = tau_word_q[TestFirst-1-rank%Pairs][rank/Pairs];
  end

  own_set_tested :
  assert property (test_sel[0] |-> own_q == own_due);

  own_set_held :
  assert property (test_sel[0] |=> $stable(own_q) [* Pairs]);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_word
    for (genvar k = 0; k < Pairs; k++) begin : g_cycle
      lane_word_tested :
      assert property (test_sel[k] |-> lane_word[lane] == lane_tau_i[lane][k]);
    end
  end

  for (genvar lead = 1; lead < NumOut; lead++) begin : g_reverse
    for (genvar sub = 0; sub < lead; sub++) begin : g_sub
      own_reverse_fails :
      assert property (test_sel != '0 |-> !qualifies(own_q[lead], own_q[sub], 2'd1, rule));
    end
  end

  // PAIR TESTS
  lane_word_folded :
  assert property (test_sel != '0 |=> lane_word_q == $past(lane_word));

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    for (genvar rank = 0; rank < NumOut; rank++) begin : g_rank
      lane_pair_rule :
      assert property (test_sel != '0 |=> lane_pass_q[lane][rank] == qualifies(
          $past(own_q[rank]), $past(lane_word[lane]), lane_source(lane), $past(rule)
      ));

      lane_pair_dr2 :
      assert property (test_sel != '0 |=> lane_dr2_q[lane][rank] == Dr2Bits'(distance(
          $past(own_q[rank]), $past(lane_word[lane]), lane_source(lane)
      )));
    end
  end

  for (genvar tester = 0; tester < Testers; tester++) begin : g_tester
    logic [RankBits-1:0] lead;
    logic [RankBits-1:0] sub;

    assign lead = own_order_of_q[tester][RankBits-1:0];
    assign sub  = own_order_of_q[tester][2*RankBits-1:RankBits];

    own_pair_ordered :
    assert property (fold_sel != '0 |-> lead < sub && 32'(sub) < NumOut);

    own_pair_rule :
    assert property (fold_sel != '0 |-> own_pass_q[tester] == qualifies(
        own_q[lead], own_q[sub], 2'd1, $past(rule)
    ));

    own_pair_dr2 :
    assert property (fold_sel != '0 |-> own_dr2_q[tester] == Dr2Bits'(distance(
        own_q[lead], own_q[sub], 2'd1
    )));
  end

  // OWN PLAN
  logic [NumOut-1:0][NumOut-1:0][3:0] met_q;
  logic [NumOut-1:0][NumOut-1:0][3:0] met;
  logic [NumOut-1:0][NumOut-1:0][3:0] met_once;

  always_comb begin
    met = fold_sel[0] ? '0 : met_q;
    for (int tester = 0; tester < Testers; tester++) begin
      met[own_order_of_q[tester][RankBits-1:0]][own_order_of_q[tester][2*RankBits-1:RankBits]] += 4'd1;
    end
    for (int lead = 0; lead < NumOut; lead++) begin
      for (int sub = 0; sub < NumOut; sub++) met_once[lead][sub] = 4'(lead < sub);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fold_sel != '0) met_q <= met;
  end

  own_plan_complete :
  assert property (fold_sel[Pairs-1] |-> met == met_once);

  // FOLD
  logic [PairCountBits-1:0] count_ref;
  logic [             31:0] lead_ref;
  logic [             31:0] sub_ref;
  logic [      Dr2Bits-1:0] dr2_ref;
  logic                     chosen_found;
  logic                     chosen_beaten;
  logic [    Lanes:0]       part_found;
  logic [    Lanes:0]       part_top;
  logic                     result_found;
  logic                     result_top;
  logic [    Lanes-1:0]     lane_first_tie;
  logic                     result_first_tie;

  dtau_ditau_fold_ref #(
      .Cfg(Cfg)
  ) u_ref (
      .clk_i           (clk_i),
      .fold_sel        (fold_sel),
      .lead_o          (lead_o),
      .sub_o           (sub_o),
      .dr2_o           (dr2_o),
      .lane_used_i     (lane_used_i),
      .own_q           (own_q),
      .lane_word_q     (lane_word_q),
      .lane_pass_q     (lane_pass_q),
      .lane_dr2_q      (lane_dr2_q),
      .own_pass_q      (own_pass_q),
      .own_dr2_q       (own_dr2_q),
      .own_order_of_q  (own_order_of_q),
      .best_q          (best_q),
      .count_ref       (count_ref),
      .lead_ref        (lead_ref),
      .sub_ref         (sub_ref),
      .dr2_ref         (dr2_ref),
      .chosen_found    (chosen_found),
      .chosen_beaten   (chosen_beaten),
      .part_found      (part_found),
      .part_top        (part_top),
      .result_found    (result_found),
      .result_top      (result_top),
      .lane_first_tie  (lane_first_tie),
      .result_first_tie(result_first_tie)
  );

  result_is_available_part :
  assert property (pair_valid_o |-> result_found);

  result_above_parts :
  assert property (pair_valid_o |-> result_top);

  result_first_of_ties :
  assert property (pair_valid_o |-> result_first_tie);

  for (genvar part = 0; part <= Lanes; part++) begin : g_part
    partial_is_folded_pair :
    assert property (pair_valid_o |-> part_found[part]);

    partial_above_its_pairs :
    assert property (pair_valid_o |-> part_top[part]);
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_part_tie
    partial_first_of_ties :
    assert property (pair_valid_o |-> lane_first_tie[lane]);
  end

  fold_count_of_pairs :
  assert property (pair_valid_o |-> count_o == count_ref);

  fold_best_qualifies :
  assert property (pair_valid_o |-> count_o == '0 || chosen_found);

  fold_none_above_best :
  assert property (pair_valid_o |-> count_o == '0 || !chosen_beaten);

  fold_best_as_ranked :
  assert property (pair_valid_o |-> lead_o == lead_ref && sub_o == sub_ref && dr2_o == dr2_ref);

endmodule

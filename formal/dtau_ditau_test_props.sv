module dtau_ditau_test_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned RankBits = $clog2(Cfg.NumOut),
    localparam int unsigned Testers = Cfg.NumOut - 1,
    localparam int unsigned Lanes = dtau_pkg::NumExchLanes
) (
    input logic                                                           clk_i,
    input logic                                                           rst_ni,
    input logic                                                           xing_start_i,
    input logic                      [   1:0][                31:0]       tau_word_i,
    input logic                      [Lanes-1:0][       Pairs-1:0][31:0] lane_tau_i,
    input logic                                                           pair_valid_o,
    input logic                      [Pairs-1:0]                          test_sel,
    input logic                      [Pairs-1:0]                          fold_sel,
    input dtau_pkg::dtau_pair_rule_t                                      rule,
    input logic                      [NumOut-1:0][                31:0]   own_q,
    input logic                      [Lanes-1:0][                 31:0]   lane_word,
    input logic                      [Lanes-1:0][                 31:0]   lane_word_q,
    input logic                      [Lanes-1:0][          NumOut-1:0]    lane_pass_q,
    input logic [Lanes-1:0][NumOut-1:0][dtau_pkg::Dr2Bits-1:0]            lane_dr2_q,
    input logic                      [Testers-1:0]                        own_pass_q,
    input logic                      [Testers-1:0][dtau_pkg::Dr2Bits-1:0] own_dr2_q,
    input logic                      [Testers-1:0][      2*RankBits-1:0]  own_order_of_q
);

  import dtau_pkg::*;
  import dtau_ditau_rule_pkg::*;

  localparam int unsigned TestFirst = 7;  // R + 52, after the start at R + 45
  localparam int unsigned ResultDelay = 14;  // R + 59

  // CROSSING HISTORY
  logic [ResultDelay:1] start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[ResultDelay-1:1], xing_start_i};
    end
  end

  // OWN SET OF THE CROSSING
  logic [Pairs-1:0][1:0][31:0] own_pair_q;
  logic [NumOut-1:0][31:0]     own_set_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Pairs; k++) begin
      if (start_q[1+k]) own_pair_q[k] <= tau_word_i;
    end
    if (start_q[Pairs+1]) begin
      for (int rank = 0; rank < NumOut; rank++) begin
        own_set_q[rank] <= own_pair_q[rank%Pairs][rank/Pairs];
      end
    end
  end

  // WORDS UNDER TEST
  logic            [NumOut-1:0][31:0] tested_own_q;
  logic            [ Lanes-1:0][31:0] tested_word_q;
  dtau_pair_rule_t                    tested_rule_q;

  always_ff @(posedge clk_i) begin
    tested_own_q  <= own_q;
    tested_word_q <= lane_word;
    tested_rule_q <= rule;
  end

  // SCHEDULE
  for (genvar k = 0; k < Pairs; k++) begin : g_cycle
    always_comb begin
      if (rst_ni) begin
        test_on_time : assert (test_sel[k] == start_q[TestFirst+k]);
        fold_on_time : assert (fold_sel[k] == start_q[TestFirst+k+1]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      result_on_time : assert (pair_valid_o == start_q[ResultDelay]);
    end
  end

  // INPUTS OF THE TESTS
  logic [Lanes-1:0][31:0] lane_word_due;

  always_comb begin
    lane_word_due = '0;
    for (int k = 0; k < Pairs; k++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (test_sel[k]) lane_word_due[lane] = lane_tau_i[lane][k];
      end
    end
  end

  always_comb begin
    if (rst_ni && test_sel != '0) begin
      own_set_tested : assert (own_q == own_set_q);
      lane_word_tested : assert (lane_word == lane_word_due);
    end
  end

  for (genvar lead = 1; lead < NumOut; lead++) begin : g_reverse
    for (genvar sub = 0; sub < lead; sub++) begin : g_sub
      always_comb begin
        if (rst_ni && test_sel != '0) begin
          own_reverse_fails : assert (!qualifies(own_q[lead], own_q[sub], 2'd1, rule));
        end
      end
    end
  end

  // PAIR TESTS
  // Each registered result is the rule applied to the words of the cycle
  // before, and the fold reads those words.
  always_comb begin
    if (rst_ni && fold_sel != '0) begin
      own_set_folded : assert (own_q == tested_own_q);
      lane_word_folded : assert (lane_word_q == tested_word_q);
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    for (genvar rank = 0; rank < NumOut; rank++) begin : g_rank
      always_comb begin
        if (rst_ni && fold_sel != '0) begin
          lane_pair_rule :
          assert (lane_pass_q[lane][rank] == qualifies(
              tested_own_q[rank], tested_word_q[lane], lane_source(lane), tested_rule_q
          ));
          lane_pair_dr2 :
          assert (lane_dr2_q[lane][rank] == Dr2Bits'(distance(
              tested_own_q[rank], tested_word_q[lane], lane_source(lane)
          )));
        end
      end
    end
  end

  for (genvar tester = 0; tester < Testers; tester++) begin : g_tester
    logic [RankBits-1:0] lead;
    logic [RankBits-1:0] sub;

    assign lead = own_order_of_q[tester][RankBits-1:0];
    assign sub  = own_order_of_q[tester][2*RankBits-1:RankBits];

    always_comb begin
      if (rst_ni && fold_sel != '0) begin
        own_pair_ordered : assert (lead < sub && 32'(sub) < NumOut);
        own_pair_rule :
        assert (own_pass_q[tester] == qualifies(
            tested_own_q[lead], tested_own_q[sub], 2'd1, tested_rule_q
        ));
        own_pair_dr2 :
        assert (own_dr2_q[tester] == Dr2Bits'(distance(
            tested_own_q[lead], tested_own_q[sub], 2'd1
        )));
      end
    end
  end

  // OWN PLAN
  // Over the fold cycles of a crossing the testers meet every pair of
  // ranks exactly once.
  logic [NumOut-1:0][NumOut-1:0][1:0] met_q;
  logic [NumOut-1:0][NumOut-1:0][1:0] met;

  always_comb begin
    met = fold_sel[0] ? '0 : met_q;
    for (int tester = 0; tester < Testers; tester++) begin
      logic [RankBits-1:0] lead;
      logic [RankBits-1:0] sub;
      lead = own_order_of_q[tester][RankBits-1:0];
      sub  = own_order_of_q[tester][2*RankBits-1:RankBits];
      if (met[lead][sub] != 2'd3) met[lead][sub] = met[lead][sub] + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fold_sel != '0) met_q <= met;
  end

  logic [NumOut-1:0][NumOut-1:0][1:0] met_once;

  always_comb begin
    for (int lead = 0; lead < NumOut; lead++) begin
      for (int sub = 0; sub < NumOut; sub++) met_once[lead][sub] = 2'(lead < sub);
    end
    if (rst_ni && fold_sel[Pairs-1]) begin
      own_plan_complete : assert (met == met_once);
    end
  end

endmodule

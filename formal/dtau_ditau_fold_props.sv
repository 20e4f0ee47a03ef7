module dtau_ditau_fold_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned RankBits = $clog2(Cfg.NumOut),
    localparam int unsigned Testers = Cfg.NumOut - 1,
    localparam int unsigned Lanes = dtau_pkg::NumExchLanes
) (
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    input logic                      [Pairs-1:0]                         fold_sel,
    input logic                                                          pair_valid_o,
    input logic                      [31:0]                              lead_o,
    input logic                      [31:0]                              sub_o,
    input logic                      [dtau_pkg::PairCountBits-1:0]       count_o,
    input logic                      [dtau_pkg::Dr2Bits-1:0]             dr2_o,
    input logic                      [Lanes-1:0]                         lane_used_i,
    input logic                      [NumOut-1:0][31:0]                  own_q,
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

  // PAIR RESULTS AS FOLDED
  // The proof cuts the pair results free, so they are held only to what
  // the pair rule implies: both legs valid, the neighbour leg below the own
  // leg in key order.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    for (genvar rank = 0; rank < NumOut; rank++) begin : g_rank
      always_comb begin
        if (rst_ni && fold_sel != '0 && lane_pass_q[lane][rank]) begin
          lane_pass_legs :
          assume (own_q[rank][31] && lane_word_q[lane][31] && key_above(
              own_q[rank], 2'd1, lane_word_q[lane], lane_source(lane)
          ));
        end
      end
    end
  end

  for (genvar tester = 0; tester < Testers; tester++) begin : g_tester
    always_comb begin
      if (rst_ni && fold_sel != '0 && own_pass_q[tester]) begin
        own_pass_legs :
        assume (own_q[own_order_of_q[tester][RankBits-1:0]][31] &&
                own_q[own_order_of_q[tester][2*RankBits-1:RankBits]][31]);
      end
    end
  end

  // BEST AND COUNT OF THE FOLDED PAIRS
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

  // PROPERTIES
  // The count and the partials, then the result from the partials. The
  // ranking order is a lexicographic order, so a pair below its partial and
  // a partial below the result leave the pair below the result.
  always_comb begin
    if (rst_ni && pair_valid_o) begin
      fold_count_of_pairs : assert (count_o == count_ref);
      result_is_available_part : assert (result_found);
      result_above_parts : assert (result_top);
      result_first_of_ties : assert (result_first_tie);
    end
  end

  for (genvar part = 0; part <= Lanes; part++) begin : g_part
    always_comb begin
      if (rst_ni && pair_valid_o) begin
        partial_is_folded_pair : assert (part_found[part]);
        partial_above_its_pairs : assert (part_top[part]);
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_part_tie
    always_comb begin
      if (rst_ni && pair_valid_o) begin
        partial_first_of_ties : assert (lane_first_tie[lane]);
      end
    end
  end

endmodule

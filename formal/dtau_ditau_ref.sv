module dtau_ditau_ref #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2
) (
    input logic [NumOut-1:0][31:0] own_i,
    input logic [dtau_pkg::NumExchLanes-1:0][Pairs-1:0][31:0] lane_i,
    input logic [dtau_pkg::NumExchLanes-1:0] used_i,
    input dtau_pkg::dtau_pair_rule_t rule_i,
    input logic [31:0] lead_i,  // pair under test
    input logic [31:0] sub_i,
    input logic [dtau_pkg::Dr2Bits-1:0] dr2_i,
    output logic [dtau_pkg::PairCountBits-1:0] count_o,
    output logic [31:0] lead_o,  // best pair
    output logic [31:0] sub_o,
    output logic [dtau_pkg::Dr2Bits-1:0] dr2_o,
    output logic found_o,  // pair under test qualifies
    output logic beaten_o  // a qualifying pair ranks above it
);

  import dtau_pkg::*;
  import dtau_ditau_rule_pkg::*;

  // ALL PAIRS
  // Pairs are visited own first, then by lane and word, and a later pair
  // takes over only when it ranks strictly above, so ties go to the lower
  // lane and word.
  always_comb begin
    logic [PairCountBits-1:0] count;
    logic any;
    logic [31:0] best_lead;
    logic [31:0] best_sub;
    logic [1:0] best_source;
    logic [1:0] test_source;

    count = 0;
    any = 1'b0;
    best_lead = '0;
    best_sub = '0;
    best_source = 2'd0;
    found_o = 1'b0;
    beaten_o = 1'b0;
    dr2_o = '0;
    test_source = sub_i[1:0];

    for (int lead = 0; lead < NumOut; lead++) begin
      for (int sub = 0; sub < NumOut; sub++) begin
        if (sub != lead && qualifies(own_i[lead], own_i[sub], 2'd1, rule_i)) begin
          count++;
          if (!any || ranks_above(
                  own_i[lead], own_i[sub], 2'd1, best_lead, best_sub, best_source
              )) begin
            best_lead = own_i[lead];
            best_sub = own_i[sub];
            best_source = 2'd1;
          end
          any = 1'b1;
          if (lead_i == leg(
                  own_i[lead], 2'd1
              ) && sub_i == leg(
                  own_i[sub], 2'd1
              ) && square_t'(dr2_i) == distance(
                  own_i[lead], own_i[sub], 2'd1
              )) begin
            found_o = 1'b1;
          end
          if (ranks_above(own_i[lead], own_i[sub], 2'd1, lead_i, sub_i, test_source)) begin
            beaten_o = 1'b1;
          end
        end
      end
    end

    for (int lane = 0; lane < NumExchLanes; lane++) begin
      for (int word = 0; word < Pairs; word++) begin
        for (int lead = 0; lead < NumOut; lead++) begin
          logic [1:0] source;
          source = lane < NumExchLanes / 2 ? 2'd2 : 2'd3;
          if (used_i[lane] && qualifies(own_i[lead], lane_i[lane][word], source, rule_i)) begin
            count++;
            if (!any || ranks_above(
                    own_i[lead], lane_i[lane][word], source, best_lead, best_sub, best_source
                )) begin
              best_lead = own_i[lead];
              best_sub = lane_i[lane][word];
              best_source = source;
            end
            any = 1'b1;
            if (lead_i == leg(
                    own_i[lead], 2'd1
                ) && sub_i == leg(
                    lane_i[lane][word], source
                ) && square_t'(dr2_i) == distance(
                    own_i[lead], lane_i[lane][word], source
                )) begin
              found_o = 1'b1;
            end
            if (ranks_above(
                    own_i[lead], lane_i[lane][word], source, lead_i, sub_i, test_source
                )) begin
              beaten_o = 1'b1;
            end
          end
        end
      end
    end

    count_o = count;
    lead_o  = any ? leg(best_lead, 2'd1) : '0;
    sub_o   = any ? leg(best_sub, best_source) : '0;
    if (any) dr2_o = Dr2Bits'(distance(best_lead, best_sub, best_source));
  end

endmodule

module dtau_ditau_fold_ref #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned RankBits = $clog2(Cfg.NumOut),
    localparam int unsigned Testers = Cfg.NumOut - 1,
    localparam int unsigned Lanes = dtau_pkg::NumExchLanes
) (
    input logic                                                          clk_i,
    input logic                      [Pairs-1:0]                         fold_sel,
    input logic                      [31:0]                              lead_o,
    input logic                      [31:0]                              sub_o,
    input logic                      [dtau_pkg::Dr2Bits-1:0]             dr2_o,
    input logic                      [Lanes-1:0]                         lane_used_i,
    input logic                      [NumOut-1:0][31:0]                  own_q,
    input logic                      [Lanes-1:0][31:0]                   lane_word_q,
    input logic                      [Lanes-1:0][NumOut-1:0]             lane_pass_q,
    input logic [Lanes-1:0][NumOut-1:0][dtau_pkg::Dr2Bits-1:0]           lane_dr2_q,
    input logic                      [Testers-1:0]                       own_pass_q,
    input logic                      [Testers-1:0][dtau_pkg::Dr2Bits-1:0] own_dr2_q,
    input logic                      [Testers-1:0][2*RankBits-1:0]       own_order_of_q,
    output logic                     [dtau_pkg::PairCountBits-1:0]       count_ref,
    output logic                     [31:0]                              lead_ref,
    output logic                     [31:0]                              sub_ref,
    output logic                     [dtau_pkg::Dr2Bits-1:0]             dr2_ref,
    output logic                                                         chosen_found,  // result is a folded pair
    output logic                                                         chosen_beaten  // a folded pair ranks above it
);

  import dtau_pkg::*;
  import dtau_ditau_rule_pkg::*;

  // PAIR RESULTS OF EACH FOLD CYCLE
  logic [Pairs-1:0][NumOut-1:0][31:0]                  own_at_q;
  logic [Pairs-1:0][ Lanes-1:0][31:0]                  word_at_q;
  logic [Pairs-1:0][ Lanes-1:0][NumOut-1:0]            lane_pass_at_q;
  logic [Pairs-1:0][ Lanes-1:0][NumOut-1:0][Dr2Bits-1:0] lane_dr2_at_q;
  logic [Pairs-1:0][Testers-1:0]                       own_pass_at_q;
  logic [Pairs-1:0][Testers-1:0][Dr2Bits-1:0]          own_dr2_at_q;
  logic [Pairs-1:0][Testers-1:0][2*RankBits-1:0]       own_order_at_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Pairs; k++) begin
      if (fold_sel[k]) begin
        own_at_q[k]       <= own_q;
        word_at_q[k]      <= lane_word_q;
        lane_pass_at_q[k] <= lane_pass_q;
        lane_dr2_at_q[k]  <= lane_dr2_q;
        own_pass_at_q[k]  <= own_pass_q;
        own_dr2_at_q[k]   <= own_dr2_q;
        own_order_at_q[k] <= own_order_of_q;
      end
    end
  end

  // BEST AND COUNT OF THE FOLDED PAIRS
  // Own pairs first, then by lane, word and leading rank, and a later pair
  // takes over only when it ranks strictly above.
  always_comb begin
    logic any;
    logic [31:0] best_lead;
    logic [31:0] best_sub;
    logic [1:0] best_source;

    count_ref = '0;
    any = 1'b0;
    best_lead = '0;
    best_sub = '0;
    best_source = 2'd0;
    dr2_ref = '0;
    chosen_found = 1'b0;
    chosen_beaten = 1'b0;

    for (int k = 0; k < Pairs; k++) begin
      for (int tester = 0; tester < Testers; tester++) begin
        logic [31:0] lead;
        logic [31:0] sub;
        lead = own_at_q[k][own_order_at_q[k][tester][RankBits-1:0]];
        sub  = own_at_q[k][own_order_at_q[k][tester][2*RankBits-1:RankBits]];
        if (own_pass_at_q[k][tester]) begin
          count_ref++;
          if (!any || ranks_above(lead, sub, 2'd1, best_lead, best_sub, best_source)) begin
            best_lead = lead;
            best_sub = sub;
            best_source = 2'd1;
            dr2_ref = own_dr2_at_q[k][tester];
          end
          any = 1'b1;
          if (lead_o == leg(lead, 2'd1) && sub_o == leg(sub, 2'd1) &&
              dr2_o == own_dr2_at_q[k][tester]) begin
            chosen_found = 1'b1;
          end
          if (ranks_above(lead, sub, 2'd1, lead_o, sub_o, sub_o[1:0])) chosen_beaten = 1'b1;
        end
      end
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      for (int k = 0; k < Pairs; k++) begin
        for (int rank = 0; rank < NumOut; rank++) begin
          logic [31:0] lead;
          logic [31:0] sub;
          logic [ 1:0] source;
          lead   = own_at_q[k][rank];
          sub    = word_at_q[k][lane];
          source = lane_source(lane);
          if (lane_used_i[lane] && lane_pass_at_q[k][lane][rank]) begin
            count_ref++;
            if (!any || ranks_above(lead, sub, source, best_lead, best_sub, best_source)) begin
              best_lead = lead;
              best_sub = sub;
              best_source = source;
              dr2_ref = lane_dr2_at_q[k][lane][rank];
            end
            any = 1'b1;
            if (lead_o == leg(lead, 2'd1) && sub_o == leg(sub, source) &&
                dr2_o == lane_dr2_at_q[k][lane][rank]) begin
              chosen_found = 1'b1;
            end
            if (ranks_above(lead, sub, source, lead_o, sub_o, sub_o[1:0])) chosen_beaten = 1'b1;
          end
        end
      end
    end

    lead_ref = any ? leg(best_lead, 2'd1) : '0;
    sub_ref  = any ? leg(best_sub, best_source) : '0;
  end

endmodule

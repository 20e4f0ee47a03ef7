module dtau_ditau_fold_ref #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned RankBits = $clog2(Cfg.NumOut),
    localparam int unsigned Testers = Cfg.NumOut - 1,
    localparam int unsigned Lanes = dtau_pkg::NumExchLanes,
    localparam int unsigned KeyBits = dtau_pkg::CalEtBits + 6 + dtau_pkg::EtaIdxBits,
    localparam int unsigned BestBits = 1 + KeyBits + RankBits + 64 + dtau_pkg::Dr2Bits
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
    input logic                      [Lanes:0][BestBits-1:0]             best_q,  // partials, own first
    output logic                     [dtau_pkg::PairCountBits-1:0]       count_ref,
    output logic                     [31:0]                              lead_ref,
    output logic                     [31:0]                              sub_ref,
    output logic                     [dtau_pkg::Dr2Bits-1:0]             dr2_ref,
    output logic                                                         chosen_found,  // result is a folded pair
    output logic                                                         chosen_beaten,  // a folded pair ranks above it
    output logic                     [Lanes:0]                           part_found,  // partial is a folded pair of its part
    output logic                     [Lanes:0]                           part_top,  // no folded pair of the part above it
    output logic                                                         result_found,  // result is an available partial
    output logic                                                         result_top,  // no available partial above it
    output logic                     [Lanes-1:0]                         lane_first_tie,  // partial is the first pair of its rank
    output logic                                                         result_first_tie  // result is the first partial of its rank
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

  // PARTIALS
  // The fold keeps one best pair per part, and the result picks among the
  // parts. Each step is checked on its own, so the order of pairs is only
  // ever compared one step at a time.
  typedef struct packed {
    logic                any;
    logic [KeyBits-1:0]  key;
    logic [RankBits-1:0] rank;
    logic [31:0]         lead;
    logic [31:0]         sub;
    logic [Dr2Bits-1:0]  dr2;
  } best_t;

  best_t [Lanes:0] best;
  logic  [Lanes:0] avail;

  assign best     = best_q;
  assign avail[0] = best[0].any;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_avail
    assign avail[1+lane] = best[1+lane].any && lane_used_i[lane];
  end

  always_comb begin
    logic any;
    logic in_set;
    logic [1:0] source;

    // Own part
    any = 1'b0;
    in_set = 1'b0;
    part_top[0] = 1'b1;
    for (int k = 0; k < Pairs; k++) begin
      for (int tester = 0; tester < Testers; tester++) begin
        logic [31:0] lead;
        logic [31:0] sub;
        lead = own_at_q[k][own_order_at_q[k][tester][RankBits-1:0]];
        sub  = own_at_q[k][own_order_at_q[k][tester][2*RankBits-1:RankBits]];
        if (own_pass_at_q[k][tester]) begin
          any = 1'b1;
          if (best[0].lead == lead && best[0].sub == sub && best[0].dr2 == own_dr2_at_q[k][tester])
            in_set = 1'b1;
          if (ranks_above(lead, sub, 2'd1, best[0].lead, best[0].sub, 2'd1)) part_top[0] = 1'b0;
        end
      end
    end
    part_found[0] = best[0].any == any && (!any || in_set);

    // Lane parts
    for (int lane = 0; lane < Lanes; lane++) begin
      any = 1'b0;
      in_set = 1'b0;
      source = lane_source(lane);
      part_top[1+lane] = 1'b1;
      for (int k = 0; k < Pairs; k++) begin
        for (int rank = 0; rank < NumOut; rank++) begin
          if (lane_pass_at_q[k][lane][rank]) begin
            any = 1'b1;
            if (best[1+lane].lead == own_at_q[k][rank] && best[1+lane].sub == word_at_q[k][lane] &&
                best[1+lane].dr2 == lane_dr2_at_q[k][lane][rank]) begin
              in_set = 1'b1;
            end
            if (ranks_above(own_at_q[k][rank], word_at_q[k][lane], source, best[1+lane].lead,
                            best[1+lane].sub, source)) begin
              part_top[1+lane] = 1'b0;
            end
          end
        end
      end
      part_found[1+lane] = best[1+lane].any == any && (!any || in_set);
    end

    // Result
    result_found = avail == '0 && lead_o == '0 && sub_o == '0 && dr2_o == '0;
    result_top = 1'b1;
    for (int part = 0; part <= Lanes; part++) begin
      source = part == 0 ? 2'd1 : lane_source(part - 1);
      if (avail[part]) begin
        if (lead_o == leg(best[part].lead, 2'd1) && sub_o == leg(best[part].sub, source) &&
            dr2_o == best[part].dr2) begin
          result_found = 1'b1;
        end
        if (ranks_above(best[part].lead, best[part].sub, source, lead_o, sub_o, sub_o[1:0])) begin
          result_top = 1'b0;
        end
      end
    end
  end

  // TIES
  // Of equal pairs the lower part wins, own first, and within a lane the
  // lower word. The first pair that does not rank below the partial or the
  // result must be that partial or result. Own pairs never tie, because the
  // valid own taus have distinct keys.
  always_comb begin
    logic open;
    logic [1:0] source;

    for (int lane = 0; lane < Lanes; lane++) begin
      open = 1'b1;
      source = lane_source(lane);
      lane_first_tie[lane] = 1'b1;
      for (int k = 0; k < Pairs; k++) begin
        for (int rank = 0; rank < NumOut; rank++) begin
          if (open && lane_pass_at_q[k][lane][rank] &&
              !ranks_above(best[1+lane].lead, best[1+lane].sub, source, own_at_q[k][rank],
                           word_at_q[k][lane], source)) begin
            open = 1'b0;
            lane_first_tie[lane] = best[1+lane].lead == own_at_q[k][rank] &&
                best[1+lane].sub == word_at_q[k][lane] &&
                best[1+lane].dr2 == lane_dr2_at_q[k][lane][rank];
          end
        end
      end
    end

    open = 1'b1;
    result_first_tie = 1'b1;
    for (int part = 0; part <= Lanes; part++) begin
      source = part == 0 ? 2'd1 : lane_source(part - 1);
      if (open && avail[part] &&
          !ranks_above(lead_o, sub_o, sub_o[1:0], best[part].lead, best[part].sub, source)) begin
        open = 1'b0;
        result_first_tie = lead_o == leg(best[part].lead, 2'd1) &&
            sub_o == leg(best[part].sub, source) && dr2_o == best[part].dr2;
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

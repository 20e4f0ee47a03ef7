// Best di-tau pair with an own leading leg, and the count of qualifying pairs.
module dtau_ditau #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic xing_start_i,  // cycle R + 45
    input logic bank_i,  // held from R + 49 to R + 58, read from R + 52 to R + 52 + Pairs - 1
    input dtau_pkg::dtau_pair_rule_t [1:0] rule_i,  // by bank, last read at R + 52 + Pairs - 1
    input logic tau_valid_i,  // own pair k at R + 46 + k
    input logic [PairBits-1:0] tau_index_i,  // ranks k and k + Pairs
    input logic [1:0][31:0] tau_word_i,
    input logic [dtau_pkg::NumExchLanes-1:0][Pairs-1:0][31:0] lane_tau_i,  // word k at R + 52 + k
    input logic [dtau_pkg::NumExchLanes-1:0] lane_used_i,  // cycle R + 59
    output logic pair_valid_o,  // cycle R + 59
    output logic [31:0] lead_o,
    output logic [31:0] sub_o,
    output logic [dtau_pkg::PairCountBits-1:0] count_o,
    output logic [dtau_pkg::Dr2Bits-1:0] dr2_o
);

  import dtau_pkg::*;

  localparam int unsigned NumOut = Cfg.NumOut;
  localparam int unsigned RankBits = $clog2(NumOut);
  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned OwnTesters = NumOut - 1;  // own pairs tested per cycle
  localparam int unsigned OwnPairs = NumOut * (NumOut - 1) / 2;
  localparam int unsigned MaxCount = OwnPairs + NumExchLanes * Pairs * NumOut;
  localparam int unsigned OwnCountBits = $clog2(OwnPairs + 1);
  localparam int unsigned LaneCountBits = $clog2(Pairs * NumOut + 1);
  localparam int unsigned RelPhiBits = 6;  // signed, -8 to 15 in the full build
  localparam int unsigned KeyBits = CalEtBits + RelPhiBits + EtaIdxBits;
  localparam int unsigned Parts = NumExchLanes + 1;  // own, then lanes 0 to 3

  // Schedule, in cycles after the release. Bit d of start_q is high in
  // R + StartCycle + 1 + d.
  localparam int unsigned StartCycle = OutputOffset - 1;
  localparam int unsigned LaneWordOut = 52;  // lane word 0 shown
  localparam int unsigned LastTest = LaneWordOut + Pairs - 1;
  localparam int unsigned ResultCycle = 59;
  localparam int unsigned TestTap = LaneWordOut - StartCycle - 1;
  localparam int unsigned FoldTap = TestTap + 1;
  localparam int unsigned ResultTap = ResultCycle - StartCycle - 1;
  localparam int unsigned ScheduleBits = ResultTap + 1;
  localparam int unsigned ScheduleIndexBits = $clog2(ScheduleBits);

  typedef logic signed [RelPhiBits-1:0] rel_phi_t;
  typedef logic [KeyBits-1:0] key_t;

  // Best pair of one source so far
  typedef struct packed {
    logic                any;
    key_t                key;   // sub-leading leg
    logic [RankBits-1:0] rank;  // leading leg
    logic [31:0]         lead;
    logic [31:0]         sub;
    logic [Dr2Bits-1:0]  dr2;
  } best_t;

  typedef struct packed {
    logic               apart;
    logic [Dr2Bits-1:0] dr2;
  } geometry_t;

  // KEYS AND TESTS
  // Each helper reads a few fields of a whole word or rule.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int lane_offset(int unsigned lane);
    return lane < NumExchLanes / 2 ? -int'(CoreRows) : int'(CoreRows);
  endfunction

  function automatic dtau_leg_source_e lane_source(int unsigned lane);
    return lane < NumExchLanes / 2 ? SourceBelow : SourceAbove;
  endfunction

  function automatic rel_phi_t rel_phi(logic [31:0] word, int offset);
    return rel_phi_t'({1'b0, word[CandPhiLsb+:PhiIdxBits]}) + rel_phi_t'(offset);
  endfunction

  // Greater ET first, then lower relative phi, then lower eta
  function automatic key_t key_of(logic [31:0] word, rel_phi_t phi);
    return {
      word[CandEtLsb+:CalEtBits],
      phi[RelPhiBits-1],
      ~phi[RelPhiBits-2:0],
      ~word[CandEtaLsb+:EtaIdxBits]
    };
  endfunction

  function automatic logic leg_passes(logic [31:0] word, logic [CalEtBits-1:0] thr, logic [1:0] wp);
    logic [1:0] isolation;
    isolation = {word[CandTightBit], word[CandLooseBit]};
    return word[CandValidBit] && word[CandEtLsb+:CalEtBits] > thr && (wp & ~isolation) == '0;
  endfunction

  // Both merged legs of two regions must be further apart.
  function automatic geometry_t geometry(logic [31:0] lead, logic [31:0] sub, rel_phi_t lead_phi,
                                         rel_phi_t sub_phi, logic neighbour);
    logic      [EtaIdxBits-1:0] lead_eta;
    logic      [EtaIdxBits-1:0] sub_eta;
    logic      [EtaIdxBits-1:0] deta;
    rel_phi_t                   phi_diff;
    logic      [RelPhiBits-1:0] dphi;
    logic      [   Dr2Bits-1:0] deta_wide;
    logic      [   Dr2Bits-1:0] dphi_wide;
    logic                       both_merged;
    geometry_t                  geo;
    lead_eta = lead[CandEtaLsb+:EtaIdxBits];
    sub_eta = sub[CandEtaLsb+:EtaIdxBits];
    deta = lead_eta > sub_eta ? lead_eta - sub_eta : sub_eta - lead_eta;
    phi_diff = lead_phi - sub_phi;
    dphi = phi_diff[RelPhiBits-1] ? -phi_diff : phi_diff;
    deta_wide = Dr2Bits'(deta);
    dphi_wide = Dr2Bits'(dphi);
    both_merged = neighbour && lead[CandQMergedBit] && sub[CandQMergedBit];
    geo.apart = (32'(deta) > MergeEtaReach || 32'(dphi) > Cfg.MergeRows) &&
        (!both_merged || 32'(deta) > CrossEtaReach || 32'(dphi) > CrossPhiReach);
    geo.dr2 = deta_wide * deta_wide + dphi_wide * dphi_wide;
    return geo;
  endfunction

  function automatic logic dr2_inside(logic [Dr2Bits-1:0] dr2, dtau_pair_rule_t rule);
    return dr2 >= Dr2Bits'(rule.dr2_min) && dr2 <= Dr2Bits'(rule.dr2_max);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // OWN PAIR PLAN
  // Round r of a round-robin over the NumOut ranks pairs rank NumOut - 1
  // with r and (r + m) with (r - m) modulo NumOut - 1, for m = 1 to
  // Pairs - 1. Test cycle c takes match c of every round, and its testers
  // are ordered by sub-leading rank, then leading rank, so the lowest
  // qualifying tester holds the best own pair of the cycle.
  function automatic int unsigned own_match(int unsigned round, int unsigned cycle);
    int unsigned first;
    int unsigned second;
    if (cycle == 0) begin
      first  = round;
      second = NumOut - 1;
    end else begin
      first  = (round + cycle) % (NumOut - 1);
      second = (round + NumOut - 1 - cycle) % (NumOut - 1);
    end
    if (first < second) return second * NumOut + first;
    return first * NumOut + second;
  endfunction

  function automatic int unsigned own_plan(int unsigned cycle, int unsigned tester, bit want_sub);
    int unsigned code;
    code = 0;
    for (int unsigned round = 0; round < NumOut - 1; round++) begin
      int unsigned place;
      place = 0;
      for (int unsigned other = 0; other < NumOut - 1; other++) begin
        if (own_match(other, cycle) < own_match(round, cycle)) place++;
      end
      if (place == tester) code = own_match(round, cycle);
    end
    return want_sub ? code / NumOut : code % NumOut;
  endfunction

  // SCHEDULE
  logic [ScheduleBits-1:0] start_q;
  logic [       Pairs-1:0] test_sel;
  logic [       Pairs-1:0] fold_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[ScheduleBits-2:0], xing_start_i};
    end
  end

  assign test_sel     = start_q[TestTap+:Pairs];
  assign fold_sel     = start_q[FoldTap+:Pairs];
  assign pair_valid_o = start_q[ResultTap];

  // OWN TAUS
  // Pair k of the next crossing arrives from R + 56, so the whole set is
  // loaded at once with the last pair and held for the tests.
  logic [Pairs-1:0][1:0][31:0] own_in_q;
  logic [NumOut-1:0][   31:0] own_q;

  always_ff @(posedge clk_i) begin
    if (tau_valid_i) own_in_q[tau_index_i] <= tau_word_i;
    if (tau_valid_i && 32'(tau_index_i) == Pairs - 1) begin
      for (int rank = 0; rank < NumOut; rank++) begin
        if (rank % Pairs == Pairs - 1) own_q[rank] <= tau_word_i[rank/Pairs];
        else own_q[rank] <= own_in_q[rank%Pairs][rank/Pairs];
      end
    end
  end

  // LEG TESTS
  dtau_pair_rule_t                          rule;
  logic            [      NumOut-1:0]       own_lead_ok;
  logic            [      NumOut-1:0]       own_sub_ok;
  key_t            [      NumOut-1:0]       own_key;
  rel_phi_t        [      NumOut-1:0]       own_phi;
  rel_phi_t        [NumExchLanes-1:0]       lane_phi;
  logic            [NumExchLanes-1:0]       lane_sub_ok;
  logic            [NumExchLanes-1:0][31:0] lane_word;
  key_t            [NumExchLanes-1:0]       lane_key;

  assign rule = rule_i[bank_i];

  always_comb begin
    for (int rank = 0; rank < NumOut; rank++) begin
      own_lead_ok[rank] = leg_passes(own_q[rank], rule.thr, rule.wp_lead);
      own_sub_ok[rank]  = leg_passes(own_q[rank], rule.thr, rule.wp_sub);
      own_phi[rank]     = rel_phi(own_q[rank], 0);
      own_key[rank]     = key_of(own_q[rank], own_phi[rank]);
    end

    for (int lane = 0; lane < NumExchLanes; lane++) begin
      lane_word[lane] = '0;
      for (int cycle = 0; cycle < Pairs; cycle++) begin
        lane_word[lane] = lane_word[lane] | ({32{test_sel[cycle]}} & lane_tau_i[lane][cycle]);
      end
      lane_sub_ok[lane] = leg_passes(lane_word[lane], rule.thr, rule.wp_sub);
      lane_phi[lane]    = rel_phi(lane_word[lane], lane_offset(lane));
      lane_key[lane]    = key_of(lane_word[lane], lane_phi[lane]);
    end
  end

  // NEIGHBOUR PAIR TESTERS
  // Word k of every lane meets all own taus in R + 52 + k, before the lane
  // has judged its frame.
  logic [NumExchLanes-1:0][NumOut-1:0]              lane_pass_q;
  logic [NumExchLanes-1:0][NumOut-1:0][Dr2Bits-1:0] lane_dr2_q;
  logic [NumExchLanes-1:0][      31:0]              lane_word_q;
  key_t [NumExchLanes-1:0]                          lane_key_q;

  for (genvar lane = 0; lane < NumExchLanes; lane++) begin : gen_lane_test
    for (genvar rank = 0; rank < NumOut; rank++) begin : gen_rank
      geometry_t geo;
      logic      legs_pass;

      assign geo = geometry(own_q[rank], lane_word[lane], own_phi[rank], lane_phi[lane], 1'b1);
      assign legs_pass = own_lead_ok[rank] && lane_sub_ok[lane] && own_key[rank] > lane_key[lane];

      always_ff @(posedge clk_i) begin
        lane_pass_q[lane][rank] <= legs_pass && geo.apart && dr2_inside(geo.dr2, rule);
        lane_dr2_q[lane][rank]  <= geo.dr2;
      end
    end

    always_ff @(posedge clk_i) begin
      lane_word_q[lane] <= lane_word[lane];
      lane_key_q[lane]  <= lane_key[lane];
    end
  end

  // OWN PAIR TESTERS
  logic [OwnTesters-1:0][2*RankBits-1:0] own_order_of_q;  // sub-leading rank, leading rank
  logic [OwnTesters-1:0]                 own_pass_q;
  logic [OwnTesters-1:0][   Dr2Bits-1:0] own_dr2_q;

  for (genvar tester = 0; tester < OwnTesters; tester++) begin : gen_own_test
    logic      [     Pairs-1:0][          31:0] lead_at;
    logic      [     Pairs-1:0][          31:0] sub_at;
    logic      [     Pairs-1:0]                 ok_at;
    logic      [     Pairs-1:0][2*RankBits-1:0] order_at;
    logic      [          31:0]                 lead;
    logic      [          31:0]                 sub;
    logic      [2*RankBits-1:0]                 order;
    geometry_t                                  geo;

    for (genvar cycle = 0; cycle < Pairs; cycle++) begin : gen_cycle
      localparam int unsigned LeadRank = own_plan(cycle, tester, 1'b0);
      localparam int unsigned SubRank = own_plan(cycle, tester, 1'b1);

      assign order_at[cycle] = {2 * RankBits{test_sel[cycle]}} &
          {RankBits'(SubRank), RankBits'(LeadRank)};
      assign lead_at[cycle] = {32{test_sel[cycle]}} & own_q[LeadRank];
      assign sub_at[cycle] = {32{test_sel[cycle]}} & own_q[SubRank];
      assign ok_at[cycle] = test_sel[cycle] && own_lead_ok[LeadRank] && own_sub_ok[SubRank];
    end

    always_comb begin
      lead  = '0;
      sub   = '0;
      order = '0;
      for (int cycle = 0; cycle < Pairs; cycle++) begin
        lead  = lead | lead_at[cycle];
        sub   = sub | sub_at[cycle];
        order = order | order_at[cycle];
      end
    end

    assign geo = geometry(lead, sub, rel_phi(lead, 0), rel_phi(sub, 0), 1'b0);

    always_ff @(posedge clk_i) begin
      own_pass_q[tester] <= ok_at != '0 && geo.apart && dr2_inside(geo.dr2, rule);
      own_dr2_q[tester] <= geo.dr2;
      own_order_of_q[tester] <= order;
    end
  end

  // LANE PARTIALS
  // The first qualifying rank is the best leading leg of the word. A later
  // word replaces the partial only with a strictly greater pair, so equal
  // keys go to the lower word.
  best_t [NumExchLanes-1:0]                    lane_best_q;
  logic  [NumExchLanes-1:0][LaneCountBits-1:0] lane_count_q;
  logic                                        folding;
  logic                                        first_fold;

  assign folding    = fold_sel != '0;
  assign first_fold = fold_sel[0];

  for (genvar lane = 0; lane < NumExchLanes; lane++) begin : gen_lane_fold
    best_t cand;
    logic  better;

    always_comb begin
      cand     = '0;
      cand.any = lane_pass_q[lane] != '0;
      cand.key = lane_key_q[lane];
      cand.sub = lane_word_q[lane];
      for (int rank = NumOut - 1; rank >= 0; rank--) begin
        if (lane_pass_q[lane][rank]) begin
          cand.rank = RankBits'(rank);
          cand.lead = own_q[rank];
          cand.dr2  = lane_dr2_q[lane][rank];
        end
      end
      better = cand.any && (!lane_best_q[lane].any ||
          {cand.key, ~cand.rank} > {lane_best_q[lane].key, ~lane_best_q[lane].rank});
    end

    always_ff @(posedge clk_i) begin
      if (folding && (first_fold || better)) lane_best_q[lane] <= cand;
      if (folding) begin
        lane_count_q[lane] <= (first_fold ? '0 : lane_count_q[lane]) +
            LaneCountBits'($countones(lane_pass_q[lane]));
      end
    end
  end

  // OWN PARTIAL
  // Own taus come in key order, so sub-leading and leading ranks order the
  // own pairs without a key compare.
  best_t                    own_best_q;
  logic  [  2*RankBits-1:0] own_order_q;  // sub-leading rank, leading rank
  logic  [OwnCountBits-1:0] own_count_q;
  best_t                    own_cand;
  logic  [  2*RankBits-1:0] own_cand_order;
  logic  [    RankBits-1:0] own_lead_rank;
  logic  [    RankBits-1:0] own_sub_rank;
  logic                     own_better;

  always_comb begin
    own_cand       = '0;
    own_cand_order = '0;
    own_cand.any   = own_pass_q != '0;
    for (int tester = OwnTesters - 1; tester >= 0; tester--) begin
      if (own_pass_q[tester]) begin
        own_cand.dr2   = own_dr2_q[tester];
        own_cand_order = own_order_of_q[tester];
      end
    end

    // A rank past the last own tau can only stand in a tester register
    // before its first load. It reads zero there instead of x, and the data
    // is zeroed rather than the rank so that the select lines of the read
    // stay short.
    own_lead_rank = own_cand_order[RankBits-1:0];
    own_sub_rank  = own_cand_order[2*RankBits-1:RankBits];
    own_cand.lead = 32'(own_lead_rank) < NumOut ? own_q[own_lead_rank] : '0;
    own_cand.sub  = 32'(own_sub_rank) < NumOut ? own_q[own_sub_rank] : '0;
    own_cand.rank = own_lead_rank;
    own_cand.key  = key_of(own_cand.sub, rel_phi(own_cand.sub, 0));
    own_better    = own_cand.any && (!own_best_q.any || own_cand_order < own_order_q);
  end

  always_ff @(posedge clk_i) begin
    if (folding && (first_fold || own_better)) begin
      own_best_q  <= own_cand;
      own_order_q <= own_cand_order;
    end
    if (folding) begin
      own_count_q <= (first_fold ? '0 : own_count_q) + OwnCountBits'($countones(own_pass_q));
    end
  end

  // RESULT
  // The lane checks end in this cycle, so only here do the used bits gate
  // the partials. The pairwise orders come straight from the partial
  // registers. Equal pairs go to the lower part, own first.
  best_t [Parts-1:0]            part;
  logic  [Parts-1:0]            avail;
  logic  [Parts-1:0][Parts-1:0] ahead;
  logic  [Parts-1:0]            win;

  always_comb begin
    part[0]  = own_best_q;
    avail[0] = own_best_q.any;
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      part[1+lane]  = lane_best_q[lane];
      avail[1+lane] = lane_best_q[lane].any && lane_used_i[lane];
    end

    ahead = '0;
    for (int first = 0; first < Parts; first++) begin
      for (int second = first + 1; second < Parts; second++) begin
        ahead[first][second] = {part[first].key, ~part[first].rank} >=
            {part[second].key, ~part[second].rank};
        ahead[second][first] = !ahead[first][second];
      end
    end

    for (int first = 0; first < Parts; first++) begin
      win[first] = avail[first];
      for (int second = 0; second < Parts; second++) begin
        if (second != first) win[first] = win[first] && (!avail[second] || ahead[first][second]);
      end
    end

    lead_o  = '0;
    sub_o   = '0;
    dr2_o   = '0;
    count_o = PairCountBits'(own_count_q);
    for (int source = 0; source < Parts; source++) begin
      if (win[source]) begin
        lead_o = lead_o | {part[source].lead[31:2], SourceOwn};
        sub_o = sub_o | {part[source].sub[31:2], source == 0 ? SourceOwn : lane_source(source - 1)};
        dr2_o = dr2_o | part[source].dr2;
      end
    end
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      if (lane_used_i[lane]) count_o = count_o + PairCountBits'(lane_count_q[lane]);
    end
  end

  // ASSERTIONS
  if (LastTest > LastConfigRead) begin : gen_last_read_check
    $error("dtau_ditau: pair rule read after the last configuration read");
  end

  if (FoldTap + Pairs > ResultTap + 1 || MaxCount >= (1 << PairCountBits)) begin : gen_size_check
    $error("dtau_ditau: partials late for the result or count too narrow");
  end

  // The rule written out plainly, for the chosen legs
  function automatic bit pair_qualifies(logic [31:0] lead, logic [31:0] sub,
                                        logic [Dr2Bits-1:0] dr2, dtau_pair_rule_t rule_of_bank);
    int lead_phi;
    int sub_phi;
    int deta;
    int dphi;
    int distance;
    bit lead_first;
    bit both_merged;
    lead_phi = int'(lead[CandPhiLsb+:PhiIdxBits]);
    sub_phi  = int'(sub[CandPhiLsb+:PhiIdxBits]);
    if (sub[1:0] == SourceBelow) sub_phi -= CoreRows;
    if (sub[1:0] == SourceAbove) sub_phi += CoreRows;
    deta = int'(lead[CandEtaLsb+:EtaIdxBits]) - int'(sub[CandEtaLsb+:EtaIdxBits]);
    dphi = lead_phi - sub_phi;
    deta = deta < 0 ? -deta : deta;
    dphi = dphi < 0 ? -dphi : dphi;
    distance = deta * deta + dphi * dphi;
    both_merged = sub[1:0] != SourceOwn && lead[CandQMergedBit] && sub[CandQMergedBit];
    if (lead[CandEtLsb+:CalEtBits] != sub[CandEtLsb+:CalEtBits]) begin
      lead_first = lead[CandEtLsb+:CalEtBits] > sub[CandEtLsb+:CalEtBits];
    end else if (lead_phi != sub_phi) begin
      lead_first = lead_phi < sub_phi;
    end else begin
      lead_first = lead[CandEtaLsb+:EtaIdxBits] < sub[CandEtaLsb+:EtaIdxBits];
    end
    return lead[1:0] == SourceOwn && sub[1:0] != SourceNone && lead_first &&
        lead[CandValidBit] && sub[CandValidBit] &&
        lead[CandEtLsb+:CalEtBits] > rule_of_bank.thr &&
        sub[CandEtLsb+:CalEtBits] > rule_of_bank.thr &&
        (rule_of_bank.wp_lead & ~{lead[CandTightBit], lead[CandLooseBit]}) == 0 &&
        (rule_of_bank.wp_sub & ~{sub[CandTightBit], sub[CandLooseBit]}) == 0 &&
        (deta > 1 || dphi > 2) && (!both_merged || deta > 2 || dphi > 4) &&
        distance >= rule_of_bank.dr2_min && distance <= rule_of_bank.dr2_max &&
        distance == int'(dr2);
  endfunction

  function automatic bit own_in_order(logic [NumOut-1:0][31:0] taus, key_t [NumOut-1:0] keys);
    bit ordered;
    ordered = 1'b1;
    for (int first = 0; first < NumOut; first++) begin
      for (int second = first + 1; second < NumOut; second++) begin
        if (taus[first][CandValidBit] && taus[second][CandValidBit] && keys[first] <= keys[second])
          ordered = 1'b0;
      end
    end
    return ordered;
  endfunction

  // Lint takes the reset in the disable clauses for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   xing_start_i |=> !xing_start_i [* CyclesPerBx - 1])
  else $error("dtau_ditau: crossings closer than one crossing period");

  assert property (@(posedge clk_i) disable iff (!rst_ni) test_sel[0] |-> !$isunknown(
      bank_i
  ) ##1 $stable(
      bank_i
  ) [* Pairs - 1])
  else $error("dtau_ditau: bank not held over the pair tests");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tau_valid_i |-> 32'(tau_index_i) < Pairs &&
                   start_q[ScheduleIndexBits'(tau_index_i)])
  else $error("dtau_ditau: own tau pair out of its cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_q[TestTap] |-> own_in_order(
      own_q, own_key
  ))
  else $error("dtau_ditau: own taus not in key order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pair_valid_o && count_o != '0 |-> pair_qualifies(
      lead_o, sub_o, dr2_o, $past(rule, ResultCycle - LastTest)
  ))
  else $error("dtau_ditau: best pair does not qualify");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   folding && own_cand.any |-> 32'(own_lead_rank) < NumOut &&
                   32'(own_sub_rank) < NumOut)
  else $error("dtau_ditau: own pair rank past the last own tau");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_valid_o |-> 32'(count_o) <= MaxCount)
  else $error("dtau_ditau: pair count above its bound");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pair_valid_o |-> (count_o == '0) == (lead_o == '0) &&
                   (lead_o == '0) == (sub_o == '0) && (lead_o != '0 || dr2_o == '0))
  else $error("dtau_ditau: count and best pair disagree");

  for (genvar lane = 0; lane < NumExchLanes; lane++) begin : gen_used_check
    localparam dtau_leg_source_e Source = lane_source(lane);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pair_valid_o && win[1+lane] |-> lane_used_i[lane] && sub_o[1:0] == Source)
    else $error("dtau_ditau: leg from a lane that is not used");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pair_valid_o && sub_o[1:0] != SourceNone && sub_o[1:0] != SourceOwn |->
                   win[Parts-1:1] != '0)
  else $error("dtau_ditau: neighbour leg without a winning lane");
  /* verilator lint_on SYNCASYNCNET */

endmodule

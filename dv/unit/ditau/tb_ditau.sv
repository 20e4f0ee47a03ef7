module tb_ditau;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned NumOut = Cfg.NumOut;
  localparam int unsigned Pairs = NumOut / 2;
  localparam int unsigned PairBits = $clog2(Pairs);
  localparam int CoreRows = Cfg.GridRows - 2 * Cfg.HaloRows;
  localparam int CoreCols = Cfg.GridCols - 2 * Cfg.HaloCols;
  localparam int NumLanes = NumExchLanes;
  localparam int MaxXings = 600;
  localparam int MaxCycles = 10 * MaxXings + 200;
  localparam int RandomXings = 300;
  localparam string DumpName = "ditau.txt";

  // Offsets from the crossing start, cycle R + 45
  localparam int OwnFirst = 1;
  localparam int LaneFirst = 7;
  localparam int LaneHold = 10;
  localparam int BankFirst = 4;  // bank held for one crossing period from here
  localparam int RuleLast = (NumOut == 12) ? 12 : 8;
  localparam int OutputAt = 14;

  // DUT
  logic                                            clk = 1'b0;
  logic                                            rst_n;
  logic                                            xing_start;
  logic                                            bank;
  dtau_pair_rule_t [1:0]                           rule;
  logic                                            tau_valid;
  logic            [PairBits-1:0]                  tau_index;
  logic            [1:0][31:0]                     tau_word;
  logic            [NumLanes-1:0][Pairs-1:0][31:0] lane_tau;
  logic            [NumLanes-1:0]                  lane_used;
  logic                                            pair_valid;
  logic            [31:0]                          lead;
  logic            [31:0]                          sub;
  logic            [PairCountBits-1:0]             count;
  logic            [Dr2Bits-1:0]                   dr2;

  always #5 clk = ~clk;

  dtau_ditau #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .xing_start_i(xing_start),
      .bank_i      (bank),
      .rule_i      (rule),
      .tau_valid_i (tau_valid),
      .tau_index_i (tau_index),
      .tau_word_i  (tau_word),
      .lane_tau_i  (lane_tau),
      .lane_used_i (lane_used),
      .pair_valid_o(pair_valid),
      .lead_o      (lead),
      .sub_o       (sub),
      .count_o     (count),
      .dr2_o       (dr2)
  );

  // CROSSINGS
  int num_xings;
  int start_cycle[MaxXings];
  logic bank_of[MaxXings];
  dtau_pair_rule_t rule_of[MaxXings];
  logic [31:0] own[MaxXings][NumOut];
  logic [31:0] lane_word[MaxXings][NumLanes][Pairs];
  logic [NumLanes-1:0] used_of[MaxXings];
  int intent[MaxXings];  // count the case is built for, -1 when free
  string name_of[MaxXings];
  int own_count;
  int lane_count[NumLanes];

  // INPUTS PER CYCLE
  int start_at[MaxCycles];
  dtau_pair_rule_t rule_drive[2][MaxCycles];
  bit rule_held[2][MaxCycles];
  logic [Pairs-1:0][31:0] lane_drive[NumLanes][MaxCycles];
  int output_of[MaxCycles];  // crossing whose outputs are read in this cycle

  int cycle;
  int checks;

  `include "unit_dump.svh"

  // TAU WORDS
  function automatic logic [31:0] tau(input int et, input int eta, input int phi,
                                      input bit loose = 1'b0, input bit tight = 1'b0,
                                      input bit merged = 1'b0);
    logic [31:0] word;
    word = '0;
    word[CandValidBit] = 1'b1;
    word[CandEtLsb+:CalEtBits] = CalEtBits'(et);
    word[CandEtaLsb+:EtaIdxBits] = EtaIdxBits'(eta);
    word[CandPhiLsb+:PhiIdxBits] = PhiIdxBits'(phi);
    word[CandLooseBit] = loose;
    word[CandTightBit] = tight;
    word[CandQMergedBit] = merged;
    return word;
  endfunction

  // Greater key first: ET, then lower phi, then lower eta, within one region
  function automatic bit ahead(input logic [31:0] a, input logic [31:0] b);
    if (a[CandValidBit] != b[CandValidBit]) return a[CandValidBit];
    if (a[CandEtLsb+:CalEtBits] != b[CandEtLsb+:CalEtBits]) begin
      return a[CandEtLsb+:CalEtBits] > b[CandEtLsb+:CalEtBits];
    end
    if (a[CandPhiLsb+:PhiIdxBits] != b[CandPhiLsb+:PhiIdxBits]) begin
      return a[CandPhiLsb+:PhiIdxBits] < b[CandPhiLsb+:PhiIdxBits];
    end
    return a[CandEtaLsb+:EtaIdxBits] < b[CandEtaLsb+:EtaIdxBits];
  endfunction

  function automatic dtau_pair_rule_t open_rule();
    return '{thr: '0, wp_lead: 2'd0, wp_sub: 2'd0, dr2_min: '0, dr2_max: '1};
  endfunction

  // CASE BUILDER
  task automatic begin_case(input string name, input int expected);
    int n;
    n = num_xings;
    name_of[n] = name;
    intent[n] = expected;
    rule_of[n] = open_rule();
    used_of[n] = '1;
    for (int r = 0; r < NumOut; r++) own[n][r] = '0;
    for (int l = 0; l < NumLanes; l++) begin
      for (int k = 0; k < Pairs; k++) lane_word[n][l][k] = '0;
      lane_count[l] = 0;
    end
    own_count = 0;
  endtask

  task automatic add_own(input logic [31:0] word);
    own[num_xings][own_count++] = word;
  endtask

  task automatic add_lane(input int l, input logic [31:0] word);
    lane_word[num_xings][l][lane_count[l]++] = word;
  endtask

  // Own taus arrive in key order, so the case is sorted before it is closed
  task automatic end_case();
    int n;
    logic [31:0] word;
    n = num_xings;
    for (int i = 1; i < NumOut; i++) begin
      for (int j = i; j > 0 && ahead(own[n][j], own[n][j-1]); j--) begin
        word = own[n][j];
        own[n][j] = own[n][j-1];
        own[n][j-1] = word;
      end
    end
    num_xings++;
  endtask

  // Phi indices of an own tau and a neighbour tau (below or above) at a
  // relative distance dphi, for 1 <= dphi < 2 * CoreRows
  function automatic int own_phi_for(input int dphi, input bit above);
    int gap;
    gap = dphi - CoreRows;
    if (above) return (gap >= 0) ? 0 : -gap;
    return (gap >= 0) ? gap : 0;
  endfunction

  function automatic int lane_phi_for(input int dphi, input bit above);
    int gap;
    gap = dphi - CoreRows;
    if (above) return (gap >= 0) ? gap : 0;
    return (gap >= 0) ? 0 : -gap;
  endfunction

  // DIRECTED CASES
  task automatic own_pair(input string name, input int deta, input int dphi, input int expected,
                          input bit merged = 1'b0);
    begin_case(name, expected);
    add_own(tau(300, 0, 0, 1'b0, 1'b0, merged));
    add_own(tau(200, deta, dphi, 1'b0, 1'b0, merged));
    end_case();
  endtask

  // One own tau and one neighbour tau on a lane; the own tau leads
  task automatic cross_pair(input string name, input int l, input int deta, input int dphi,
                            input bit own_merged, input bit lane_merged, input int expected);
    bit above;
    above = l >= 2;
    begin_case(name, expected);
    add_own(tau(300, 1, own_phi_for(dphi, above), 1'b0, 1'b0, own_merged));
    for (int k = 0; k < (l % 2) * Pairs; k++) add_lane(l - 1, tau(3000 - k, 4, k % CoreRows));
    add_lane(l, tau(200, 1 + deta, lane_phi_for(dphi, above), 1'b0, 1'b0, lane_merged));
    end_case();
  endtask

  task automatic build_directed();
    logic [31:0] word;

    // Inside the region and across each boundary
    own_pair("own pair", 3, 1, 1);
    for (int l = 0; l < NumLanes; l++) cross_pair($sformatf("lane %0d pair", l), l, 3, 1, 0, 0, 1);
    begin_case("two own pairs and a lane", 3);
    add_own(tau(400, 0, 0));
    add_own(tau(300, 3, 0));
    add_lane(2, tau(100, 0, 0));
    end_case();

    // ET ties across a boundary go by relative phi
    begin_case("tie, below leads", 0);
    add_own(tau(150, 0, 0));
    add_lane(0, tau(150, 4, CoreRows - 1));
    end_case();
    begin_case("tie, own leads over above", 1);
    add_own(tau(150, 0, CoreRows - 1));
    add_lane(3, tau(150, 4, 0));
    end_case();
    begin_case("tie, below leads from any phi", 0);
    add_own(tau(150, 0, 0));
    add_lane(1, tau(150, 4, 0));
    end_case();
    begin_case("above ahead by ET, own pair by eta", 1);
    add_own(tau(150, 0, CoreRows - 1));
    add_own(tau(150, 3, CoreRows - 1));
    add_lane(2, tau(151, 4, 0));
    end_case();

    // Merge reach
    own_pair("deta 1 dphi 2", 1, 2, 0);
    own_pair("deta 2 dphi 2", 2, 2, 1);
    own_pair("deta 1 dphi 3", 1, 3, 1);
    own_pair("deta 2 dphi 0", 2, 0, 1);
    own_pair("deta 0 dphi 3", 0, 3, 1);
    for (int l = 0; l < NumLanes; l++) begin
      cross_pair("lane deta 1 dphi 2", l, 1, 2, 0, 0, 0);
      cross_pair("lane deta 2 dphi 1", l, 2, 1, 0, 0, 1);
      cross_pair("lane deta 1 dphi 3", l, 1, 3, 0, 0, 1);
    end

    // Merged legs of two regions
    for (int l = 0; l < NumLanes; l++) begin
      cross_pair("both merged deta 2 dphi 4", l, 2, 4, 1, 1, 0);
      cross_pair("both merged deta 3 dphi 4", l, 3, 4, 1, 1, 1);
      cross_pair("both merged deta 2 dphi 5", l, 2, 5, 1, 1, 1);
      cross_pair("both merged deta 3 dphi 1", l, 3, 1, 1, 1, 1);
      cross_pair("both merged deta 0 dphi 5", l, 0, 5, 1, 1, 1);
      cross_pair("own merged deta 2 dphi 4", l, 2, 4, 1, 0, 1);
      cross_pair("lane merged deta 2 dphi 4", l, 2, 4, 0, 1, 1);
    end
    own_pair("own legs merged deta 2 dphi 0", 2, 0, 1, 1'b1);
    own_pair("own legs merged deta 0 dphi 3", 0, 3, 1, 1'b1);

    // DR2 limits around a pair with DR2 10
    for (int limit = 0; limit < 4; limit++) begin
      own_pair($sformatf("dr2 limit %0d", limit), 3, 1, limit inside {1, 2});
      case (limit)
        0: rule_of[num_xings-1].dr2_min = 11;
        1: rule_of[num_xings-1].dr2_min = 10;
        2: rule_of[num_xings-1].dr2_max = 10;
        default: rule_of[num_xings-1].dr2_max = 9;
      endcase
      cross_pair($sformatf("lane dr2 limit %0d", limit), limit, 3, 1, 0, 0, limit inside {1, 2});
      rule_of[num_xings-1] = rule_of[num_xings-2];
    end
    own_pair("dr2 zero limits", 3, 1, 0);
    rule_of[num_xings-1].dr2_max = 0;

    // Eta field above the core, DR2 past the 10-bit limit in the full build
    begin_case("dr2 of eta 31", (31 * 31 + (2 * CoreRows - 1) ** 2 <= 1023) ? 1 : 0);
    add_own(tau(300, 0, 0));
    add_lane(2, tau(200, 31, CoreRows - 1));
    end_case();

    // Working points of each leg, every flag combination
    for (int wp = 0; wp < 4; wp++) begin
      for (int flags = 0; flags < 4; flags++) begin
        bit pass;
        pass = (wp & ~flags) == 0;
        begin_case($sformatf("lead wp %0d flags %0d", wp, flags), pass);
        add_own(tau(300, 0, 0, flags[0], flags[1]));
        add_lane(flags % NumLanes, tau(200, 3, 1, 1'b1, 1'b1));
        rule_of[num_xings].wp_lead = 2'(wp);
        end_case();
        begin_case($sformatf("sub wp %0d flags %0d", wp, flags), pass);
        add_own(tau(300, 0, 0, 1'b1, 1'b1));
        add_own(tau(200, 3, 1, flags[0], flags[1]));
        rule_of[num_xings].wp_sub = 2'(wp);
        end_case();
        begin_case($sformatf("lane sub wp %0d flags %0d", wp, flags), pass);
        add_own(tau(300, 0, 0, 1'b1, 1'b1));
        add_lane(3 - flags % NumLanes, tau(200, 3, 1, flags[0], flags[1]));
        rule_of[num_xings].wp_sub = 2'(wp);
        end_case();
      end
    end

    // Threshold on each leg
    for (int et = 100; et <= 102; et++) begin
      begin_case($sformatf("lead ET %0d over 100", et), et > 100);
      add_own(tau(et, 0, 0));
      add_lane(2, tau(101, 3, 1));
      rule_of[num_xings].thr = 100;
      end_case();
      begin_case($sformatf("sub ET %0d over 100", et), et > 100);
      add_own(tau(400, 0, 0));
      add_own(tau(et, 3, 1));
      rule_of[num_xings].thr = 100;
      end_case();
    end

    // Invalid words never pair
    begin_case("invalid sub", 0);
    add_own(tau(300, 0, 0));
    word = tau(200, 3, 2);
    word[CandValidBit] = 1'b0;
    add_lane(1, word);
    end_case();

    // No own taus, and every own tau with empty lanes
    begin_case("no own taus", 0);
    for (int i = 0; i < NumLanes * Pairs; i++) begin
      add_lane(i / Pairs, tau(500 - i, i % CoreCols, i / CoreCols % CoreRows));
    end
    end_case();
    begin_case("own taus only", -1);
    for (int i = 0; i < NumOut; i++) add_own(tau(900 - 7 * i, i % CoreCols, i / CoreCols));
    end_case();

    // Only the last own rank may be sub-leading, so the best own pair reads it
    begin_case("last own rank sub-leading", NumOut - 2);
    for (int i = 0; i < NumOut; i++) begin
      add_own(tau(900 - 7 * i, i % CoreCols, i / CoreCols, 1'b0, i == NumOut - 1));
    end
    rule_of[num_xings].wp_sub = 2'd2;
    end_case();

    // Every own tau ahead of every neighbour tau, every pair qualifying
    begin_case("maximum count", NumOut * (NumOut - 1) / 2 + NumOut * 2 * NumOut);
    for (int i = 0; i < NumOut; i++) begin
      int column;
      column = (NumOut == 12) ? ((i % 6 < 3) ? 2 * (i % 6) : CoreCols - 1 - 2 * (i % 6 - 3))
                              : ((i % 2 == 0) ? 0 : CoreCols - 1);
      add_own(tau(2000 - 10 * i, column, (i / ((NumOut == 12) ? 6 : 2)) * 3));
    end
    for (int l = 0; l < NumLanes; l++) begin
      for (int k = 0; k < Pairs; k++) begin
        int rank;
        rank = (l % 2) * Pairs + k;
        add_lane(l, tau(1000 - 10 * rank, (NumOut == 12) ? 8 + rank : 2 + rank % 2,
                        (NumOut == 12) ? rank % CoreRows : rank / 2));
      end
    end
    end_case();

    // A lane whose word would make the best pair, not used
    for (int l = 0; l < NumLanes; l++) begin
      begin_case($sformatf("lane %0d unused", l), 1);
      add_own(tau(400, 0, 0));
      add_own(tau(100, 3, 1));
      add_lane(l, tau(300, 3, 1));
      used_of[num_xings] = ~(NumLanes'(1) << l);
      end_case();
    end
    begin_case("no lane used", 0);
    add_own(tau(400, 0, 0));
    for (int l = 0; l < NumLanes; l++) add_lane(l, tau(300, 5, 1));
    used_of[num_xings] = '0;
    end_case();
  endtask

  // RANDOM CASES
  function automatic logic [31:0] random_tau(input int low, input int high);
    logic [31:0] word;
    word = $urandom();
    word[CandValidBit] = 1'b1;
    word[CandEtLsb+:CalEtBits] = CalEtBits'($urandom_range(high, low));
    word[CandEtaLsb+:EtaIdxBits] = EtaIdxBits'($urandom_range(CoreCols - 1));
    if ($urandom_range(30) == 0) word[CandEtaLsb+:EtaIdxBits] = $urandom();
    word[CandPhiLsb+:PhiIdxBits] = PhiIdxBits'($urandom_range(CoreRows - 1));
    return word;
  endfunction

  // Taus of one region at distinct positions, sorted, and split over its two links
  task automatic random_region(input int n, input int first_lane, input bit dense);
    logic [31:0] taus[NumOut];
    logic [31:0] word;
    int number;
    int low;
    int high;
    number = $urandom_range(NumOut);
    low = 1;
    high = ($urandom_range(3) == 0) ? 4095 : 120;

    // Dense crossings: many taus, our own all ahead of the neighbours
    if (dense) begin
      number = $urandom_range(NumOut, NumOut - 2);
      low = (first_lane < 0) ? 2000 : 1;
      high = (first_lane < 0) ? 4095 : 1999;
    end
    for (int i = 0; i < NumOut; i++) begin
      bit clash;
      taus[i] = '0;
      if (i >= number) continue;
      do begin
        taus[i] = random_tau(low, high);
        clash = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (taus[j][CandPhiLsb+:PhiIdxBits] == taus[i][CandPhiLsb+:PhiIdxBits] &&
              taus[j][CandEtaLsb+:EtaIdxBits] == taus[i][CandEtaLsb+:EtaIdxBits]) clash = 1'b1;
        end
      end while (clash);
    end
    for (int i = 1; i < NumOut; i++) begin
      for (int j = i; j > 0 && ahead(taus[j], taus[j-1]); j--) begin
        word = taus[j];
        taus[j] = taus[j-1];
        taus[j-1] = word;
      end
    end

    // Some regions send their empty slots with stray bits below the valid bit
    if ($urandom_range(3) == 0) begin
      for (int r = number; r < NumOut; r++) taus[r] = {1'b0, 31'($urandom())};
    end
    for (int r = 0; r < NumOut; r++) begin
      if (first_lane < 0) own[n][r] = taus[r];
      else lane_word[n][first_lane+r/Pairs][r%Pairs] = taus[r];
    end
  endtask

  task automatic build_random(input int number);
    repeat (number) begin
      int n;
      bit dense;
      n = num_xings;
      dense = $urandom_range(5) == 0;
      begin_case(dense ? "random dense" : "random", -1);
      random_region(n, -1, dense);
      random_region(n, 0, dense);
      random_region(n, 2, dense);
      used_of[n] = ($urandom_range(2) == 0) ? NumLanes'($urandom()) : '1;
      rule_of[n] = '{
          thr: CalEtBits'($urandom_range(3) == 0 ? $urandom_range(4095) : $urandom_range(60)),
          wp_lead: $urandom(),
          wp_sub: $urandom(),
          dr2_min: Dr2LimitBits'($urandom_range(1) ? 0 : $urandom_range(40)),
          dr2_max: Dr2LimitBits'($urandom_range(1) ? 1023 : $urandom_range(1023, 10))
      };
      if ($urandom_range(1)) begin
        rule_of[n].wp_lead = 2'd0;
        rule_of[n].wp_sub = 2'd0;
      end
      num_xings++;
    end
  endtask

  // SCHEDULE
  // Crossings alternate banks and each brings its own rule, which is held in
  // its bank from the crossing start to the last rule read. The other bank
  // changes every cycle, as software may write it at any time.
  task automatic schedule();
    for (int c = 0; c < MaxCycles; c++) begin
      start_at[c] = -1;
      output_of[c] = -1;
      for (int b = 0; b < 2; b++) begin
        rule_drive[b][c] = dtau_pair_rule_t'($urandom());
        rule_held[b][c] = 1'b0;
      end
      for (int l = 0; l < NumLanes; l++) lane_drive[l][c] = {Pairs{$urandom()}};
    end
    for (int n = 0; n < num_xings; n++) begin
      int s;
      s = 20 + 10 * n;
      start_cycle[n] = s;
      bank_of[n] = n % 2;
      start_at[s] = n;
      output_of[s+OutputAt] = n;
      for (int c = s; c <= s + RuleLast; c++) begin
        if (rule_held[bank_of[n]][c]) $fatal(1, "rule of bank %0d held twice in cycle %0d", bank_of[n], c);
        rule_drive[bank_of[n]][c] = rule_of[n];
        rule_held[bank_of[n]][c] = 1'b1;
      end
      for (int l = 0; l < NumLanes; l++) begin
        for (int k = 0; k < Pairs; k++) begin
          for (int c = s + LaneFirst + k; c < s + LaneFirst + k + LaneHold; c++) begin
            lane_drive[l][c][k] = lane_word[n][l][k];
          end
        end
      end
    end
  endtask

  // DUMP
  task automatic dump_case(input int n);
    $fdisplay(dump, "X %0d %0d %0d %0d %0d %0d %0d %h %0d %s", n, bank_of[n], rule_of[n].thr,
              rule_of[n].wp_lead, rule_of[n].wp_sub, rule_of[n].dr2_min, rule_of[n].dr2_max,
              used_of[n], intent[n], name_of[n]);
    for (int r = 0; r < NumOut; r++) $fdisplay(dump, "T %0d %08h", r, own[n][r]);
    for (int l = 0; l < NumLanes; l++) begin
      for (int k = 0; k < Pairs; k++) $fdisplay(dump, "N %0d %0d %08h", l, k, lane_word[n][l][k]);
    end
  endtask

  // RUN
  initial begin
    int last;

    checks = 0;
    open_dump(DumpName);

    num_xings = 0;
    build_directed();
    build_random(RandomXings);
    schedule();
    last = start_cycle[num_xings-1] + OutputAt + 2;

    rst_n = 1'b0;
    xing_start = 1'b0;
    bank = 1'b0;
    rule = '0;
    tau_valid = 1'b0;
    tau_index = '0;
    tau_word = '0;
    lane_tau = '0;
    lane_used = '0;

    for (int c = 0; c <= last; c++) begin
      int n;
      int own_of;
      @(posedge clk);
      #1;
      cycle = c;
      rst_n = c >= 4;
      n = start_at[c];
      xing_start = n >= 0;
      bank = 1'($urandom());
      for (int m = 0; m < num_xings; m++) begin
        if (c >= start_cycle[m] + BankFirst && c < start_cycle[m] + BankFirst + CyclesPerBx) begin
          bank = bank_of[m];
        end
      end
      for (int b = 0; b < 2; b++) rule[b] = rule_drive[b][c];

      // Own pair k in cycle R + 46 + k
      own_of = -1;
      for (int m = 0; m < num_xings && own_of < 0; m++) begin
        if (c >= start_cycle[m] + OwnFirst && c < start_cycle[m] + OwnFirst + Pairs) own_of = m;
      end
      tau_valid = own_of >= 0;
      tau_index = PairBits'($urandom());
      tau_word = {$urandom(), $urandom()};
      if (own_of >= 0) begin
        int k;
        k = c - start_cycle[own_of] - OwnFirst;
        tau_index = PairBits'(k);
        tau_word[0] = own[own_of][k];
        tau_word[1] = own[own_of][k+Pairs];
      end

      for (int l = 0; l < NumLanes; l++) lane_tau[l] = lane_drive[l][c];
      lane_used = NumLanes'($urandom());
      if (output_of[c] >= 0) lane_used = used_of[output_of[c]];
      #6;

      checks++;
      if (pair_valid !== (output_of[c] >= 0)) begin
        fail($sformatf("pair_valid %b, expected %b", pair_valid, output_of[c] >= 0));
      end
      if (output_of[c] >= 0) begin
        dump_case(output_of[c]);
        $fdisplay(dump, "Y %b %08h %08h %0d %0d", pair_valid, lead, sub, count, dr2);
      end
    end

    $display("%0d crossings, %0d checks, %0d mismatches", num_xings, checks, errors);
    end_test("ditau");
  end

endmodule

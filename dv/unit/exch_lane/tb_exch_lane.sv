module tb_exch_lane;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned Pairs = Cfg.NumOut / 2;
  localparam int NumLanes = NumExchLanes;
  localparam int MaxCycles = 10000;
  localparam int MaxXings = 900;
  localparam int RandomXings = 400;
  localparam int OrbitLen = 16;  // crossings per orbit, only the tag BX matters to the lane
  localparam int ResetCycles = 4;
  localparam int PrbsWords = 1024;  // pattern words the reference holds
  localparam int PrbsLane = 3;  // lane whose checker is checked

  // Offsets from the crossing start, cycle R + 45
  localparam int WindowFirst = 1;
  localparam int WindowLast = 3;
  localparam int IdRead = 4;  // also the first cycle of the held tag
  localparam int TauFirst = 7;
  localparam int TauHold = 10;
  localparam int ResultAt = 13;
  localparam int StatusAt = 14;

  // Frame placement on the pins
  typedef enum int {
    PlaceNormal,
    PlaceNone,
    PlaceEarly,
    PlaceLate,
    PlaceTwoSof,
    PlaceGap,
    PlaceEarlySof
  } place_e;

  // Header and trailer faults, any combination
  localparam int FlawCrc = 0;
  localparam int FlawKind = 1;
  localparam int FlawLink = 2;
  localparam int FlawRegion = 3;
  localparam int FlawBx = 4;
  localparam int FlawBc0 = 5;
  localparam int FlawPlayback = 6;
  localparam int FlawBank = 7;
  localparam int NumFlaws = 8;

  // Event vector, ev_window in bit 7 down to ev_down in bit 0
  localparam int NumEvents = 8;

  // DUT
  logic                                       clk = 1'b0;
  logic                                       rst_n;
  dtau_link_t                                 link        [NumLanes];
  logic                                       drop;
  logic                                       xing_start;
  dtau_tag_t                                  held_tag;
  logic              [RegionIdBits-1:0]       expect_id   [NumLanes];
  logic              [       Pairs-1:0][31:0] tau         [NumLanes];
  logic                                       result_valid[NumLanes];
  dtau_exch_result_t                          result      [NumLanes];
  dtau_exch_status_t                          status      [NumLanes];
  logic                                       test        [NumLanes];
  logic                                       prbs_clear  [NumLanes];
  dtau_prbs_status_t                          prbs_status [NumLanes];

  always #5 clk = ~clk;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    dtau_exch_lane #(
        .Cfg      (Cfg),
        .LaneIndex(l)
    ) u_dut (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .link_i        (link[l]),
        .drop_i        (drop),
        .test_i        (test[l]),
        .prbs_clear_i  (prbs_clear[l]),
        .xing_start_i  (xing_start),
        .tag_i         (held_tag),
        .expect_id_i   (expect_id[l]),
        .tau_o         (tau[l]),
        .result_valid_o(result_valid[l]),
        .result_o      (result[l]),
        .status_o      (status[l]),
        .prbs_status_o (prbs_status[l])
    );
  end

  // PLAN PER CROSSING
  int num_xings;
  int start_cycle[MaxXings];
  dtau_tag_t tag[MaxXings];
  place_e place[MaxXings];
  int shift[MaxXings];
  int position[MaxXings];
  bit [NumFlaws-1:0] flaws[MaxXings];
  int intent[MaxXings];  // class the plan must give, -1 when free
  logic [RegionIdBits-1:0] region_id[2][MaxXings];  // below, above
  bit id_jitter[MaxXings];
  int next_start;
  int next_bx;
  int first_used;  // BX 9 after the first alignment
  int test_first;  // first crossing of the lanes under test
  int rejoin_bx0;  // BX 0 crossing after the test bits fall
  int prbs_first;  // pattern on the pins of PrbsLane
  int prbs_last;
  int prbs_gap;
  int prbs_flip;
  int spot_cycle;  // cycle of a count check written from the scenario
  logic bank;

  // PINS AND SIDE INPUTS PER CYCLE
  logic [31:0] pin_data[NumLanes][MaxCycles];
  bit pin_valid[NumLanes][MaxCycles];
  bit pin_sof[NumLanes][MaxCycles];
  int pin_owner[NumLanes][MaxCycles];
  logic [RegionIdBits-1:0] id_drive[2][MaxCycles];
  bit drop_at[MaxCycles];
  bit reset_at[MaxCycles];
  int start_at[MaxCycles];  // crossing started in this cycle, -1 if none
  bit test_at[NumLanes][MaxCycles];  // EXCH_TEST bit as the register holds it
  bit clear_at[MaxCycles];  // status window write to the checker of PrbsLane
  int random_first;  // first cycle of the random crossings
  int held_at[MaxCycles];  // crossing whose tag is held in this cycle, -1 if none

  // EXPECTED PER CYCLE
  bit exp_result_valid[MaxCycles];
  dtau_exch_result_t exp_result[NumLanes][MaxCycles];
  bit [NumEvents-1:0] exp_events[NumLanes][MaxCycles];
  bit exp_status_check[MaxCycles];
  dtau_link_state_e exp_state[NumLanes][MaxCycles];
  dtau_exch_class_e exp_last[NumLanes][MaxCycles];
  bit exp_masked[NumLanes][MaxCycles];
  bit [Pairs-1:0] exp_tau_check[NumLanes][MaxCycles];
  logic [Pairs-1:0][31:0] exp_tau[NumLanes][MaxCycles];
  bit exp_prbs_check[MaxCycles];
  dtau_prbs_state_e exp_prbs_state[MaxCycles];
  longint exp_words[MaxCycles];
  int exp_errors[MaxCycles];

  // SEEN PER CROSSING, for the checks written from the scenario
  bit seen_used[NumLanes][MaxXings];
  dtau_link_state_e seen_state[NumLanes][MaxXings];

  // COVERAGE OF THE MODEL
  int cover_class[3][8];
  int cover_align;
  int cover_up;
  int cover_align_fail;
  int cover_down_bx;
  int cover_down_count;
  int cover_masked;
  int cover_tag_playback;
  int cover_drop_flight;
  int cover_drop_aligning;
  int cover_reset;
  int cover_id_jitter;
  int cover_held;
  int cover_held_up;
  int cover_held_class;  // last class kept over a different class
  int cover_quiet_event;  // event of a crossing with X(n) = 0 dropped under test

  int errors;
  int checks;

  `include "link_frame.svh"

  function automatic int group_of(input int l);
    return l / 2;
  endfunction

  // PLAN BUILDER
  task automatic add(input place_e where, input int sh, input int pos, input bit [NumFlaws-1:0] bad,
                     input int cls);
    int n;
    n = num_xings++;
    start_cycle[n] = next_start;
    next_start += CyclesPerBx;
    tag[n] = '{
        bx: BxBits'(next_bx),
        bc0: next_bx == 0,
        orbit: $urandom(),
        bank: bank,
        lut_ready: $urandom_range(1),
        playback: 1'b0,
        region_id: $urandom(),
        exch_mask: '0
    };
    next_bx = (next_bx + 1) % OrbitLen;
    place[n] = where;
    shift[n] = sh;
    position[n] = pos;
    flaws[n] = bad;
    intent[n] = cls;
    region_id[0][n] = (n == 0) ? 6'd17 : region_id[0][n-1];
    region_id[1][n] = (n == 0) ? 6'd42 : region_id[1][n-1];
    id_jitter[n] = 1'b0;
  endtask

  task automatic good(input int count);
    repeat (count) add(PlaceNormal, 0, 0, '0, ExchGood);
  endtask

  task automatic flawed(input int bit_index, input dtau_exch_class_e cls);
    add(PlaceNormal, 0, 0, NumFlaws'(1) << bit_index, cls);
  endtask

  // Restart the timeline after a pause, at a chosen BX
  task automatic pause(input int cycles, input int bx);
    next_start += cycles;
    next_bx = bx;
  endtask

  task automatic add_random(input int count);
    repeat (count) begin
      int pick;
      int n;
      place_e where;
      bit [NumFlaws-1:0] bad;
      pick  = $urandom_range(99);
      where = PlaceNormal;
      bad   = '0;
      if (pick < 6) where = PlaceNone;
      else if (pick < 9) where = PlaceEarly;
      else if (pick < 12) where = PlaceLate;
      else if (pick < 15) where = PlaceTwoSof;
      else if (pick < 18) where = PlaceGap;
      else if (pick < 21) where = PlaceEarlySof;
      else if (pick < 36) begin
        bad = NumFlaws'(1) << $urandom_range(NumFlaws - 1);
        if ($urandom_range(2) == 0) bad |= NumFlaws'($urandom());
      end
      add(where, $urandom_range(2), $urandom_range(9, 1), bad, -1);
      n = num_xings - 1;

      // Lanes enter test now and then and leave it sooner, the bit changing
      // around the sample of X(n) or inside the crossing
      for (int l = 0; l < NumLanes; l++) begin
        int change;
        change = start_cycle[n] - 1 + $urandom_range(CyclesPerBx - 1);
        if (!test_at[l][change] && $urandom_range(39) == 0) test_from(l, change, 1'b1);
        else if (test_at[l][change] && $urandom_range(5) == 0) test_from(l, change, 1'b0);
      end
      if ($urandom_range(7) == 0) tag[n].exch_mask = $urandom();
      if ($urandom_range(11) == 0) tag[n].playback = 1'b1;
      if ($urandom_range(19) == 0) bank = ~bank;
      tag[n].bank = bank;
    end
  endtask

  // Test bit of lane l from cycle first up to and excluding cycle last
  task automatic test_between(input int l, input int first, input int last);
    for (int c = first; c < last && c < MaxCycles; c++) test_at[l][c] = 1'b1;
  endtask

  task automatic test_from(input int l, input int first, input bit value);
    for (int c = first; c < MaxCycles; c++) test_at[l][c] = value;
  endtask

  // FRAME RENDERING
  task automatic put(input int l, input int c, input logic [31:0] data, input bit valid,
                     input bit sof, input int owner);
    int previous;
    if (c < ResetCycles || c >= MaxCycles) return;
    previous = pin_owner[l][c];

    // A frame written over another leaves the older one's class to the model
    if (previous >= 0 && previous != owner) intent[previous] = -1;
    pin_data[l][c]  = data;
    pin_valid[l][c] = valid;
    pin_sof[l][c]   = sof;
    pin_owner[l][c] = owner;
  endtask

  function automatic logic [31:0] header_of(input int n, input int l);
    logic [31:0] hdr;
    logic [BxBits-1:0] bx;
    hdr = $urandom();
    bx  = tag[n].bx;
    if (flaws[n][FlawBx]) bx = bx + BxBits'($urandom_range(4094, 1));
    hdr[HdrBxLsb+:BxBits] = bx;
    hdr[HdrBc0Bit] = tag[n].bc0 ^ flaws[n][FlawBc0];
    hdr[OutHdrLinkBit] = 1'(l % 2) ^ flaws[n][FlawLink];
    hdr[OutHdrBankBit] = tag[n].bank ^ flaws[n][FlawBank];
    hdr[OutHdrKindLsb+:OutKindBits] = flaws[n][FlawKind] ? OutKindBits'($urandom_range(7, 1)) : '0;
    hdr[OutHdrRegionLsb+:RegionIdBits] = region_id[group_of(l)][n];
    if (flaws[n][FlawRegion]) begin
      hdr[OutHdrRegionLsb+:RegionIdBits] ^= RegionIdBits'($urandom_range(63, 1));
    end
    hdr[OutHdrPlaybackBit] = flaws[n][FlawPlayback];
    return hdr;
  endfunction

  task automatic render(input int n);
    for (int l = 0; l < NumLanes; l++) begin
      logic [31:0] words[9];
      frame_words_t frame;
      int c;
      if (place[n] == PlaceNone) continue;
      words[0] = header_of(n, l);
      for (int w = 1; w < 9; w++) words[w] = $urandom();
      frame = frame_of(words);
      if (flaws[n][FlawCrc]) begin
        if ($urandom_range(1)) frame[9] ^= 32'(1) << $urandom_range(31);
        else frame[$urandom_range(8, 1)] ^= 32'(1) << $urandom_range(31);
      end

      case (place[n])
        PlaceEarly: c = start_cycle[n];
        PlaceLate: c = start_cycle[n] + WindowLast + 1;
        PlaceTwoSof: begin
          c = start_cycle[n] + WindowFirst + 1 + (shift[n] % 2);
          put(l, start_cycle[n] + WindowFirst, frame[0], 1'b1, 1'b1, n);
        end
        default: c = start_cycle[n] + WindowFirst + shift[n];
      endcase
      for (int w = 0; w < 10; w++) put(l, c + w, frame[w], 1'b1, w == 0, n);
      if (place[n] == PlaceGap) pin_valid[l][c+position[n]] = 1'b0;
      if (place[n] == PlaceEarlySof) pin_sof[l][c+position[n]] = 1'b1;
    end
  endtask

  // PRBS REFERENCE
  // Bit i of the pattern follows b(i) = b(i - 28) xor b(i - 31) from 31 ones,
  // and word j holds bits 32j to 32j + 31 with the earliest in bit 0.
  bit prbs_bits[PrbsWords*32];

  task automatic prbs_fill();
    for (int i = 0; i < PrbsWords * 32; i++) begin
      prbs_bits[i] = (i < 31) ? 1'b1 : prbs_bits[i-28] ^ prbs_bits[i-31];
    end
  endtask

  function automatic logic [31:0] prbs_word(input int j);
    logic [31:0] word;
    for (int i = 0; i < 32; i++) word[i] = prbs_bits[32*j+i];
    return word;
  endfunction

  // Pattern on the pins of one lane from cycle first to last, with valid
  // low in cycle gap and bit 5 flipped in cycle flip. The three cycles
  // before it carry valid low, so no frame word is examined there.
  task automatic put_prbs(input int l, input int first, input int last, input int gap,
                          input int flip);
    int k;
    k = 0;
    for (int c = first - 3; c < first; c++) put(l, c, 32'hFFFF_FFFF, 1'b0, 1'b0, -2);
    for (int c = first; c <= last; c++) begin
      if (c == gap) begin
        put(l, c, 32'hFFFF_FFFF, 1'b0, 1'b0, -2);
      end else begin
        put(l, c, prbs_word(k) ^ ((c == flip) ? 32'h20 : 32'h0), 1'b1, 1'b0, -2);
        k++;
      end
    end
  endtask

  // The checker of PrbsLane sees only pattern words up to the random
  // crossings. A word on the pins in cycle u - 1 is examined in cycle u, its
  // state shows in u + 1 and its counts in u + 3, and a status write in
  // cycle w clears the counts for w + 1 on.
  task automatic expect_checker(input int prbs_flip);
    int examined;
    int lock_cycle;
    int clear_cycle;
    longint words;
    int flips;
    longint words_at[MaxCycles];
    int flips_at[MaxCycles];
    examined    = 0;
    lock_cycle  = -1;
    clear_cycle = MaxCycles;
    words       = 0;
    flips       = 0;
    for (int u = 1; u < random_first; u++) begin
      if (test_at[PrbsLane][u] && pin_valid[PrbsLane][u-1]) begin
        if (pin_owner[PrbsLane][u-1] != -2) $fatal(1, "a frame word is examined");
        if (u > clear_cycle - 3) $fatal(1, "a word is examined near the clear");
        if (lock_cycle >= 0) begin
          words++;
          flips += (u - 1 == prbs_flip);
        end
        examined++;
        if (examined == PrbsLockRun + 1) lock_cycle = u;
      end
      if (clear_at[u] && clear_cycle == MaxCycles) clear_cycle = u;
      words_at[u] = words;
      flips_at[u] = flips;
    end
    if (lock_cycle < 0) $fatal(1, "the pattern is too short to lock");
    for (int c = ResetCycles + 4; c < random_first; c++) begin
      exp_prbs_check[c] = 1'b1;
      if (!test_at[PrbsLane][c-1]) exp_prbs_state[c] = PrbsOff;
      else if (c > lock_cycle) exp_prbs_state[c] = PrbsLocked;
      else exp_prbs_state[c] = PrbsSearch;
      exp_words[c]  = (c > clear_cycle) ? 0 : words_at[c-3];
      exp_errors[c] = (c > clear_cycle) ? 0 : flips_at[c-3];
    end
  endtask

  // REFERENCE LANE
  typedef struct {
    dtau_link_state_e state;
    int good_count;
    int bad_count;
  } lane_t;

  function automatic dtau_exch_class_e judge(input int l, input int n);
    int s;
    int c;
    logic [31:0] words[9];
    logic [31:0] hdr;
    s = start_cycle[n];
    c = -1;
    for (int t = s + WindowFirst; t <= s + WindowLast; t++) begin
      if (pin_valid[l][t] && pin_sof[l][t]) c = t;
    end
    if (c < 0) return ExchWindow;
    for (int t = c + 1; t <= c + 9; t++) begin
      if (!pin_valid[l][t] || pin_sof[l][t]) return ExchFraming;
    end
    for (int w = 0; w < 9; w++) words[w] = pin_data[l][c+w];
    if (ref_crc(words) != pin_data[l][c+9]) return ExchCrc;
    hdr = words[0];
    if (hdr[OutHdrKindLsb+:OutKindBits] != 0) return ExchId;
    if (hdr[OutHdrLinkBit] != 1'(l % 2)) return ExchId;
    if (hdr[OutHdrRegionLsb+:RegionIdBits] != id_drive[group_of(l)][s+IdRead]) return ExchId;
    if (hdr[HdrBxLsb+:BxBits] != tag[n].bx || hdr[HdrBc0Bit] != tag[n].bc0) return ExchBx;
    if (hdr[OutHdrPlaybackBit]) return ExchPlayback;
    if (hdr[OutHdrBankBit] != tag[n].bank) return ExchBank;
    return ExchGood;
  endfunction

  function automatic int frame_start_of(input int l, input int n);
    int c;
    c = -1;
    for (int t = start_cycle[n] + WindowFirst; t <= start_cycle[n] + WindowLast; t++) begin
      if (pin_valid[l][t] && pin_sof[l][t]) c = t;
    end
    return c;
  endfunction

  task automatic model();
    lane_t lane[NumLanes];
    dtau_exch_class_e last_cls[NumLanes];
    int drop_seen;
    drop_seen = 0;
    for (int l = 0; l < NumLanes; l++) begin
      lane[l] = '{LinkDown, 0, 0};
      last_cls[l] = ExchGood;
    end

    for (int n = 0; n < num_xings; n++) begin
      int s;
      s = start_cycle[n];

      // Relock before this crossing's result
      for (int t = drop_seen; t < s + ResultAt; t++) begin
        if (drop_at[t] || reset_at[t]) begin
          if (lane[0].state == LinkAligning) cover_drop_aligning++;
          for (int l = 0; l < NumLanes; l++) lane[l] = '{LinkDown, 0, 0};
          if (reset_at[t]) begin
            for (int l = 0; l < NumLanes; l++) last_cls[l] = ExchGood;
            cover_reset++;
          end
          if (t > s) cover_drop_flight++;
          if (t > s && tag[n].bx == 0) $fatal(1, "relock planned during a BX 0 crossing");
          for (int t2 = t + 1; t2 <= t + 2; t2++) begin
            exp_status_check[t2] = 1'b1;
            for (int l = 0; l < NumLanes; l++) exp_state[l][t2] = LinkDown;
          end
        end
      end
      drop_seen = s + ResultAt;

      if (id_jitter[n]) cover_id_jitter++;
      for (int l = 0; l < NumLanes; l++) begin
        dtau_exch_class_e cls;
        dtau_link_state_e first;
        bit bad;
        bit used;
        bit held;
        bit quiet;
        int c;
        cls   = judge(l, n);

        // X(n) is the test bit of R + 44, and the events stop while the bit
        // is set in the cycle of the judgement
        held  = test_at[l][s-1];
        quiet = test_at[l][s+ResultAt];
        if (intent[n] >= 0 && cls != dtau_exch_class_e'(intent[n])) begin
          errors++;
          $display("PLAN crossing %0d lane %0d: planned class %0d, pins give %0d", n, l, intent[n],
                   cls);
        end

        // Step 1
        if (held) begin
          if (lane[l].state == LinkUp) cover_held_up++;
          lane[l] = '{LinkDown, 0, 0};
          cover_held++;
        end else if (tag[n].bx == 0 && lane[l].state == LinkDown && cls != ExchWindow) begin
          lane[l].state = LinkAligning;
          lane[l].good_count = 0;
          cover_align++;
        end
        first = lane[l].state;

        // Step 3
        used  = first == LinkUp && cls == ExchGood && !tag[n].exch_mask[l] && !tag[n].playback;
        if (first == LinkUp && cls == ExchGood && tag[n].exch_mask[l]) cover_masked++;
        if (first == LinkUp && cls == ExchGood && tag[n].playback) cover_tag_playback++;
        cover_class[first][cls]++;

        exp_result_valid[s+ResultAt] = 1'b1;
        exp_result[l][s+ResultAt] = '{state: first, cls: cls, used: used};

        // Step 4
        bad = cls inside {ExchWindow, ExchFraming, ExchCrc, ExchId, ExchBx};
        if (first == LinkAligning) begin
          if (bad) begin
            lane[l].state = LinkDown;
            cover_align_fail++;
          end else if (cls == ExchGood) begin
            lane[l].good_count++;
            if (lane[l].good_count == 9) begin
              lane[l].state = LinkUp;
              lane[l].bad_count = 0;
              cover_up++;
            end
          end
        end else if (first == LinkUp) begin
          if (cls == ExchBx) begin
            lane[l].state = LinkDown;
            exp_events[l][s+StatusAt][0] = !quiet;
            cover_down_bx++;
          end else if (bad) begin
            lane[l].bad_count++;
            if (lane[l].bad_count == 4) begin
              lane[l].state = LinkDown;
              exp_events[l][s+StatusAt][0] = !quiet;
              cover_down_count++;
            end
          end else if (cls == ExchGood) begin
            lane[l].bad_count = 0;
          end
        end

        // Status after the update
        if (first != LinkDown && cls != ExchGood) begin
          exp_events[l][s+StatusAt][8-cls] = !quiet;
          if (quiet) cover_quiet_event++;
        end
        if (!held && !quiet) last_cls[l] = cls;
        else if (cls != last_cls[l]) cover_held_class++;
        exp_status_check[s+StatusAt] = 1'b1;
        exp_state[l][s+StatusAt] = lane[l].state;
        exp_last[l][s+StatusAt] = last_cls[l];
        exp_masked[l][s+StatusAt] = tag[n].exch_mask[l];

        // Received words of a complete frame
        c = frame_start_of(l, n);
        if (c >= 0 && !(cls inside {ExchWindow, ExchFraming})) begin
          for (int k = 0; k < Pairs; k++) begin
            for (int t = s + TauFirst + k; t < s + TauFirst + k + TauHold; t++) begin
              exp_tau_check[l][t][k] = 1'b1;
              exp_tau[l][t][k] = pin_data[l][c+2+k];
            end
          end
        end
      end
    end
  endtask

  // The state holds from one update to the next unless a BX 0 crossing,
  // a relock or a reset comes between
  task automatic hold_state();
    for (int n = 0; n + 1 < num_xings; n++) begin
      int first;
      int last;
      bit quiet;
      first = start_cycle[n] + StatusAt + 1;
      last  = start_cycle[n+1] + ResultAt;
      quiet = tag[n+1].bx != 0;
      for (int c = first - 3; c <= last + 1; c++) quiet &= !drop_at[c] && !reset_at[c];
      if (!quiet) continue;
      for (int c = first; c <= last; c++) begin
        exp_status_check[c] = 1'b1;
        for (int l = 0; l < NumLanes; l++) exp_state[l][c] = exp_state[l][start_cycle[n]+StatusAt];
      end
    end
  endtask

  // SIDE INPUTS
  task automatic fill_inputs();
    int n;
    for (int c = 0; c < MaxCycles; c++) begin
      start_at[c] = -1;
      held_at[c]  = -1;
    end
    for (int m = 0; m < num_xings; m++) begin
      start_at[start_cycle[m]] = m;
      for (int c = start_cycle[m] + IdRead; c < start_cycle[m] + IdRead + CyclesPerBx; c++) begin
        if (c < MaxCycles) held_at[c] = m;
      end
    end

    // Expected IDs hold until their read, and change every cycle around it
    // where the plan says so
    n = 0;
    for (int c = 0; c < MaxCycles; c++) begin
      while (n < num_xings - 1 && start_cycle[n] + IdRead < c) n++;
      for (int g = 0; g < 2; g++) begin
        id_drive[g][c] = region_id[g][n];
        if (id_jitter[n] && c != start_cycle[n] + IdRead) begin
          id_drive[g][c] = region_id[g][n] ^ RegionIdBits'($urandom_range(63, 1));
        end
      end
    end
  endtask

  // CHECKS
  task automatic mismatch(input int c, input int l, input string what, input int expected,
                          input int seen);
    errors++;
    if (errors <= 30) begin
      $display("MISMATCH cycle %0d lane %0d %s: expected %0h seen %0h", c, l, what, expected, seen);
    end
  endtask

  task automatic check_cycle(input int c);
    for (int l = 0; l < NumLanes; l++) begin
      bit [NumEvents-1:0] events;
      events = {
        status[l].ev_window,
        status[l].ev_framing,
        status[l].ev_crc,
        status[l].ev_id,
        status[l].ev_bx,
        status[l].ev_playback,
        status[l].ev_bank,
        status[l].ev_down
      };
      checks++;
      if (result_valid[l] !== exp_result_valid[c]) begin
        mismatch(c, l, "result_valid", exp_result_valid[c], result_valid[l]);
      end
      if (exp_result_valid[c]) begin
        if (result[l].state !== exp_result[l][c].state) begin
          mismatch(c, l, "result state", exp_result[l][c].state, result[l].state);
        end
        if (result[l].cls !== exp_result[l][c].cls) begin
          mismatch(c, l, "result class", exp_result[l][c].cls, result[l].cls);
        end
        if (result[l].used !== exp_result[l][c].used) begin
          mismatch(c, l, "result used", exp_result[l][c].used, result[l].used);
        end
      end
      if (events !== exp_events[l][c]) mismatch(c, l, "events", exp_events[l][c], events);
      if (exp_events[l][c] != 0 && status[l].masked !== exp_masked[l][c]) begin
        mismatch(c, l, "masked", exp_masked[l][c], status[l].masked);
      end
      if (exp_status_check[c]) begin
        if (status[l].state !== exp_state[l][c])
          mismatch(c, l, "state", exp_state[l][c], status[l].state);
        if (exp_result_valid[c-1] && status[l].last_cls !== exp_last[l][c]) begin
          mismatch(c, l, "last class", exp_last[l][c], status[l].last_cls);
        end
      end
      if (test_at[l][c-1] && events != 0) mismatch(c, l, "event under test", 0, events);
      if (exp_result_valid[c]) begin
        seen_used[l][start_at[c-ResultAt]]  = result[l].used;
        seen_state[l][start_at[c-ResultAt]] = result[l].state;
      end
      if (l == PrbsLane && exp_prbs_check[c]) begin
        if (prbs_status[l].state !== exp_prbs_state[c]) begin
          mismatch(c, l, "checker state", exp_prbs_state[c], prbs_status[l].state);
        end
        if (prbs_status[l].words !== PrbsWordCountBits'(exp_words[c])) begin
          mismatch(c, l, "checker words", int'(exp_words[c]), int'(prbs_status[l].words));
        end
        if (prbs_status[l].errors !== PrbsErrorBits'(exp_errors[c])) begin
          mismatch(c, l, "checker errors", exp_errors[c], prbs_status[l].errors);
        end
        if (prbs_status[l].losses !== '0) begin
          mismatch(c, l, "checker lock losses", 0, prbs_status[l].losses);
        end
      end
      for (int k = 0; k < Pairs; k++) begin
        if (exp_tau_check[l][c][k] && tau[l][k] !== exp_tau[l][c][k]) begin
          mismatch(c, l, $sformatf("tau word %0d", k), exp_tau[l][c][k], tau[l][k]);
        end
      end
    end
  endtask

  `include "unit_require.svh"

  task automatic expect_used(input int l, input int n, input bit used);
    checks++;
    if (seen_used[l][n] !== used) mismatch(n, l, "crossing used", used, seen_used[l][n]);
  endtask

  task automatic expect_used_range(input int l, input int first, input int last, input bit used);
    for (int n = first; n <= last; n++) expect_used(l, n, used);
  endtask

  task automatic expect_first_state(input int l, input int n, input dtau_link_state_e state);
    checks++;
    if (seen_state[l][n] !== state) mismatch(n, l, "crossing state", state, seen_state[l][n]);
  endtask

  // SCENARIO
  task automatic build_plan();
    int n;
    num_xings = 0;
    next_start = 30;
    next_bx = 11;
    bank = 1'b0;

    // Down lanes wait for BX 0, and a BX 0 with no frame keeps them down.
    // Lane 1 is under test before the first crossing and for three more.
    good(5);
    test_between(1, 0, start_cycle[3] + 4);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    good(15);

    // Aligned on the BC0 frame, so used from BX 9
    first_used = num_xings + 9;
    good(16);

    // Every bad class once while up, with good frames between. A frame is
    // never placed over the end of the one before it, except where a free
    // class is planned.
    add(PlaceNone, 0, 0, '0, ExchWindow);
    good(1);
    add(PlaceEarly, 0, 0, '0, ExchWindow);
    add(PlaceNormal, 2, 0, '0, ExchGood);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    add(PlaceLate, 0, 0, '0, ExchWindow);
    add(PlaceNormal, 1, 0, '0, ExchGood);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    add(PlaceTwoSof, 0, 0, '0, ExchGood);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    add(PlaceTwoSof, 1, 0, '0, ExchGood);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    add(PlaceGap, 0, 1, '0, ExchFraming);
    good(1);
    add(PlaceGap, 0, 9, '0, ExchFraming);
    good(1);
    add(PlaceEarlySof, 0, 1, '0, ExchFraming);
    good(1);
    add(PlaceEarlySof, 0, 9, '0, ExchFraming);
    good(1);
    flawed(FlawCrc, ExchCrc);
    good(1);
    flawed(FlawKind, ExchId);
    good(1);
    flawed(FlawLink, ExchId);
    good(1);
    flawed(FlawRegion, ExchId);
    good(1);
    flawed(FlawPlayback, ExchPlayback);
    flawed(FlawBank, ExchBank);
    good(1);

    // Mask and tag playback leave the state alone
    good(1);
    tag[num_xings-1].exch_mask = 4'b1010;
    good(1);
    tag[num_xings-1].exch_mask = 4'b0101;
    good(1);
    tag[num_xings-1].playback = 1'b1;
    good(1);

    // Priority with two faults
    add(PlaceNormal, 0, 0, NumFlaws'((1 << FlawCrc) | (1 << FlawKind)), ExchCrc);
    good(1);
    add(PlaceNormal, 0, 0, NumFlaws'((1 << FlawRegion) | (1 << FlawBx)), ExchId);
    add(PlaceNormal, 0, 0, NumFlaws'((1 << FlawPlayback) | (1 << FlawBank)), ExchPlayback);
    good(1);

    // Three bad then good keeps the lane up
    flawed(FlawCrc, ExchCrc);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    flawed(FlawKind, ExchId);
    good(1);

    // Playback and bank frames do not break a row of bad frames
    flawed(FlawCrc, ExchCrc);
    flawed(FlawPlayback, ExchPlayback);
    add(PlaceGap, 0, 4, '0, ExchFraming);
    flawed(FlawBank, ExchBank);
    flawed(FlawRegion, ExchId);
    add(PlaceLate, 0, 0, '0, ExchWindow);
    good(3);

    // Realign, with playback and bank frames while aligning
    while (next_bx != 0) good(1);
    good(3);
    flawed(FlawPlayback, ExchPlayback);
    good(2);
    flawed(FlawBank, ExchBank);
    good(5);
    tag[num_xings-1].exch_mask = 4'b0011;
    good(4);

    // BX and BC0 mismatches take an up lane down at once
    flawed(FlawBx, ExchBx);
    while (next_bx != 0) good(1);
    good(12);
    flawed(FlawBc0, ExchBx);
    while (next_bx != 0) good(1);

    // Bad frames while aligning
    good(4);
    flawed(FlawCrc, ExchCrc);
    while (next_bx != 0) good(1);
    good(2);
    flawed(FlawBx, ExchBx);
    while (next_bx != 0) good(1);
    good(1);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    while (next_bx != 0) good(1);
    good(3);
    flawed(FlawLink, ExchId);
    while (next_bx != 0) good(1);
    good(4);
    drop_at[start_cycle[num_xings-1]+7] = 1'b1;
    while (next_bx != 0) good(1);
    good(6);
    add(PlaceEarlySof, 0, 5, '0, ExchFraming);
    while (next_bx != 0) good(1);
    good(12);

    // Word 0 at each place of the window, up lane
    for (int sh = 0; sh < 3; sh++) add(PlaceNormal, sh, 0, '0, ExchGood);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    repeat (3) add(PlaceNormal, 2, 0, '0, ExchGood);
    add(PlaceNone, 0, 0, '0, ExchWindow);

    // Expected ID read in exactly one cycle, and changed between crossings
    for (int i = 0; i < 6; i++) begin
      good(1);
      id_jitter[num_xings-1] = 1'b1;
    end
    good(1);
    region_id[0][num_xings-1] = 6'd5;
    region_id[1][num_xings-1] = 6'd63;
    good(2);

    // Relock with a crossing in flight, then a pause of the timeline
    good(3);
    drop_at[start_cycle[num_xings-2]+7] = 1'b1;
    good(6);
    drop_at[next_start+8] = 1'b1;
    pause(47, 13);
    good(3);
    while (next_bx != 0) good(1);
    good(14);

    // Reset in a pause of the timeline
    reset_at[next_start+10] = 1'b1;
    reset_at[next_start+11] = 1'b1;
    pause(40, 9);
    good(8);

    // LANES UNDER TEST
    // Lane 0 enters at the sample of X(n), lane 1 one cycle later, lane 2
    // inside a crossing with a BX frame, and lane 3 stays in. Bad frames of
    // every class follow, then a BX 0 crossing whose X(n) is 0 for lanes 0
    // and 2 and 1 for lane 1.
    while (next_bx != 0) good(1);
    good(16);
    test_first = num_xings;
    good(3);
    flawed(FlawBx, ExchBx);
    add(PlaceNone, 0, 0, '0, ExchWindow);
    flawed(FlawCrc, ExchCrc);
    add(PlaceGap, 0, 3, '0, ExchFraming);
    flawed(FlawKind, ExchId);
    flawed(FlawPlayback, ExchPlayback);
    flawed(FlawBank, ExchBank);
    while (next_bx != 0) good(1);
    rejoin_bx0 = num_xings;
    good(48);
    test_between(0, start_cycle[test_first+2] - 1, start_cycle[rejoin_bx0] - 1);
    test_between(1, start_cycle[test_first+2], start_cycle[rejoin_bx0]);
    test_between(2, start_cycle[test_first+3] + 8, start_cycle[rejoin_bx0-2] + 5);

    // Lane 3 carries the pattern under test from crossing B + 21 to B + 30
    // and rejoins at B + 32. The bit rises after the frame of B + 20 and
    // two cycles ahead of the pattern, and falls inside B + 30.
    test_between(3, start_cycle[rejoin_bx0+20] + 12, start_cycle[rejoin_bx0+30] + 2);
    prbs_first = start_cycle[rejoin_bx0+20] + 14;
    prbs_last = start_cycle[rejoin_bx0+30];
    prbs_gap = start_cycle[rejoin_bx0+23] + 1;
    prbs_flip = start_cycle[rejoin_bx0+26] + 4;
    clear_at[start_cycle[rejoin_bx0+33]] = 1'b1;
    spot_cycle = start_cycle[rejoin_bx0+31] + 5;

    // Random crossings
    if (num_xings + RandomXings > MaxXings) $fatal(1, "plan longer than MaxXings");
    random_first = next_start;
    add_random(RandomXings);
  endtask

  // RUN
  initial begin
    int last;
    logic [31:0] vector[9];

    errors = 0;
    checks = 0;
    if ($value$plusargs("seed=%d", last)) void'($urandom(last));

    // Reference CRC against a zlib.crc32 value
    vector[0] = 32'h0000_B000;
    for (int w = 1; w < 9; w++) vector[w] = 32'h0101_0101 * 32'(w);
    if (ref_crc(vector) !== 32'h2478_F155) begin
      errors++;
      $display("reference CRC wrong: %08h", ref_crc(vector));
    end

    for (int l = 0; l < NumLanes; l++) begin
      for (int c = 0; c < MaxCycles; c++) begin
        pin_data[l][c] = $urandom();
        pin_valid[l][c] = 1'b0;
        pin_sof[l][c] = $urandom_range(1);
        pin_owner[l][c] = -1;
        exp_events[l][c] = '0;
        exp_tau_check[l][c] = '0;
        test_at[l][c] = 1'b0;
      end
    end
    for (int c = 0; c < MaxCycles; c++) begin
      drop_at[c] = 1'b0;
      reset_at[c] = 1'b0;
      exp_result_valid[c] = 1'b0;
      exp_status_check[c] = 1'b0;
      clear_at[c] = 1'b0;
      exp_prbs_check[c] = 1'b0;
    end
    prbs_fill();
    checks++;
    if (prbs_word(0) !== 32'h7FFF_FFFF || prbs_word(1) !== 32'h3800_0000) begin
      errors++;
      $display("reference pattern wrong: %08h %08h", prbs_word(0), prbs_word(1));
    end

    build_plan();
    for (int n = 0; n < num_xings; n++) render(n);
    put_prbs(PrbsLane, prbs_first, prbs_last, prbs_gap, prbs_flip);
    expect_checker(prbs_flip);
    fill_inputs();
    model();
    hold_state();
    last = start_cycle[num_xings-1] + StatusAt + TauHold;

    // The reference itself against the alignment rule
    for (int l = 0; l < NumLanes; l++) begin
      checks++;
      if (!exp_result[l][start_cycle[first_used]+ResultAt].used ||
          exp_result[l][start_cycle[first_used-1]+ResultAt].used) begin
        errors++;
        $display("REFERENCE lane %0d not used from BX 9 after alignment", l);
      end
    end
    if (last >= MaxCycles) $fatal(1, "plan longer than the pin arrays");

    rst_n = 1'b0;
    drop = 1'b0;
    xing_start = 1'b0;
    held_tag = '0;
    for (int l = 0; l < NumLanes; l++) begin
      link[l] = '0;
      expect_id[l] = '0;
      test[l] = 1'b0;
      prbs_clear[l] = 1'b0;
    end

    for (int c = 0; c <= last; c++) begin
      @(posedge clk);
      #1;
      rst_n = c >= ResetCycles && !reset_at[c];
      drop = drop_at[c];
      xing_start = start_at[c] >= 0;
      held_tag = held_at[c] >= 0 ? tag[held_at[c]] : dtau_tag_t'({$urandom(), $urandom(), $urandom()});
      for (int l = 0; l < NumLanes; l++) begin
        link[l] = on_pins(link[l], pin_data[l][c], pin_valid[l][c], pin_sof[l][c]);
        expect_id[l] = id_drive[group_of(l)][c];
        test[l] = test_at[l][c];
        prbs_clear[l] = (l == PrbsLane) && clear_at[c];
      end
      #6;
      if (c >= ResetCycles) check_cycle(c);
      if (c == spot_cycle) begin
        // Examined from B + 20 plus 15, locked on the ninth word, and 77
        // words counted up to B + 30 plus 1 with the gap left out
        checks++;
        if (prbs_status[PrbsLane].words !== PrbsWordCountBits'(77)) begin
          mismatch(c, PrbsLane, "words at the spot check", 77, int'(prbs_status[PrbsLane].words));
        end
        if (prbs_status[PrbsLane].errors !== PrbsErrorBits'(1)) begin
          mismatch(c, PrbsLane, "errors at the spot check", 1, prbs_status[PrbsLane].errors);
        end
      end
    end

    // Lanes under test, crossing by crossing from the scenario
    expect_used(0, test_first + 1, 1'b1);
    expect_used(0, test_first + 2, 1'b0);
    expect_first_state(0, test_first + 2, LinkDown);
    expect_used(1, test_first + 2, 1'b1);
    expect_first_state(1, test_first + 3, LinkDown);
    expect_first_state(2, test_first + 3, LinkUp);
    expect_first_state(2, test_first + 4, LinkDown);
    expect_first_state(3, test_first + 3, LinkUp);
    expect_used(0, rejoin_bx0 + 8, 1'b0);
    expect_used_range(0, rejoin_bx0 + 9, rejoin_bx0 + 47, 1'b1);
    expect_first_state(1, rejoin_bx0, LinkDown);
    expect_first_state(1, rejoin_bx0 + 16, LinkAligning);
    expect_used_range(1, rejoin_bx0, rejoin_bx0 + 24, 1'b0);
    expect_used_range(1, rejoin_bx0 + 25, rejoin_bx0 + 47, 1'b1);
    expect_used(2, rejoin_bx0 + 8, 1'b0);
    expect_used_range(2, rejoin_bx0 + 9, rejoin_bx0 + 47, 1'b1);
    expect_used_range(3, rejoin_bx0 + 9, rejoin_bx0 + 20, 1'b1);
    expect_used_range(3, rejoin_bx0 + 21, rejoin_bx0 + 40, 1'b0);
    expect_used_range(3, rejoin_bx0 + 41, rejoin_bx0 + 47, 1'b1);

    require(cover_class[LinkDown][ExchWindow], "window frame while down");
    require(cover_class[LinkDown][ExchGood], "good frame while down");
    for (int cls = 0; cls < 8; cls++) begin
      require(cover_class[LinkAligning][cls], $sformatf("class %0d while aligning", cls));
      require(cover_class[LinkUp][cls], $sformatf("class %0d while up", cls));
    end
    require(cover_align, "alignment at BX 0");
    require(cover_up, "aligning to up");
    require(cover_align_fail, "aligning to down");
    require(cover_down_bx, "up to down by BX");
    require(cover_down_count, "up to down by four bad frames");
    require(cover_masked, "masked good frame while up");
    require(cover_tag_playback, "played back crossing while up");
    require(cover_drop_flight, "relock with a crossing in flight");
    require(cover_drop_aligning, "relock while aligning");
    require(cover_reset, "reset between crossings");
    require(cover_id_jitter, "expected ID changing around its read");
    require(cover_held, "crossing under test");
    require(cover_held_up, "up lane entering test");
    require(cover_held_class, "last class kept under test");
    require(cover_quiet_event, "event dropped under test");

    last = 0;
    for (int c = 0; c < MaxCycles; c++) last += exp_status_check[c];
    $display("%0d crossings, %0d cycles with the state checked, %0d checks, %0d mismatches",
             num_xings, last, checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule

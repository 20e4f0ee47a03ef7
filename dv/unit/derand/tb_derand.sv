module tb_derand;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int Fp = Cfg.DerandFragments;
  localparam int Fd = Cfg.DerandDescs;
  localparam int K = Cfg.BusyReaction;
  localparam int NumLinks = ReadoutLinks;
  localparam int NumRows = ReadoutRows;
  localparam int MaxCycles = 80000;
  localparam int MaxFrags = 6000;
  localparam int ResetCycles = 4;
  localparam int StoredAt = 26;  // payload rows checked by backdoor, from the L1A

  localparam int ReadyHigh = 0;
  localparam int ReadyLow = 1;
  localparam int ReadyRandom = 2;

  // DUT
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;
  dtau_timing_status_t               timing;
  dtau_readout_ctrl_t                ctrl;
  logic                              queue;
  dtau_frag_desc_t                   desc;
  logic                              data;
  logic                              row_valid;
  logic                [        2:0] row_index;
  dtau_readout_row_t                 row;
  logic                              marks_clear;
  dtau_daq_t                         daq_tx;
  logic                              daq_ready;
  logic                              busy;
  logic                [OccBits-1:0] payload_occ;
  logic                [OccBits-1:0] desc_occ;
  logic                [OccBits-1:0] payload_high;
  logic                [OccBits-1:0] desc_high;
  logic                              ev_sent;
  logic                              ev_sec;
  logic                              ev_ded;

  always #5 clk = ~clk;

  dtau_derand #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timing_i      (timing),
      .ctrl_i        (ctrl),
      .queue_i       (queue),
      .desc_i        (desc),
      .data_i        (data),
      .row_valid_i   (row_valid),
      .row_index_i   (row_index),
      .row_i         (row),
      .marks_clear_i (marks_clear),
      .daq_tx_o      (daq_tx),
      .daq_ready_i   (daq_ready),
      .busy_o        (busy),
      .payload_occ_o (payload_occ),
      .desc_occ_o    (desc_occ),
      .payload_high_o(payload_high),
      .desc_high_o   (desc_high),
      .ev_sent_o     (ev_sent),
      .ev_sec_o      (ev_sec),
      .ev_ded_o      (ev_ded)
  );

  `include "readout_code.svh"

  // INPUTS SET BY THE SCENARIO
  int cycle;
  bit reset_in;
  bit lock_on;
  int lock_t0;
  int lock_lat;  // release latency of the lock, sets the row phases
  int row_delay;  // latency buffer read to row, 1 or 2
  bit enable_in;
  int busy_on_in;
  int busy_off_in;
  int ready_mode;
  int ready_percent;
  bit clear_next;
  bit strobe_next;
  bit strobe_recorded;

  // L1A UNIT STAND-IN
  bit l1a_pending;
  int l1a_cycle;
  bit l1a_recorded;
  int row_offset_at_l1a;
  logic [EventNumBits-1:0] event_num;
  bit not_sync;
  bit gap_pending;

  // FRAGMENTS
  int num_frags;
  int frag_c[MaxFrags];
  bit frag_data[MaxFrags];
  dtau_frag_desc_t frag_desc[MaxFrags];
  int frag_slot[MaxFrags];
  int frag_row_base[MaxFrags];
  int frag_sec[MaxFrags];
  int frag_ded[MaxFrags];
  bit frag_dead[MaxFrags];
  dtau_readout_row_t rows_sent[$];
  int row_plan[int];  // cycle to fragment * 8 + row
  int stored_check[int];  // cycle to fragment
  dtau_readout_row_t stored[Fp*NumRows];  // payload RAM as written by the bench
  bit planted[int];  // fragment * 64 + row * 8 + link

  // MODEL, VALUES IN THE CURRENT CYCLE
  int queued[$];  // head is on the port or next
  bit port_active;
  int port_word;
  logic [31:0] port_words[$];
  int occ_p;
  int occ_q;
  int high_p;
  int high_q;
  bit hold;
  bit busy_model;
  bit sent_expected;  // the sent event follows the handshake by one edge
  int slot_next;
  int last_done;  // cycle of the last word handshake of the last fragment
  int sec_seen;
  int ded_seen;
  int sec_due;
  int ded_due;
  int sent;

  int errors;
  int checks;

  // COVERAGE
  int cover_word0_empty;
  int cover_word0_queued;
  int cover_back_to_back;
  int cover_truncated;
  int cover_lost;
  int cover_skipped;
  int cover_no_data;
  int cover_full_p;
  int cover_full_q;
  int cover_busy_p;
  int cover_busy_q;
  int cover_hold_kept;
  int cover_enable_off_hold;
  int cover_unlocked;
  int cover_clear;
  int cover_sec;
  int cover_ded;
  int cover_reset_mid;
  int cover_stall;
  int cover_sustained;
  int cover_test_bits;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 30) $display("MISMATCH cycle %0d: %s", cycle, text);
  endfunction

  function automatic int read_at_row(input int p);
    return p == 0 ? 0 : 2 * p - 1;
  endfunction

  // Rows leave the latency buffer in fixed release phases, from c + 3 to c + 20
  function automatic int row_offset();
    return 2 + (lock_lat + 1) % 10 + row_delay;
  endfunction

  function automatic bit locked_now();
    return lock_on && cycle > lock_t0;
  endfunction

  // FRAGMENT WORDS
  task automatic build_words(input int f);
    dtau_frag_desc_t d;
    logic [31:0] header;
    logic [31:0] trailer;
    logic [7:0] test_bits;
    int count;
    d = frag_desc[f];
    port_words.delete();
    header = {
      FragmentMarker,
      2'b00,
      d.region_id,
      d.flags.not_sync,
      d.flags.gap,
      d.flags.truncated,
      d.flags.no_data,
      d.bx
    };
    port_words.push_back(header);
    port_words.push_back({8'h0, d.event_num});
    port_words.push_back(d.orbit);
    frag_sec[f] = 0;
    frag_ded[f] = 0;
    test_bits   = '0;
    if (frag_data[f]) begin
      for (int p = 0; p < NumRows; p++) begin
        for (int k = 0; k < NumLinks; k++) begin
          logic [63:0] pair;
          pair_status_e status;
          status = pair_decode(stored[p*Fp+frag_slot[f]][PairBits*k+:PairBits], pair);
          if (status == PairCorrected) frag_sec[f]++;
          if (status == PairUncorrectable) frag_ded[f]++;
          port_words.push_back(pair[31:0]);
          if (p < NumRows - 1) port_words.push_back(pair[63:32]);
          if (p == NumRows - 1 && k == 0) test_bits = pair[39:32];
        end
      end
    end
    count   = frag_data[f] ? FragmentWords : HeaderOnlyWords;
    trailer = {test_bits, 6'h0, frag_ded[f] != 0, frag_sec[f] != 0, 16'(count)};
    if (test_bits != '0) cover_test_bits++;
    port_words.push_back(trailer);
    port_words.push_back(words_crc(port_words));
    if (port_words.size() != count) $fatal(1, "fragment %0d built with %0d words", f, count);
    sec_due += frag_sec[f];
    ded_due += frag_ded[f];
    if (frag_sec[f] != 0) cover_sec++;
    if (frag_ded[f] != 0) cover_ded++;
  endtask

  // Errors planted in row 0 of the next fragment with data, which the sender
  // may read while the fragment before it ends
  function automatic int next_row0_errors(input bit ded);
    int total;
    total = 0;
    for (int i = 1; i < queued.size(); i++) begin
      if (frag_data[queued[i]]) begin
        for (int k = 0; k < NumLinks; k++) begin
          logic [63:0] pair;
          pair_status_e status;
          status = pair_decode(stored[frag_slot[queued[i]]][PairBits*k+:PairBits], pair);
          if (ded ? status == PairUncorrectable : status == PairCorrected) total++;
        end
        break;
      end
    end
    return total;
  endfunction

  // L1A DECISION IN CYCLE C + 1
  task automatic decide();
    dtau_frag_desc_t d;
    int f;
    bit recorded;
    logic [EventNumBits-1:0] number;
    recorded = l1a_recorded;
    number   = event_num;
    event_num++;
    if (!enable_in) begin
      gap_pending = 1'b1;
      cover_skipped++;
      return;
    end
    if (occ_q == Fd) begin
      gap_pending = 1'b1;
      cover_lost++;
      return;
    end
    if (num_frags >= MaxFrags) $fatal(1, "more than MaxFrags fragments");
    f = num_frags++;
    d = '0;
    d.event_num = number;
    d.bx = recorded ? BxBits'($urandom()) : '0;
    d.orbit = recorded ? $urandom() : '0;
    d.region_id = $urandom();
    d.flags.not_sync = not_sync;
    d.flags.gap = gap_pending;
    d.flags.truncated = recorded && occ_p == Fp;
    d.flags.no_data = !recorded;
    gap_pending = 1'b0;
    frag_c[f] = l1a_cycle;
    frag_desc[f] = d;
    frag_data[f] = recorded && occ_p < Fp;
    frag_dead[f] = 1'b0;
    frag_slot[f] = -1;
    if (d.flags.truncated) cover_truncated++;
    if (d.flags.no_data) cover_no_data++;

    queue = 1'b1;
    desc  = d;
    data  = frag_data[f];
    queued.push_back(f);

    // Rows as the latency buffer hands them on
    if (frag_data[f]) begin
      frag_slot[f] = slot_next;
      slot_next = (slot_next + 1) % Fp;
      frag_row_base[f] = rows_sent.size();
      for (int p = 0; p < NumRows; p++) begin
        dtau_readout_row_t value;
        int at;
        for (int k = 0; k < NumLinks; k++) begin
          logic [63:0] pair;
          pair = {$urandom(), $urandom()};
          if (p == NumRows - 1) pair[63:32] = '0;
          // Output test bits of the crossing, in half of the fragments
          if (p == NumRows - 1 && k == 0 && $urandom_range(1) == 0) pair[39:32] = $urandom();
          value[PairBits*k+:PairBits] = pair_encode(pair);
        end
        rows_sent.push_back(value);
        at = l1a_cycle + row_offset_at_l1a + read_at_row(p);
        if (row_plan.exists(at)) $fatal(1, "two rows planned in cycle %0d", at);
        if (at > l1a_cycle + 20) $fatal(1, "row planned after c + 20");
        row_plan[at] = f * 8 + p;
      end
      stored_check[l1a_cycle+StoredAt] = f;
    end
  endtask

  // RESET OF THE MODEL, AND OF THE L1A UNIT AND LATENCY BUFFER IT STANDS FOR
  task automatic reset_model();
    if (port_active && !daq_ready) cover_reset_mid++;
    foreach (queued[i]) frag_dead[queued[i]] = 1'b1;
    queued.delete();
    port_active = 1'b0;
    port_word = 0;
    occ_p = 0;
    occ_q = 0;
    high_p = 0;
    high_q = 0;
    hold = 1'b0;
    busy_model = 1'b1;
    sent_expected = 1'b0;
    slot_next = 0;
    row_plan.delete();
    l1a_pending = 1'b0;
    event_num = '0;
    not_sync = 1'b1;
    gap_pending = 1'b0;
    last_done = -100;
  endtask

  // CHECKS IN THE CURRENT CYCLE
  task automatic check_cycle();
    bit last;
    checks++;
    if (daq_tx.valid !== port_active) begin
      fail($sformatf("valid %b, expected %b", daq_tx.valid, port_active));
    end else if (port_active) begin
      last = port_word == port_words.size() - 1;
      if (daq_tx.data !== port_words[port_word] || daq_tx.sof !== (port_word == 0) ||
          daq_tx.eof !== last) begin
        fail($sformatf(
             "fragment %0d word %0d: %h sof %b eof %b, expected %h sof %b eof %b",
             queued[0],
             port_word,
             daq_tx.data,
             daq_tx.sof,
             daq_tx.eof,
             port_words[port_word],
             port_word == 0,
             last
             ));
      end
    end
    if (payload_occ !== OccBits'(occ_p) || desc_occ !== OccBits'(occ_q)) begin
      fail($sformatf("occupancy P %0d Q %0d, expected %0d %0d", payload_occ, desc_occ, occ_p, occ_q
           ));
    end
    if (payload_high !== OccBits'(high_p) || desc_high !== OccBits'(high_q)) begin
      fail($sformatf("marks P %0d Q %0d, expected %0d %0d", payload_high, desc_high, high_p, high_q
           ));
    end
    if (busy !== busy_model) fail($sformatf("busy %b, expected %b", busy, busy_model));
    last = port_active && port_word == port_words.size() - 1;
    if (ev_sent !== sent_expected) begin
      fail($sformatf("fragment sent event %b, expected %b", ev_sent, sent_expected));
    end
    sent_expected = last && daq_ready;
    if (ev_sec === 1'b1) sec_seen++;
    if (ev_ded === 1'b1) ded_seen++;
    if ($isunknown({ev_sec, ev_ded})) fail("error events unknown");

    // Error counts of a fragment have moved by its trailer handshake
    if (port_active && daq_ready && port_word == port_words.size() - 2) begin
      int sec_most;
      int ded_most;
      checks++;
      sec_most = sec_due + next_row0_errors(1'b0);
      ded_most = ded_due + next_row0_errors(1'b1);
      if (sec_seen < sec_due || sec_seen > sec_most || ded_seen < ded_due || ded_seen > ded_most)
      begin
        fail($sformatf(
             "fragment %0d trailer: error events %0d and %0d, expected %0d and %0d",
             queued[0],
             sec_seen,
             ded_seen,
             sec_due,
             ded_due
             ));
      end
    end

    // Payload rows by backdoor, pair p at p * Fp + slot
    if (stored_check.exists(cycle) && !frag_dead[stored_check[cycle]]) begin
      int f;
      f = stored_check[cycle];
      for (int p = 0; p < NumRows; p++) begin
        checks++;
        if (u_dut.u_ram.mem[p*Fp+frag_slot[f]] !== rows_sent[frag_row_base[f]+p]) begin
          fail($sformatf(
               "fragment %0d row %0d not at payload address %0d", f, p, p * Fp + frag_slot[f]));
        end
      end
    end
  endtask

  // MODEL UPDATE ON THE EDGE THAT ENDS THE CYCLE
  task automatic update();
    bit handshake;
    bit done;
    int next_p;
    int next_q;

    handshake = port_active && daq_ready;
    done = handshake && port_word == port_words.size() - 1;
    if (port_active && !daq_ready) cover_stall++;
    next_p = occ_p + (queue && data) - (done && frag_data[queued[0]]);
    next_q = occ_q + queue - done;

    if (occ_p >= busy_on_in || occ_q >= Fd - K) begin
      if (!hold && occ_p >= busy_on_in && occ_q < Fd - K) cover_busy_p++;
      if (!hold && occ_p < busy_on_in && occ_q >= Fd - K) cover_busy_q++;
      hold = 1'b1;
    end else if (occ_p < busy_off_in && occ_q < Fd - K) begin
      hold = 1'b0;
    end else if (hold) begin
      cover_hold_kept++;
    end
    if (!enable_in && hold && locked_now()) cover_enable_off_hold++;
    if (!locked_now()) cover_unlocked++;
    busy_model = !locked_now() || (enable_in && hold);

    high_p = marks_clear ? next_p : (next_p > high_p ? next_p : high_p);
    high_q = marks_clear ? next_q : (next_q > high_q ? next_q : high_q);
    occ_p = next_p;
    occ_q = next_q;
    if (occ_p == Fp) cover_full_p++;
    if (occ_q == Fd) cover_full_q++;

    if (done) begin
      void'(queued.pop_front());
      port_active = 1'b0;
      last_done   = cycle;
      sent++;
    end else if (handshake) begin
      port_word++;
    end

    // Word 0 at c + 24, or after the last word of the fragment before
    if (!port_active && queued.size() > 0 && frag_c[queued[0]] + ReadoutLatency <= cycle + 1) begin
      build_words(queued[0]);
      port_active = 1'b1;
      port_word   = 0;
      if (frag_c[queued[0]] + ReadoutLatency == cycle + 1) begin
        if (last_done < cycle) cover_word0_empty++;
      end else begin
        cover_word0_queued++;
      end
      if (last_done == cycle) cover_back_to_back++;
    end
  endtask

  // ONE CYCLE
  // Every cycle runs in this one process, seeded like the scenario, which
  // sets the inputs of the next cycle between two cycle_end events. A task
  // and its callees are copied into every caller in a Verilator build, and
  // with a call in each scenario step the bench grew past 300 MB of C++.
  event cycle_end;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed + 1));
    forever begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle >= MaxCycles) begin
        $display("watchdog: no verdict after %0d cycles", MaxCycles);
        $display("TEST FAILED");
        $fatal(1);
      end

      rst_n = !reset_in;
      timing = '0;
      timing.locked = locked_now();
      timing.bx_start = locked_now() && (cycle - lock_t0) % 10 == 0;
      timing.running = locked_now();
      ctrl.enable = enable_in;
      ctrl.busy_on = OccBits'(busy_on_in);
      ctrl.busy_off = OccBits'(busy_off_in);
      ctrl.l1a_lat = L1aLatBits'($urandom());
      case (ready_mode)
        ReadyHigh: daq_ready = 1'b1;
        ReadyLow:  daq_ready = 1'b0;
        default:   daq_ready = $urandom_range(99) < ready_percent;
      endcase
      marks_clear = clear_next && !reset_in;
      if (marks_clear) cover_clear++;
      clear_next = 1'b0;

      queue = 1'b0;
      desc = dtau_frag_desc_t'({$urandom(), $urandom(), $urandom()});
      data = $urandom_range(1);
      if (reset_in) reset_model();
      else if (l1a_pending) decide();
      l1a_pending = strobe_next && !reset_in;
      l1a_cycle = cycle;
      l1a_recorded = strobe_recorded && locked_now();
      row_offset_at_l1a = row_offset();
      strobe_next = 1'b0;

      if (row_plan.exists(cycle)) begin
        int f;
        int p;
        f = row_plan[cycle] / 8;
        p = row_plan[cycle] % 8;
        row_valid = 1'b1;
        row_index = 3'(p);
        row = rows_sent[frag_row_base[f]+p];
        stored[p*Fp+frag_slot[f]] = row;
      end else begin
        row_valid = 1'b0;
        row_index = 3'($urandom());
        for (int k = 0; k < NumLinks; k++)
        row[PairBits*k+:PairBits] = {$urandom(), $urandom(), $urandom()};
      end

      #5;
      check_cycle();
      if (!reset_in) update();
      ->cycle_end;
    end
  end

  task automatic step();
    @(cycle_end);
  endtask

  // SCENARIO HELPERS
  task automatic cycles(input int count);
    repeat (count) step();
  endtask

  task automatic lock(input int latency);
    lock_on  = 1'b1;
    lock_t0  = cycle + 1;
    lock_lat = latency;
  endtask

  task automatic unlock();
    lock_on = 1'b0;
  endtask

  // An L1A in the next local phase 0, or in the next cycle while unlocked
  task automatic l1a(input bit recorded);
    if (lock_on) begin
      while ((cycle + 1 - lock_t0) % 10 != 0 || cycle + 1 <= lock_t0) step();
    end
    strobe_next = 1'b1;
    strobe_recorded = recorded;
    step();
  endtask

  task automatic crossings(input int count, input int percent, input int recorded_percent);
    repeat (count) begin
      if ($urandom_range(99) < percent) l1a($urandom_range(99) < recorded_percent);
      else cycles(1);
      while (lock_on && (cycle + 1 - lock_t0) % 10 != 0) step();
    end
  endtask

  task automatic wait_idle();
    while (queued.size() != 0 || l1a_pending || strobe_next) step();
    cycles(2);
  endtask

  function automatic int data_ahead(input int f);
    int count;
    count = 0;
    foreach (queued[i]) begin
      if (queued[i] == f) return count;
      if (frag_data[queued[i]]) count++;
    end
    return -1;
  endfunction

  // A fragment whose rows the sender cannot hold yet: two fragments with data
  // ahead of it, the first not yet into its data words
  function automatic bit plant_ok(input int f);
    if (!frag_data[f] || frag_dead[f] || cycle < frag_c[f] + StoredAt + 1) return 0;
    if (data_ahead(f) < 2) return 0;
    foreach (queued[i]) begin
      if (frag_data[queued[i]]) return !(port_active && i == 0 && port_word >= 3);
    end
    return 0;
  endfunction

  task automatic flip(input int f, input int p, input int k, input int position);
    int address;
    address = p * Fp + frag_slot[f];
    u_dut.u_ram.mem[address][PairBits*k+position] ^= 1'b1;
    stored[address][PairBits*k+position] ^= 1'b1;
  endtask

  // One upset per pair, so every pair has a single or a double error
  task automatic plant(input int f, input int p, input int k, input int first, input int second);
    if (!plant_ok(f)) $fatal(1, "upset planted in fragment %0d the sender may hold", f);
    if (planted.exists(f * 64 + p * 8 + k)) return;
    planted[f*64+p*8+k] = 1'b1;
    flip(f, p, k, first);
    if (second >= 0) flip(f, p, k, second);
  endtask

  function automatic int eligible(input int skip);
    foreach (queued[i]) begin
      if (plant_ok(queued[i])) begin
        if (skip == 0) return queued[i];
        skip--;
      end
    end
    return -1;
  endfunction

  // Random single and double upsets in every fragment the sender cannot hold
  task automatic plant_random();
    int f;
    int n;
    n = 0;
    f = eligible(n);
    while (f >= 0) begin
      repeat ($urandom_range(
          3
      )) begin
        int a;
        int b;
        a = $urandom_range(PairBits - 1);
        b = $urandom_range(1) ? -1 : (a + $urandom_range(PairBits - 1, 1)) % PairBits;
        plant(f, $urandom_range(NumRows - 1), $urandom_range(NumLinks - 1), a, b);
      end
      n++;
      f = eligible(n);
    end
  endtask

  task automatic random_traffic(input int count);
    repeat (count) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 3) enable_in = !enable_in;
      else if (pick < 6) begin
        busy_on_in  = $urandom_range(Fp - K, 1);
        busy_off_in = $urandom_range(busy_on_in, 1);
      end else if (pick < 8) clear_next = 1'b1;
      else if (pick < 9) not_sync = 1'b0;
      if (!enable_in && $urandom_range(9) == 0) enable_in = 1'b1;
      ready_mode = ReadyRandom;
      ready_percent = $urandom_range(4) == 0 ? 10 : 60;
      if ($urandom_range(15) == 0) begin
        ready_mode = ReadyLow;
        crossings(8, 80, 70);
        plant_random();
        ready_mode = ReadyRandom;
      end
      crossings(1, 45, 75);
    end
  endtask

  `include "unit_require.svh"

  // RUN
  initial begin
    int seed;
    int f;
    int peak_q;
    int sustained;

    errors = 0;
    checks = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (readout_code_selftest() != 0) begin
      errors++;
      $display("reference SECDED or CRC wrong");
    end

    cycle = -1;
    num_frags = 0;
    sec_seen = 0;
    ded_seen = 0;
    sec_due = 0;
    ded_due = 0;
    sent = 0;
    lock_on = 1'b0;
    lock_t0 = 0;
    lock_lat = 64;
    row_delay = 1;
    enable_in = 1'b1;
    busy_on_in = Fp - K;
    busy_off_in = Fp / 4;
    ready_mode = ReadyHigh;
    ready_percent = 100;
    clear_next = 1'b0;
    strobe_next = 1'b0;
    strobe_recorded = 1'b0;
    foreach (stored[a]) stored[a] = 'x;
    // The DUT runs in two states in the team simulator, where rst_n going
    // from x to 0 at time 0 is no edge. Reset falls from 1 after time 0, so
    // it acts before the first clock edge.
    #1 rst_n = 1'b0;
    timing = '0;
    ctrl = '0;
    queue = 1'b0;
    desc = '0;
    data = 1'b0;
    row_valid = 1'b0;
    row_index = '0;
    row = '0;
    marks_clear = 1'b0;
    daq_ready = 1'b0;
    reset_in = 1'b1;
    reset_model();
    cycles(ResetCycles);
    reset_in = 1'b0;

    // Unlocked after reset, busy high
    cycles(20);
    lock(64);
    cycles(30);

    // One fragment with data and one without, alone
    l1a(1);
    wait_idle();
    l1a(0);
    wait_idle();

    // One L1A every eight crossings is sustained, every fragment leaving at
    // c + 24. A fragment is queued until its last word, so Q and P reach 2.
    peak_q = 0;
    sustained = cover_word0_empty;
    repeat (8) begin
      l1a(1);
      repeat (79) begin
        step();
        if (desc_occ > peak_q) peak_q = desc_occ;
      end
    end
    checks++;
    if (peak_q > 2 || cover_word0_empty != sustained + 8) begin
      fail($sformatf(
           "one L1A every eight crossings: Q up to %0d, %0d of 8 fragments at c + 24",
           peak_q,
           cover_word0_empty - sustained
           ));
    end else begin
      cover_sustained++;
    end
    wait_idle();

    // L1A in every crossing with the DAQ ready, into truncation
    crossings(Fd + 8, 100, 100);
    wait_idle();

    // Only fragments without data, DAQ stalled, busy on Q
    ready_mode = ReadyLow;
    while (occ_q < Fd - K + 1) l1a(0);
    cycles(5);
    ready_mode = ReadyHigh;
    wait_idle();

    // DAQ stalled until the descriptors are full, then lost L1As, with
    // upsets planted in the queued payload
    ready_mode = ReadyLow;
    clear_next = 1'b1;
    while (occ_q < Fd) l1a(occ_p < Fp ? 1'b1 : $urandom_range(1));
    crossings(3, 100, 100);
    cycles(20);
    f = eligible(0);
    if (f < 0 || eligible(1) < 0) begin
      fail("fewer than two stored fragments for the directed upsets");
    end else begin
      plant(f, 0, 0, 5, -1);  // data bit
      plant(f, 2, 5, 0, -1);  // overall parity
      plant(f, 3, 7, 32, -1);  // check bit
      plant(f, 4, 2, 71, -1);  // upper half of the word 8 pair
      f = eligible(1);
      plant(f, 1, 3, 10, 20);
      plant(f, 1, 4, 33, -1);
      plant(f, 4, 6, 3, 60);  // word 8 sent with its stored bits
    end
    ready_mode = ReadyRandom;
    ready_percent = 30;
    cycles(200);
    ready_mode = ReadyHigh;
    wait_idle();

    // Hysteresis on P with the thresholds moved, and ENABLE cleared while
    // busy holds
    busy_on_in  = Fp - K > 2 ? Fp - K - 1 : Fp - K;
    busy_off_in = 1;
    ready_mode  = ReadyLow;
    while (occ_p < busy_on_in + 1) l1a(1);
    cycles(5);
    enable_in = 1'b0;
    crossings(3, 100, 100);
    ready_mode = ReadyRandom;
    ready_percent = 20;
    cycles(300);
    enable_in = 1'b1;
    crossings(2, 100, 100);
    ready_mode = ReadyHigh;
    wait_idle();

    // Relock with rows in flight, then L1As while unlocked in every cycle
    busy_on_in  = Fp - K;
    busy_off_in = Fp / 4;
    crossings(3, 100, 100);
    l1a(1);
    cycles(3);
    unlock();
    cycles(30);
    ready_mode = ReadyRandom;
    ready_percent = 50;
    repeat (Fd / 2) begin
      strobe_next = 1'b1;
      strobe_recorded = 1'b1;
      step();
    end
    cycles(40);
    lock(8);
    crossings(40, 100, 80);
    ready_mode = ReadyHigh;
    wait_idle();

    // Random traffic and thresholds
    random_traffic(600);
    ready_mode = ReadyHigh;
    wait_idle();

    // Reset in the middle of a fragment with the DAQ stalled
    enable_in = 1'b1;
    l1a(1);
    l1a(1);
    ready_mode = ReadyHigh;
    while (!(port_active && port_word == 40)) step();
    ready_mode = ReadyLow;
    cycles(10);
    reset_in = 1'b1;
    cycles(3);
    reset_in = 1'b0;
    unlock();
    cycles(10);
    ready_mode = ReadyRandom;
    cycles(30);

    // A buffer with one more cycle of read latency, rows up to c + 20
    row_delay = 2;
    lock(8);
    crossings(30, 100, 80);
    random_traffic(300);
    unlock();
    cycles(25);
    lock(9);
    random_traffic(300);
    ready_mode = ReadyHigh;
    wait_idle();
    cycles(20);

    checks++;
    if (sec_seen != sec_due || ded_seen != ded_due) begin
      fail($sformatf(
           "%0d corrected and %0d uncorrectable events, expected %0d and %0d",
           sec_seen,
           ded_seen,
           sec_due,
           ded_due
           ));
    end

    require(cover_word0_empty, "word 0 at c + 24 with nothing queued");
    require(cover_word0_queued, "word 0 after the fragment before");
    require(cover_back_to_back, "fragments back to back");
    require(cover_truncated, "truncated fragment");
    require(cover_lost, "lost L1A");
    require(cover_skipped, "skipped L1A");
    require(cover_no_data, "fragment without data");
    require(cover_full_p, "payload full");
    require(cover_full_q, "descriptors full");
    require(cover_busy_p, "busy set by P");
    require(cover_busy_q, "busy set by Q");
    require(cover_hold_kept, "busy held between the thresholds");
    require(cover_enable_off_hold, "ENABLE cleared while busy holds");
    require(cover_unlocked, "unlocked");
    require(cover_clear, "marks cleared");
    require(cover_sec, "corrected pair");
    require(cover_ded, "uncorrectable pair");
    require(cover_reset_mid, "reset in a stalled fragment");
    require(cover_stall, "DAQ not ready with a word on the port");
    require(cover_sustained, "one L1A every eight crossings");
    require(cover_test_bits, "output test bits in a trailer");

    $display(
        "%0d fragments queued, %0d sent, %0d cycles, %0d corrected and %0d uncorrectable pairs",
        num_frags, sent, cycle, sec_due, ded_due);
    $display("%0d truncated and %0d without data, %0d L1As lost and %0d skipped", cover_truncated,
             cover_no_data, cover_lost, cover_skipped);
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule

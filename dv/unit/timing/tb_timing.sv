module tb_timing;
  import dtau_pkg::*;

  localparam int unsigned MaxErrors = 20;
  localparam longint WatchdogCycles = 400_000;
  localparam int unsigned LaneGroups = lane_groups(CfgBuild);

  logic                                     clk;
  logic                                     rst_n;
  logic                                     bc0;
  logic                [  OrbitLenBits-1:0] orbit_len;
  logic                [ReleaseLatBits-1:0] release_lat;
  logic                                     relock;
  logic                                     commit_valid;
  logic                [     OrbitBits-1:0] commit_orbit;
  logic                                     lut_init_done;
  logic                [  RegionIdBits-1:0] region_id;
  logic                [  NumExchLanes-1:0] exch_mask;
  dtau_rel_t                                rel;
  dtau_rel_t           [    LaneGroups-1:0] lane_rel;
  logic                [    LaneGroups-1:0] drop_lanes;
  dtau_timing_status_t                      status;

  dtau_timing dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bc0_i          (bc0),
      .orbit_len_i    (orbit_len),
      .release_lat_i  (release_lat),
      .relock_i       (relock),
      .commit_valid_i (commit_valid),
      .commit_orbit_i (commit_orbit),
      .lut_init_done_i(lut_init_done),
      .region_id_i    (region_id),
      .exch_mask_i    (exch_mask),
      .rel_o          (rel),
      .lane_rel_o     (lane_rel),
      .drop_lanes_o   (drop_lanes),
      .status_o       (status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------

  // Release and local time are computed from the lock cycle by division, so
  // the model shares no counter structure with the design.
  longint                       cycle = 0;
  int                           errors = 0;
  longint                       checks = 0;

  bit                           m_locked = 0;
  longint                       m_t0;
  longint                       m_lat;
  longint                       m_ol;
  longint                       m_drop_at = -1;
  bit                           m_err_next = 0;
  bit                           m_lut_prev = 0;
  logic      [RegionIdBits-1:0] m_region_prev = '0;
  logic      [NumExchLanes-1:0] m_mask_prev = '0;
  longint                       m_orbit = 0;
  bit                           m_bank = 0;
  dtau_tag_t                    m_tag = '0;

  typedef enum int {
    MIdle,
    MWait,
    MHold
  } m_commit_e;
  m_commit_e m_commit = MIdle;
  longint m_commit_cycle;
  logic [OrbitBits-1:0] m_target;
  longint m_hold_end;

  // Events seen, so a scenario cannot pass without doing its job
  int n_swaps = 0;
  int n_bc0_errors = 0;
  int n_drops = 0;
  int n_locks = 0;
  int n_starts = 0;
  int n_bx_starts = 0;

  function automatic bit model_active(longint c);
    return m_locked && c >= m_t0 + m_lat;
  endfunction

  task automatic mismatch(string what, longint seen, longint expected);
    errors++;
    $display("MISMATCH cycle %0d %s expected %0d seen %0d", cycle, what, expected, seen);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "too many mismatches");
    end
  endtask

  // One release output against the model of this cycle
  task automatic check_release(string name, dtau_rel_t value, bit exp_active, bit exp_start,
                               longint phase);
    if (value.active !== exp_active) mismatch({name, ".active"}, value.active, exp_active);
    if (value.start !== exp_start) mismatch({name, ".start"}, value.start, exp_start);
    if (exp_active) begin
      if (value.phase !== 4'(phase)) mismatch({name, ".phase"}, value.phase, phase);
      if (value.tag.bx !== m_tag.bx) mismatch({name, ".tag.bx"}, value.tag.bx, m_tag.bx);
      if (value.tag.bc0 !== m_tag.bc0) mismatch({name, ".tag.bc0"}, value.tag.bc0, m_tag.bc0);
      if (value.tag.orbit !== m_tag.orbit)
        mismatch({name, ".tag.orbit"}, value.tag.orbit, m_tag.orbit);
      if (value.tag.bank !== m_tag.bank) mismatch({name, ".tag.bank"}, value.tag.bank, m_tag.bank);
      if (value.tag.lut_ready !== m_tag.lut_ready)
        mismatch({name, ".tag.lut_ready"}, value.tag.lut_ready, m_tag.lut_ready);
      if (value.tag.playback !== 1'b0) mismatch({name, ".tag.playback"}, value.tag.playback, 0);
      if (value.tag.region_id !== m_tag.region_id)
        mismatch({name, ".tag.region_id"}, value.tag.region_id, m_tag.region_id);
      if (value.tag.exch_mask !== m_tag.exch_mask)
        mismatch({name, ".tag.exch_mask"}, value.tag.exch_mask, m_tag.exch_mask);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_locked = 0;
      m_drop_at = -1;
      m_err_next = 0;
      m_orbit = 0;
      m_bank = 0;
      m_commit = MIdle;
      m_lut_prev = lut_init_done;
      m_region_prev = region_id;
      m_mask_prev = exch_mask;
    end else begin
      bit exp_drop;
      bit exp_active;
      bit exp_start;
      bit exp_bx_start;
      longint k;
      longint n;
      longint phase;

      // Drop scheduled for this cycle
      exp_drop = cycle == m_drop_at;
      if (exp_drop) begin
        m_locked  = 0;
        m_drop_at = -1;
        n_drops++;
      end

      // Expected release of this cycle
      exp_active = model_active(cycle);
      exp_start = 0;
      phase = 0;
      if (exp_active) begin
        k = cycle - m_t0 - m_lat;
        n = k / CyclesPerBx;
        phase = k % CyclesPerBx;
        exp_start = phase == 0;
        if (exp_start) begin
          m_tag.bx = BxBits'(n % m_ol);
          m_tag.orbit = OrbitBits'(n / m_ol);
          m_tag.bc0 = m_tag.bx == 0;
          m_tag.lut_ready = m_lut_prev;
          m_tag.region_id = m_region_prev;
          m_tag.exch_mask = m_mask_prev;
          if (m_commit == MWait && cycle >= m_commit_cycle + 2 && m_tag.bx == 0 &&
              !logic'(32'(m_tag.orbit - m_target) >> 31)) begin
            m_bank = !m_bank;
            m_commit = MHold;
            m_hold_end = cycle + CommitHold;
            n_swaps++;
          end
          m_tag.bank = m_bank;
          n_starts++;
        end
      end
      if (m_commit == MHold && cycle == m_hold_end) m_commit = MIdle;
      if (m_locked) m_orbit = (cycle - m_t0) / (CyclesPerBx * m_ol);

      // Compare
      checks++;
      for (int group = 0; group < LaneGroups; group++) begin
        if (drop_lanes[group] !== exp_drop)
          mismatch($sformatf("drop_lanes[%0d]", group), drop_lanes[group], exp_drop);
        check_release($sformatf("lane_rel[%0d]", group), lane_rel[group], exp_active, exp_start,
                      phase);
      end
      if (status.locked !== m_locked) mismatch("locked", status.locked, m_locked);
      exp_bx_start = m_locked && (cycle - m_t0) % CyclesPerBx == 0;
      if (status.bx_start !== exp_bx_start) mismatch("bx_start", status.bx_start, exp_bx_start);
      if (exp_bx_start) n_bx_starts++;
      if (status.running !== exp_active) mismatch("running", status.running, exp_active);
      check_release("rel", rel, exp_active, exp_start, phase);
      if (status.ev_bc0_error !== m_err_next)
        mismatch("ev_bc0_error", status.ev_bc0_error, m_err_next);
      if (status.ev_bc0_error === 1'b1) n_bc0_errors++;
      if (status.orbit !== OrbitBits'(m_orbit)) mismatch("orbit", status.orbit, m_orbit);
      if (status.commit_pending !== (m_commit != MIdle))
        mismatch("commit_pending", status.commit_pending, m_commit != MIdle);
      if (status.active_bank !== m_bank) mismatch("active_bank", status.active_bank, m_bank);

      // Inputs of this cycle
      m_err_next = 0;
      if (m_locked) begin
        longint local_k;
        local_k = cycle - m_t0;
        if (bc0 && local_k % (CyclesPerBx * m_ol) != 0) m_err_next = 1;
        if (!bc0 && local_k / (CyclesPerBx * m_ol) >= 1 && local_k % (CyclesPerBx * m_ol) == 0)
          m_err_next = 1;
      end
      if (relock && m_drop_at < 0) begin
        if (exp_active) m_drop_at = cycle + (CyclesPerBx - phase);
        else m_drop_at = cycle + 1;
      end
      if (!m_locked && bc0 && !relock) begin
        m_locked = 1;
        m_t0 = cycle;
        m_lat = release_lat == 0 ? 1 : longint'(release_lat);
        m_ol = orbit_len;
        m_orbit = 0;
        n_locks++;
      end
      if (commit_valid) begin
        m_commit = MWait;
        m_commit_cycle = cycle;
        m_target = commit_orbit;
      end
      m_lut_prev = lut_init_done;
      m_region_prev = region_id;
      m_mask_prev = exch_mask;
    end
    cycle++;
  end

  always @(negedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("MISMATCH cycle %0d watchdog expired", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------

  // Timing system model: bc0 every gen_period cycles from gen_next
  bit     gen_on = 0;
  longint gen_period;
  longint gen_next;
  longint gen_skip = -1;
  longint gen_extra = -1;

  // The region ID and the mask change in random cycles, so a tag that takes
  // them one cycle early or late shows.
  always @(negedge clk) begin
    if ($urandom_range(3) == 0) region_id <= RegionIdBits'($urandom);
    if ($urandom_range(3) == 0) exch_mask <= NumExchLanes'($urandom);
  end

  always @(negedge clk) begin
    bc0 <= (gen_on && cycle == gen_next && cycle != gen_skip) || cycle == gen_extra;
    if (gen_on && cycle == gen_next) gen_next += gen_period;
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // Start the timing system so that its next bc0 falls `delay` cycles from now
  task automatic start_bc0(longint ol, longint delay);
    @(negedge clk);
    gen_period = ol * CyclesPerBx;
    gen_next = cycle + delay;
    gen_on = 1;
  endtask

  task automatic pulse_relock();
    @(negedge clk);
    relock <= 1'b1;
    @(negedge clk);
    relock <= 1'b0;
  endtask

  task automatic pulse_commit(logic [OrbitBits-1:0] target);
    @(negedge clk);
    commit_valid <= 1'b1;
    commit_orbit <= target;
    @(negedge clk);
    commit_valid <= 1'b0;
  endtask

  task automatic wait_release_phase(int phase);
    do @(negedge clk); while (!(rel.active && rel.phase == 4'(phase)));
  endtask

  // Relock, then configure and lock again on the generator
  task automatic relock_with(longint ol, longint lat);
    gen_on = 0;
    pulse_relock();
    wait_cycles(CyclesPerBx + 2);
    orbit_len   <= OrbitLenBits'(ol);
    release_lat <= ReleaseLatBits'(lat);
    start_bc0(ol, 5);
  endtask

  task automatic expect_count(string what, int seen, int minimum);
    if (seen < minimum) begin
      errors++;
      $display("MISMATCH %s: expected at least %0d seen %0d", what, minimum, seen);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    bc0 = 1'b0;
    relock = 1'b0;
    commit_valid = 1'b0;
    commit_orbit = '0;
    lut_init_done = 1'b0;
    region_id = '0;
    exch_mask = '0;
    orbit_len = 12'd16;
    release_lat = 10'd64;
    wait_cycles(10);
    rst_n <= 1'b1;

    // Lock, BX wrap at 16, init done in the first orbit
    start_bc0(16, 20);
    wait_cycles(200);
    lut_init_done <= 1'b1;
    wait_cycles(16 * 10 * 4);

    // Misplaced bc0 in orbit 4, missing bc0 in orbit 5
    gen_extra = gen_next + 37;
    wait_cycles(160);
    gen_skip = gen_next;
    wait_cycles(160 * 2);
    expect_count("bc0 errors", n_bc0_errors, 2);

    // Misplaced bc0 in the first orbit after lock is reported
    relock_with(17, 3);
    gen_extra = gen_next + 50;
    wait_cycles(17 * 10 * 3);
    expect_count("bc0 errors", n_bc0_errors, 3);

    // Relock in the middle of a release, then release at L = 1 and OL = 100
    wait_release_phase(4);
    relock_with(100, 1);
    wait_cycles(100 * 10 * 2 + 50);

    // Relock while locked but before the first release
    gen_on = 0;
    pulse_relock();
    wait_cycles(20);
    release_lat <= 10'd200;
    start_bc0(16, 3);
    wait_cycles(50);
    pulse_relock();
    wait_cycles(20);

    // Relock while unlocked only restarts the wait
    pulse_relock();
    wait_cycles(5);
    gen_on = 0;
    release_lat <= 10'd0;
    start_bc0(16, 7);
    wait_cycles(16 * 10 * 3);

    // Further latencies and orbit lengths
    relock_with(16, 2);
    wait_cycles(400);
    relock_with(33, 1023);
    wait_cycles(1023 + 33 * 10 * 3);
    relock_with(3564, 64);
    wait_cycles(3564 * 10 * 2 + 200);

    // Commit at a future orbit, then at a past one
    relock_with(16, 20);
    wait_cycles(40);
    pulse_commit(32'd3);
    while (status.commit_pending) @(negedge clk);
    wait_cycles(30);
    pulse_commit(32'hFFFF_FFF0);
    while (status.commit_pending) @(negedge clk);

    // Commit at the orbit in release, then targets just inside and just
    // outside half the range from the next BX 0
    pulse_commit(rel.tag.orbit);
    while (status.commit_pending) @(negedge clk);
    pulse_commit(rel.tag.orbit + 1 - 32'h7FFF_FFFF);
    while (status.commit_pending) @(negedge clk);
    pulse_commit(rel.tag.orbit + 1 + 32'h8000_0000);
    wait_cycles(16 * 10 * 3);
    if (!status.commit_pending) begin
      errors++;
      $display("MISMATCH commit beyond half the range swapped");
    end

    // Commit pending across a relock swaps after the new lock
    relock_with(16, 20);
    wait_cycles(16 * 10 * 2);
    expect_count("swaps", n_swaps, 5);
    expect_count("drops", n_drops, 9);
    expect_count("locks", n_locks, 8);
    expect_count("starts", n_starts, 2000);
    expect_count("BX starts", n_bx_starts, 2000);

    $display("checks: %0d cycles, swaps %0d, bc0 errors %0d, drops %0d", checks, n_swaps,
             n_bc0_errors, n_drops);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", errors);
    end
    $finish;
  end

endmodule

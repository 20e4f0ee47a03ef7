module tb_spy;
  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int Links = Cfg.NumLinks;
  localparam int Crossings = 64;
  localparam int MaxXings = 1024;
  localparam int ResponseBound = 8;  // cycles a served window access may take
  localparam int RegisterLatency = 1;  // SPY_CTRL and refused accesses, from the response flop
  localparam int RamLatency = 3;  // served RAM reads and writes
  // The register block leaves reset with the spy's reset input, and its first
  // window request comes two cycles after its first AXI handshake.
  localparam int ResetToRequest = 3;
  localparam longint WatchdogCycles = 400_000;
  localparam int MaxErrors = 20;
  localparam logic [15:0] CtrlWord = 16'h8000;
  localparam int ValidLow = 288;
  localparam int ValidHigh = 289;

  // DUT
  logic                            clk;
  logic                            rst_n;
  dtau_rel_t                       rel;
  logic          [Links-1:0][31:0] word;
  logic                            word_valid;
  logic          [      2:0]       word_index;
  logic          [Links-1:0]       col_valid;
  logic                            col_valid_strobe;
  logic          [Links-1:0][31:0] word_out;
  logic          [Links-1:0]       col_valid_out;
  logic                            playback_out;
  dtau_win_req_t                   win_req;
  dtau_win_rsp_t                   win_rsp;

  dtau_spy #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .rel_i             (rel),
      .word_i            (word),
      .word_valid_i      (word_valid),
      .word_index_i      (word_index),
      .col_valid_i       (col_valid),
      .col_valid_strobe_i(col_valid_strobe),
      .word_o            (word_out),
      .col_valid_o       (col_valid_out),
      .playback_o        (playback_out),
      .win_req_i         (win_req),
      .win_rsp_o         (win_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  int     errors = 0;
  int     checks = 0;
  int     play_checks = 0;  // words and validity taken from the RAM
  int     play_flags = 0;  // release cycles flagged as played back

  task automatic fail(string what);
    errors++;
    $display("MISMATCH cycle %0d %s", cycle, what);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "too many mismatches");
    end
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------

  typedef enum int {
    Pass,
    Capture,
    Play
  } mode_e;

  // Released crossings
  longint xing_release[MaxXings];
  logic [31:0] xing_word[MaxXings][Links][PayloadWords];
  logic xing_valid[MaxXings][Links];
  mode_e xing_mode[MaxXings];
  int xing_slot[MaxXings];
  int xing_capture_id[MaxXings];
  int xing_count = 0;
  int first_live = 0;  // crossings before this one were cut by a reset

  // Spy RAM as the specification describes it
  logic [31:0] ram_word[Crossings][Links][PayloadWords];
  bit ram_word_known[Crossings][Links][PayloadWords];
  logic ram_valid[Crossings][Links];
  bit ram_valid_known[Crossings][Links];

  // SPY_CTRL
  bit ref_arm = 0;
  bit ref_play = 0;
  bit ref_done = 0;
  int ref_started = 0;  // crossings started by the current capture
  int ref_played = 0;  // crossings played since PLAYBACK was set
  int ref_capture_id = 0;
  longint ref_busy_until = -1;  // last cycle of the last crossing captured or played

  function automatic bit ref_busy();
    return ref_arm || ref_play || cycle <= ref_busy_until;
  endfunction

  function automatic logic [31:0] ref_ctrl();
    return {28'b0, ref_busy(), ref_done, ref_play, ref_arm};
  endfunction

  // Pending SPY_CTRL write, applied on the edge that ends its first cycle
  bit            ctrl_write_now = 0;
  logic   [31:0] ctrl_write_data;

  // ---------------------------------------------------------------------------
  // RELEASE TIMELINE
  // ---------------------------------------------------------------------------

  bit            timeline_on = 0;
  longint        next_release = 0;
  int            play_pattern = 0;  // 1 makes every link valid in odd crossings only

  function automatic bit ctrl_refused(logic [31:0] data);
    return (data[0] && (data[1] || ref_play)) || (data[1] && ref_arm);
  endfunction

  task automatic new_crossing();
    int n;
    n = xing_count % MaxXings;
    xing_count++;
    xing_release[n] = cycle;
    for (int k = 0; k < Links; k++) begin
      for (int w = 0; w < PayloadWords; w++) xing_word[n][k][w] = $urandom;
      xing_valid[n][k] = $urandom_range(0, 3) != 0;
    end

    // Decided with the state before this cycle's edge
    xing_mode[n] = Pass;
    xing_slot[n] = 0;
    xing_capture_id[n] = ref_capture_id;
    if (ref_arm && ref_started < Crossings) begin
      xing_mode[n] = Capture;
      xing_slot[n] = ref_started;
      ref_started++;
      ref_busy_until = cycle + 10;
    end else if (ref_play) begin
      xing_mode[n] = Play;
      xing_slot[n] = ref_played % Crossings;
      ref_played++;
      ref_busy_until = cycle + 10;
    end
  endtask

  // ---------------------------------------------------------------------------
  // ONE CYCLE
  // ---------------------------------------------------------------------------

  // Updates of the reference that belong to this cycle's edge
  typedef struct {
    int n;
    int w;
    bit strobe;
  } capture_t;

  capture_t captures[$];
  bit seen_done;
  bit seen_error;
  logic [31:0] seen_rdata;

  task automatic drive_cycle();
    int n, age;
    rel = '0;
    word_valid = 1'b0;
    word_index = 3'($urandom);
    col_valid_strobe = 1'b0;
    for (int k = 0; k < Links; k++) begin
      word[k] = $urandom;
      col_valid[k] = $urandom_range(0, 1);
    end
    captures.delete();

    if (timeline_on && cycle == next_release) begin
      new_crossing();
      next_release = cycle + CyclesPerBx;
    end

    // Crossings still in flight
    for (int back = 0; back < 2; back++) begin
      if (xing_count - 1 - back < first_live) continue;
      n   = (xing_count - 1 - back) % MaxXings;
      age = int'(cycle - xing_release[n]);
      if (age >= 0 && age < CyclesPerBx) begin
        rel.active = 1'b1;
        rel.start  = age == 0;
        rel.phase  = 4'(age);
        rel.tag.bx = BxBits'(n);
      end
      if (age >= 2 && age < 2 + PayloadWords) begin
        word_valid = 1'b1;
        word_index = 3'(age - 2);
        for (int k = 0; k < Links; k++) word[k] = xing_word[n][k][age-2];
        if (xing_mode[n] == Capture) captures.push_back('{n: n, w: age - 2, strobe: 1'b0});
      end
      if (age == CyclesPerBx) begin
        col_valid_strobe = 1'b1;
        for (int k = 0; k < Links; k++) col_valid[k] = xing_valid[n][k];
        if (xing_mode[n] == Capture) captures.push_back('{n: n, w: 0, strobe: 1'b1});
      end
    end
  endtask

  task automatic check_cycle();
    int n, age, slot;
    logic [31:0] want;
    logic want_valid;
    bit want_playback;
    want_playback = 1'b0;
    for (int back = 0; back < 2; back++) begin
      if (xing_count - 1 - back < first_live) continue;
      n = (xing_count - 1 - back) % MaxXings;
      age = int'(cycle - xing_release[n]);
      slot = xing_slot[n];
      if (age == 0 && xing_mode[n] == Play) want_playback = 1'b1;
      if (age >= 2 && age < 2 + PayloadWords) begin
        for (int k = 0; k < Links; k++) begin
          want = xing_word[n][k][age-2];
          if (xing_mode[n] == Play) begin
            if (!ram_word_known[slot][k][age-2]) continue;
            want = ram_word[slot][k][age-2];
            play_checks++;
          end
          checks++;
          if (word_out[k] !== want) begin
            fail($sformatf(
                 "crossing %0d (%s, slot %0d) link %0d word %0d: expected %h seen %h",
                 n,
                 xing_mode[n].name(),
                 slot,
                 k,
                 age - 2,
                 want,
                 word_out[k]
                 ));
          end
        end
      end
      if (age == CyclesPerBx) begin
        for (int k = 0; k < Links; k++) begin
          want_valid = xing_valid[n][k];
          if (xing_mode[n] == Play) begin
            if (!ram_valid_known[slot][k]) continue;
            want_valid = ram_valid[slot][k];
            play_checks++;
          end
          checks++;
          if (col_valid_out[k] !== want_valid) begin
            fail($sformatf(
                 "crossing %0d (%s, slot %0d) link %0d validity: expected %b seen %b",
                 n,
                 xing_mode[n].name(),
                 slot,
                 k,
                 want_valid,
                 col_valid_out[k]
                 ));
          end
        end
      end
    end
    checks++;
    if (playback_out !== want_playback) begin
      fail($sformatf("playback_o expected %b seen %b", want_playback, playback_out));
    end
    if (want_playback) play_flags++;
  endtask

  task automatic update_reference();
    int n, slot;
    foreach (captures[i]) begin
      n = captures[i].n;
      slot = xing_slot[n];
      if (captures[i].strobe) begin
        for (int k = 0; k < Links; k++) begin
          ram_valid[slot][k] = xing_valid[n][k];
          ram_valid_known[slot][k] = 1'b1;
        end
        if (slot == Crossings - 1 && xing_capture_id[n] == ref_capture_id && ref_arm) begin
          ref_arm  = 1'b0;
          ref_done = 1'b1;
        end
      end else begin
        for (int k = 0; k < Links; k++) begin
          ram_word[slot][k][captures[i].w] = xing_word[n][k][captures[i].w];
          ram_word_known[slot][k][captures[i].w] = 1'b1;
        end
      end
    end

    if (ctrl_write_now) begin
      ctrl_write_now = 0;
      if (ctrl_write_data[0] && !ref_arm) begin
        ref_arm = 1'b1;
        ref_done = 1'b0;
        ref_started = 0;
        ref_capture_id++;
      end else if (!ctrl_write_data[0]) begin
        ref_arm = 1'b0;
      end
      if (ctrl_write_data[1] && !ref_play) begin
        ref_play   = 1'b1;
        ref_played = 0;
      end else if (!ctrl_write_data[1]) begin
        ref_play = 1'b0;
      end
    end
  endtask

  // The whole cycle runs in this one process, away from the scenario tasks,
  // so that Verilator does not inline it at every call site. Inputs change 2
  // time units after the edge, after the scenario's own changes at 1.
  initial begin
    #2;
    forever begin
      drive_cycle();
      #1;
      check_cycle();
      seen_done  = win_rsp.done;
      seen_error = win_rsp.error;
      seen_rdata = win_rsp.rdata;
      @(posedge clk);
      update_reference();
      cycle++;
      if (cycle > WatchdogCycles) begin
        $display("MISMATCH cycle %0d watchdog expired", cycle);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
      #2;
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // ---------------------------------------------------------------------------
  // WINDOW ACCESS
  // ---------------------------------------------------------------------------

  function automatic logic [15:0] ram_addr(int slot, int index);
    return 16'(512 * slot + index);
  endfunction

  // Value the specification gives for a served read of a RAM word
  function automatic bit ref_read(int slot, int index, output logic [31:0] value);
    bit known;
    known = 1;
    value = '0;
    if (index < PayloadWords * Links) begin
      value = ram_word[slot][index/PayloadWords][index%PayloadWords];
      known = ram_word_known[slot][index/PayloadWords][index%PayloadWords];
    end else begin
      for (int k = 0; k < Links; k++) begin
        if ((index == ValidLow && k < 32) || (index == ValidHigh && k >= 32)) begin
          value[k%32] = ram_valid[slot][k];
          known &= ram_valid_known[slot][k];
        end
      end
    end
    return known;
  endfunction

  task automatic ref_write(int slot, int index, logic [31:0] data);
    if (index < PayloadWords * Links) begin
      ram_word[slot][index/PayloadWords][index%PayloadWords] = data;
      ram_word_known[slot][index/PayloadWords][index%PayloadWords] = 1'b1;
    end else begin
      for (int k = 0; k < Links; k++) begin
        if ((index == ValidLow && k < 32) || (index == ValidHigh && k >= 32)) begin
          ram_valid[slot][k] = data[k%32];
          ram_valid_known[slot][k] = 1'b1;
        end
      end
    end
  endtask

  // One access as the register block makes it: the request is held until
  // done and dropped for at least one cycle after it.
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         output bit error, output logic [31:0] rdata, output int latency);
    bit refuse_now;
    win_req.valid = 1'b1;
    win_req.write = write;
    win_req.active = 1'b0;
    win_req.addr = addr;
    win_req.wdata = wdata;
    latency = 0;
    refuse_now = addr != CtrlWord && ref_busy();
    if (addr == CtrlWord && write && !ctrl_refused(wdata)) begin
      ctrl_write_now  = 1;
      ctrl_write_data = wdata;
    end
    if (addr == CtrlWord && !write) rdata = ref_ctrl();
    forever begin
      step();
      if (seen_done) break;
      latency++;
      if (latency > ResponseBound) begin
        fail($sformatf("window access to %h not answered within %0d cycles", addr, ResponseBound));
        break;
      end
    end
    if (refuse_now && latency != RegisterLatency)
      fail($sformatf("refused access to %h answered after %0d cycles", addr, latency));
    if (addr != CtrlWord && !refuse_now && latency != RamLatency)
      fail($sformatf("RAM access to %h answered after %0d cycles", addr, latency));
    error = seen_error;
    if (!(addr == CtrlWord && !write)) rdata = seen_rdata;
    else if (seen_rdata !== rdata) begin
      fail($sformatf("SPY_CTRL read: expected %h seen %h", rdata, seen_rdata));
    end
    win_req = '0;
  endtask

  task automatic ctrl_write(logic [31:0] data, bit expect_error);
    bit error;
    logic [31:0] rdata;
    int latency;
    bit refused;
    refused = ctrl_refused(data);
    access (1'b1, CtrlWord, data, error, rdata, latency);
    checks++;
    if (error !== expect_error || refused !== expect_error) begin
      fail($sformatf(
           "SPY_CTRL write %h: expected error %b seen %b (reference %b)",
           data,
           expect_error,
           error,
           refused
           ));
    end
    if (latency != RegisterLatency)
      fail($sformatf("SPY_CTRL write answered after %0d cycles", latency));
    step();
  endtask

  task automatic ctrl_read(output logic [31:0] value);
    bit error;
    int latency;
    access (1'b0, CtrlWord, '0, error, value, latency);
    checks++;
    if (error !== 1'b0 || latency != RegisterLatency) begin
      fail($sformatf("SPY_CTRL read refused or answered after %0d cycles", latency));
    end
    step();
  endtask

  task automatic ram_read(int slot, int index, bit expect_refused);
    bit error, known;
    logic [31:0] rdata, want;
    int latency;
    access (1'b0, ram_addr(slot, index), '0, error, rdata, latency);
    checks++;
    if (error !== expect_refused) begin
      fail($sformatf(
           "read of crossing %0d word %0d: expected error %b seen %b",
           slot,
           index,
           expect_refused,
           error
           ));
    end else if (!expect_refused) begin
      known = ref_read(slot, index, want);
      if (known && rdata !== want) begin
        fail($sformatf(
             "read of crossing %0d word %0d: expected %h seen %h", slot, index, want, rdata));
      end
    end
    step();
  endtask

  task automatic ram_write(int slot, int index, logic [31:0] data, bit expect_refused);
    bit error;
    logic [31:0] rdata;
    int latency;
    access (1'b1, ram_addr(slot, index), data, error, rdata, latency);
    checks++;
    if (error !== expect_refused) begin
      fail($sformatf(
           "write of crossing %0d word %0d: expected error %b seen %b",
           slot,
           index,
           expect_refused,
           error
           ));
    end else if (!expect_refused) begin
      ref_write(slot, index, data);
    end
    step();
  endtask

  function automatic int random_index();
    int r;
    r = $urandom_range(0, PayloadWords * Links + 1);
    return (r < PayloadWords * Links) ? r : ValidLow + (r - PayloadWords * Links);
  endfunction

  task automatic expect_ctrl(logic [31:0] want, string where);
    logic [31:0] value;
    ctrl_read(value);
    checks++;
    if (value[3:0] !== want[3:0])
      fail($sformatf("%s: SPY_CTRL %h, expected %h", where, value, want));
  endtask

  task automatic start_timeline(int offset);
    timeline_on  = 1;
    next_release = cycle + offset;
  endtask

  task automatic stop_timeline();
    timeline_on = 0;
  endtask

  task automatic wait_idle_bound(int bound, string where);
    logic [31:0] value;
    for (int i = 0; i < bound; i++) begin
      ctrl_read(value);
      if (!value[3]) return;
    end
    fail($sformatf("%s: BUSY still set", where));
  endtask

  // The crossing being captured may be left partly written by a reset
  task automatic forget_captured_in_flight();
    int n, age, slot;
    for (int back = 0; back < 2; back++) begin
      if (xing_count - 1 - back < first_live) continue;
      n = (xing_count - 1 - back) % MaxXings;
      age = int'(cycle - xing_release[n]);
      if (xing_mode[n] != Capture || age < 0 || age > CyclesPerBx) continue;
      slot = xing_slot[n];
      for (int k = 0; k < Links; k++) begin
        for (int w = 0; w < PayloadWords; w++) ram_word_known[slot][k][w] = 1'b0;
        ram_valid_known[slot][k] = 1'b0;
      end
    end
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
    idle(ResetToRequest);
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    win_req = '0;
    forget_captured_in_flight();
    timeline_on = 0;
    first_live = xing_count;
    ctrl_write_now = 0;
    ref_arm = 0;
    ref_play = 0;
    ref_done = 0;
    ref_busy_until = -1;
    idle(cycles);
    release_reset();
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIO
  // ---------------------------------------------------------------------------

  initial begin
    logic [31:0] value;
    rst_n   = 1'b0;
    win_req = '0;
    rel     = '0;
    idle(4);
    release_reset();

    // Access in the first cycle the register block can make one
    expect_ctrl(32'h0, "after reset");

    // RAM words while idle, one word of a row at a time
    for (int k = 0; k < Links; k++) begin
      for (int w = 0; w < PayloadWords; w++) begin
        ram_write(5, PayloadWords * k + w, $urandom, 0);
      end
    end
    ram_write(5, ValidLow, 32'hFFFF_FFFF, 0);
    ram_write(5, ValidHigh, 32'hFFFF_FFFF, 0);
    ram_write(5, 3, 32'h1234_5678, 0);
    ram_write(5, ValidLow, 32'h0000_0005, 0);
    for (int i = 0; i < PayloadWords * Links; i++) ram_read(5, i, 0);
    ram_read(5, ValidLow, 0);
    ram_read(5, ValidHigh, 0);

    // Capture of 64 crossings, window refused from the arm on
    start_timeline(7);
    idle(25);
    ctrl_write(32'h1, 0);
    expect_ctrl(32'h9, "capture armed");
    ram_read(5, 3, 1);
    ram_write(5, 3, 32'hDEAD_0000, 1);
    ctrl_write(32'h2, 1);
    ctrl_write(32'h3, 1);
    ctrl_write(32'h1, 0);
    ctrl_write(32'h5, 0);
    for (int i = 0; i < 50; i++) begin
      ram_read($urandom_range(0, Crossings - 1), random_index(), 1);
      idle($urandom_range(0, 12));
    end
    while (ref_arm) begin
      ctrl_read(value);
    end
    expect_ctrl(32'h4, "capture done");
    if (ref_started != Crossings) fail("reference did not capture 64 crossings");

    // Readback of three whole crossings and a random sample
    for (int i = 0; i < PayloadWords * Links; i++) begin
      ram_read(0, i, 0);
      ram_read(Crossings - 1, i, 0);
    end
    for (int x = 0; x < Crossings; x++) begin
      ram_read(x, ValidLow, 0);
      ram_read(x, ValidHigh, 0);
    end
    for (int i = 0; i < 200; i++) ram_read($urandom_range(0, Crossings - 1), random_index(), 0);

    // Playback over the wrap, with the window and ARM refused
    ctrl_write(32'h2, 0);
    expect_ctrl(32'hE, "playback on, DONE kept");
    ctrl_write(32'h1, 1);
    ctrl_write(32'h3, 1);
    ram_write(1, 1, 32'h0, 1);
    idle(400);
    ctrl_write(32'h2, 0);
    idle(300);

    // Releases stop for a while, as at a relock, and the count goes on
    stop_timeline();
    idle(40);
    ram_read(0, 0, 1);
    start_timeline(3);
    idle(120);

    // Stop: the crossing in flight is still played whole and BUSY covers it
    while (int'(cycle - next_release) != -4) step();
    ctrl_write(32'h0, 0);
    ram_read(2, 2, 1);
    wait_idle_bound(12, "playback stop");
    ram_read(2, 2, 0);
    idle(30);

    // Edited crossings replayed, validity replaced by the written words
    for (int x = 0; x < Crossings; x++) begin
      ram_write(x, ValidLow, (x % 2) ? 32'hFFFF_FFFF : 32'h0, 0);
      ram_write(x, ValidHigh, (x % 2) ? 32'h0 : 32'hFFFF_FFFF, 0);
      ram_write(x, random_index(), $urandom, 0);
    end
    ctrl_write(32'h2, 0);
    idle(700);
    ctrl_write(32'h0, 0);
    wait_idle_bound(12, "second playback stop");

    // Cancelled capture: crossings started stay whole, DONE stays 0
    ctrl_write(32'h1, 0);
    idle(57);
    ctrl_write(32'h0, 0);
    expect_ctrl(32'h8, "capture cancelled");
    wait_idle_bound(12, "cancel");
    expect_ctrl(32'h0, "after cancel");
    for (int i = 0; i < 100; i++) ram_read($urandom_range(0, 9), random_index(), 0);

    // Capture armed before lock waits, refuses the window and can be cancelled
    stop_timeline();
    idle(20);
    ctrl_write(32'h1, 0);
    idle(100);
    expect_ctrl(32'h9, "armed, no release");
    ram_read(0, 0, 1);
    ctrl_write(32'h0, 0);
    expect_ctrl(32'h0, "cancelled before release");
    ram_read(0, 0, 0);

    // Capture armed before lock starts at the first release
    ctrl_write(32'h1, 0);
    idle(13);
    start_timeline(5);
    while (ref_arm) idle(20);
    expect_ctrl(32'h4, "capture after lock");
    ctrl_write(32'h2, 0);
    idle(200);

    // A second write of PLAYBACK keeps the count, a refused ARM changes nothing
    ctrl_write(32'h2, 0);
    ctrl_write(32'h3, 1);
    idle(100);

    // Reset in mid-playback, then the earliest access
    do_reset(3);
    expect_ctrl(32'h0, "reset in playback");
    ram_read(7, 7, 0);
    start_timeline(2);
    idle(60);

    // Reset in mid-capture
    ctrl_write(32'h1, 0);
    idle(133);
    do_reset(2);
    expect_ctrl(32'h0, "reset in capture");
    ram_write(9, ValidLow, 32'h5, 0);
    ram_read(9, ValidLow, 0);
    for (int i = 0; i < 60; i++) ram_read($urandom_range(0, 3), random_index(), 0);

    // Reset while a window write is in progress
    win_req.valid = 1'b1;
    win_req.write = 1'b1;
    win_req.addr  = ram_addr(4, 0);
    win_req.wdata = 32'hCAFE_F00D;
    step();
    do_reset(2);
    for (int k = 0; k < Links; k++) ram_word_known[4][k][0] = 1'b0;
    ram_write(4, 0, 32'h600D_600D, 0);
    ram_read(4, 0, 0);
    start_timeline(4);
    ctrl_write(32'h2, 0);
    idle(90);
    ctrl_write(32'h0, 0);
    idle(20);

    $display("%0d checks, %0d of them on played crossings, %0d played releases, %0d mismatches",
             checks, play_checks, play_flags, errors);
    if (errors == 0 && play_checks > 100 * Links && play_flags > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

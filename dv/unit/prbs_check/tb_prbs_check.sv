module tb_prbs_check;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int MaxReported = 30;
  localparam longint ErrorsMax = (64'd1 << PrbsErrorBits) - 1;
  localparam longint WordsMax = (64'd1 << PrbsWordCountBits) - 1;
  localparam int LossesMax = (1 << PrbsLossBits) - 1;
  localparam int SoakCycles = 20000;
  localparam int ClearBefore = 6;  // clean words ahead of the flipped one
  localparam int ClearAfter = 8;

  // DUT
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              test = 1'b0;
  dtau_link_t        word = '0;
  logic              clear = 1'b0;
  dtau_prbs_status_t status;

  always #5 clk = ~clk;

  dtau_prbs_check #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .test_i  (test),
      .word_i  (word),
      .clear_i (clear),
      .status_o(status)
  );

  int cycle = 0;
  int errors = 0;
  int checks = 0;
  string scenario = "start";

  `include "unit_require.svh"

  function automatic void fail(input string text);
    errors++;
    if (errors <= MaxReported) $display("MISMATCH cycle %0d (%s): %s", cycle, scenario, text);
  endfunction

  // ---------------------------------------------------------------------------
  // PATTERN REFERENCE
  // ---------------------------------------------------------------------------

  // Bit-serial PRBS-31, b(i) = b(i - 28) xor b(i - 31). The window holds the
  // next 31 bits of the sequence, oldest in bit 0.
  logic [30:0] src_window;

  function automatic logic src_bit();
    logic bit_out;
    bit_out    = src_window[0];
    src_window = {src_window[3] ^ src_window[0], src_window[30:1]};
    return bit_out;
  endfunction

  function automatic logic [31:0] src_word();
    logic [31:0] value;
    for (int i = 0; i < 32; i++) value[i] = src_bit();
    return value;
  endfunction

  // Generator after reset, b(0) to b(30) all 1
  function automatic void src_start();
    src_window = '1;
  endfunction

  // A random point of the sequence, any 31 bits but zero
  function automatic void src_random();
    do src_window = 31'($urandom()); while (src_window == '0);
  endfunction

  // The word that follows one whose bits 31 to 1 are b(n) to b(n + 30)
  function automatic logic [31:0] follow(input logic [30:0] tail);
    logic seq[63];
    logic [31:0] value;
    for (int i = 0; i < 31; i++) seq[i] = tail[i];
    for (int i = 31; i < 63; i++) seq[i] = seq[i-28] ^ seq[i-31];
    for (int i = 0; i < 32; i++) value[i] = seq[31+i];
    return value;
  endfunction

  function automatic int ones(input logic [31:0] value);
    int n = 0;
    for (int i = 0; i < 32; i++) n += int'(value[i]);
    return n;
  endfunction

  // Distinct random bits, count of them
  function automatic logic [31:0] flips(input int count);
    logic [31:0] mask = '0;
    while (ones(mask) < count) mask[$urandom_range(31, 0)] = 1'b1;
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKER REFERENCE
  // ---------------------------------------------------------------------------

  // Written from the Link test rules word by word. A pending add keeps the
  // cycle its word was examined in and lands on the edge that ends two
  // cycles later.
  typedef struct {
    int examined;
    int bits;
  } add_t;

  add_t m_pending[$];  // adds in flight

  dtau_prbs_state_e m_state;
  bit m_loaded;
  logic [30:0] m_tail;  // bits 31 to 1 of the last word loaded or generated
  int m_matches;
  int m_errored;
  longint m_errors;
  longint m_words;
  int m_losses;

  // Events seen
  int n_locks = 0;
  int n_losses = 0;
  int n_clear_meets_add = 0;
  int n_clear_drops = 0;
  int n_errors_saturated = 0;
  int n_words_saturated = 0;
  int n_losses_saturated = 0;
  int n_locked_words = 0;

  function automatic void model_reset();
    m_state   = PrbsOff;
    m_loaded  = 1'b0;
    m_tail    = '0;
    m_matches = 0;
    m_errored = 0;
    m_errors  = 0;
    m_words   = 0;
    m_losses  = 0;
    m_pending.delete();
  endfunction

  // State and counts after the edge that ends cycle t
  function automatic void model_step(input int t, input bit test_bit, input bit valid,
                                     input logic [31:0] data, input bit clear_bit);
    bit add_due = 1'b0;
    int add_bits = 0;
    bit loss = 1'b0;
    add_t kept[$];

    foreach (m_pending[i]) begin
      if (m_pending[i].examined == t - 2) begin
        add_due  = 1'b1;
        add_bits = m_pending[i].bits;
      end
    end

    if (!test_bit) begin
      m_state   = PrbsOff;
      m_loaded  = 1'b0;
      m_matches = 0;
      m_errored = 0;
    end else if (m_state == PrbsLocked) begin
      if (valid) begin
        logic [31:0] own;
        own    = follow(m_tail);
        m_tail = own[31:1];
        m_pending.push_back('{examined: t, bits: ones(data ^ own)});
        n_locked_words++;
        m_errored = (data != own) ? m_errored + 1 : 0;
        if (m_errored == PrbsLossRun) begin
          loss      = 1'b1;
          m_state   = PrbsSearch;
          m_loaded  = 1'b0;
          m_matches = 0;
          m_errored = 0;
        end
      end
    end else begin
      m_state = PrbsSearch;
      if (valid) begin
        if (m_loaded && data == follow(m_tail)) begin
          m_tail = data[31:1];
          m_matches++;
          if (m_matches == PrbsLockRun) begin
            m_state   = PrbsLocked;
            m_errored = 0;
            n_locks++;
          end
        end else begin
          m_tail    = data[31:1];
          m_loaded  = data[31:1] != '0;
          m_matches = 0;
        end
      end
    end

    if (clear_bit) begin
      foreach (m_pending[i]) begin
        if (m_pending[i].examined >= t - 1) n_clear_drops++;
        else kept.push_back(m_pending[i]);
      end
      m_pending = kept;
      if (add_due) n_clear_meets_add++;
      m_errors = add_due ? longint'(add_bits) : 0;
      m_words  = add_due ? 1 : 0;
      m_losses = int'(loss);
    end else begin
      if (add_due) begin
        m_errors = m_errors + add_bits;
        if (m_errors >= ErrorsMax) begin
          m_errors = ErrorsMax;
          n_errors_saturated++;
        end
        m_words = m_words + 1;
        if (m_words >= WordsMax) begin
          m_words = WordsMax;
          n_words_saturated++;
        end
      end
      if (loss) begin
        m_losses = m_losses + 1;
        if (m_losses >= LossesMax) begin
          m_losses = LossesMax;
          n_losses_saturated++;
        end
      end
    end
    if (loss) n_losses++;

    while (m_pending.size() > 0 && m_pending[0].examined <= t - 2) void'(m_pending.pop_front());
  endfunction

  function automatic void compare_status();
    checks++;
    if (status.state !== m_state) fail($sformatf("state %0d, expected %0d", status.state, m_state));
    if (status.errors !== PrbsErrorBits'(m_errors)) begin
      fail($sformatf("errors %0d, expected %0d", status.errors, m_errors));
    end
    if (status.words !== PrbsWordCountBits'(m_words)) begin
      fail($sformatf("words %0d, expected %0d", status.words, m_words));
    end
    if (status.losses !== PrbsLossBits'(m_losses)) begin
      fail($sformatf("losses %0d, expected %0d", status.losses, m_losses));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------

  // One cycle with the given inputs, then the status after its edge is
  // compared with the reference. The start-of-frame bit is random, since the
  // checker must ignore it.
  task automatic step(input bit test_bit, input bit valid, input logic [31:0] data,
                      input bit clear_bit = 1'b0);
    test       = test_bit;
    word.valid = valid;
    word.data  = valid ? data : 32'($urandom());
    word.sof   = 1'($urandom());
    clear      = clear_bit;
    model_step(cycle, test_bit, valid, word.data, clear_bit);
    @(posedge clk);
    #1;
    cycle++;
    compare_status();
  endtask

  task automatic idle(input int count, input bit test_bit = 1'b1);
    repeat (count) step(test_bit, 1'b0, '0);
  endtask

  task automatic send(input logic [31:0] data, input bit clear_bit = 1'b0);
    step(1'b1, 1'b1, data, clear_bit);
  endtask

  task automatic send_pattern(input int count);
    repeat (count) send(src_word());
  endtask

  task automatic reset_all();
    test  = 1'b0;
    word  = '0;
    clear = 1'b0;
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(posedge clk);
    #1;
    checks++;
    if (status !== '0) fail("status not zero in reset");
    rst_n = 1'b1;
    idle(2, 1'b0);
  endtask

  // Clear the counts and leave the checker LOCKED on a fresh point of the
  // sequence, with nothing in flight.
  task automatic lock_fresh();
    idle(1, 1'b0);
    src_random();
    send_pattern(PrbsLockRun + 1);
    idle(3);
    step(1'b1, 1'b0, '0, 1'b1);
    expect_state(PrbsLocked, "locked on a fresh pattern");
  endtask

  task automatic expect_state(input dtau_prbs_state_e state, input string what);
    checks++;
    if (status.state !== state)
      fail($sformatf("%s: state %0d, expected %0d", what, status.state, state));
  endtask

  task automatic expect_counts(input longint errors_value, input longint words_value,
                               input int losses_value, input string what);
    checks++;
    if (status.errors !== PrbsErrorBits'(errors_value) ||
        status.words !== PrbsWordCountBits'(words_value) ||
        status.losses !== PrbsLossBits'(losses_value)) begin
      fail($sformatf(
           "%s: E %0d W %0d N %0d, expected E %0d W %0d N %0d",
           what,
           status.errors,
           status.words,
           status.losses,
           errors_value,
           words_value,
           losses_value
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------

  task automatic check_reference();
    scenario = "reference";
    src_start();
    checks++;
    if (src_word() !== 32'h7FFF_FFFF) fail("pattern word 0 is not 0x7FFFFFFF");
    checks++;
    if (src_word() !== 32'h3800_0000) fail("pattern word 1 is not 0x38000000");
    src_random();
    for (int i = 0; i < 200; i++) begin
      logic [31:0] last;
      last = src_word();
      checks++;
      if (src_word() !== follow(last[31:1])) fail("word prediction disagrees with the stream");
    end
  endtask

  task automatic lock_needs_eight();
    scenario = "lock_needs_eight";
    src_start();
    send(src_word());
    for (int m = 1; m < PrbsLockRun; m++) begin
      send(src_word());
      expect_state(PrbsSearch, $sformatf("after the load and %0d matches", m));
    end
    send(src_word());
    expect_state(PrbsLocked, "after the eighth match");
    send_pattern(20);
    idle(3);
    expect_counts(0, 20, 0, "twenty clean words");

    // A wrong word after seven matches starts the run again from that word
    scenario = "lock_run_broken";
    idle(1, 1'b0);
    src_random();
    send_pattern(PrbsLockRun);
    send(src_word() ^ 32'h0001_0000);
    send_pattern(PrbsLockRun - 1);
    expect_state(PrbsSearch, "a reload and six matches after the wrong word");
    send_pattern(1);
    expect_state(PrbsSearch, "a wrong word reloads, so eight words after it are not enough");
    send_pattern(1);
    expect_state(PrbsLocked, "the eighth match after the reload");
  endtask

  task automatic never_lock(input string name, input logic [31:0] value, input int count);
    bit locked = 1'b0;
    scenario = name;
    idle(1, 1'b0);
    for (int i = 0; i < count; i++) begin
      send(value);
      if (status.state == PrbsLocked) locked = 1'b1;
    end
    checks++;
    if (locked) fail("a constant stream locked");
    expect_state(PrbsSearch, "searching");
  endtask

  task automatic no_lock_streams();
    bit locked;
    logic [31:0] frame[10];

    never_lock("all_zero", 32'h0000_0000, 64);
    never_lock("all_one", 32'hFFFF_FFFF, 64);
    never_lock("zero_state_word", 32'h0000_0001, 64);
    never_lock("alternating", 32'hAAAA_AAAA, 64);
    for (int i = 0; i < 6; i++) never_lock($sformatf("constant_%0d", i), 32'($urandom()), 40);

    // Empty frames: a header, eight zero payload words and a trailer
    scenario = "empty_frames";
    locked   = 1'b0;
    idle(1, 1'b0);
    for (int n = 0; n < 12; n++) begin
      frame[0] = 32'((n % 16) | (5 << 16));
      for (int w = 1; w < 9; w++) frame[w] = '0;
      frame[9] = 32'(n * 32'h0451_3F7D);
      for (int w = 0; w < 10; w++) begin
        send(frame[w]);
        if (status.state == PrbsLocked) locked = 1'b1;
      end
    end
    checks++;
    if (locked) fail("a stream of empty frames locked");

    // Pattern words with a zero word between any two
    scenario = "zeros_between";
    locked   = 1'b0;
    src_random();
    for (int i = 0; i < 40; i++) begin
      send(src_word());
      send(32'h0);
      if (status.state == PrbsLocked) locked = 1'b1;
    end
    checks++;
    if (locked) fail("pattern words split by zero words locked");

    // A run of zero words in SEARCH forgets the state, the pattern then
    // needs a load and eight matches again
    scenario = "zeros_in_search";
    idle(1, 1'b0);
    src_random();
    send_pattern(5);
    repeat (4) send(32'h0);
    send_pattern(PrbsLockRun);
    expect_state(PrbsSearch, "eight words after zeros");
    send_pattern(1);
    expect_state(PrbsLocked, "nine words after zeros");
  endtask

  task automatic valid_gaps();
    int sent = 0;
    scenario = "valid_gaps";
    idle(1, 1'b0);
    src_random();
    for (int i = 0; i < PrbsLockRun + 1; i++) begin
      send(src_word());
      idle($urandom_range(3, 0));
    end
    expect_state(PrbsLocked, "locked across gaps");
    step(1'b1, 1'b0, '0, 1'b1);
    for (int i = 0; i < 60; i++) begin
      send(src_word());
      sent++;
      if ($urandom_range(2, 0) == 0) idle($urandom_range(4, 1));
    end
    idle(3);
    expect_counts(0, sent, 0, "clean words across gaps");
    expect_state(PrbsLocked, "still locked");
  endtask

  task automatic flipped_words();
    int total;
    int words;

    scenario = "single_flips";
    lock_fresh();
    total = 0;
    words = 0;
    for (int i = 0; i < 40; i++) begin
      logic [31:0] value;
      value = src_word();
      if (i % 3 == 1) begin
        value ^= flips(1);
        total++;
      end
      send(value);
      words++;
    end
    idle(3);
    expect_counts(total, words, 0, "one error per flipped word");

    scenario = "multi_bit_flips";
    lock_fresh();
    total = 0;
    words = 0;
    for (int k = 2; k <= 32; k++) begin
      send(src_word() ^ flips(k));
      send_pattern(1);
      total += k;
      words += 2;
    end
    idle(3);
    expect_counts(total, words, 0, "every flipped bit counted");
    expect_state(PrbsLocked, "single errored words keep the lock");

    // Bursts of up to fifteen errored words, each counted in full
    scenario = "short_bursts";
    lock_fresh();
    total = 0;
    words = 0;
    for (int length = 1; length < PrbsLossRun; length++) begin
      for (int i = 0; i < length; i++) begin
        int k;
        k = $urandom_range(32, 1);
        send(src_word() ^ flips(k));
        total += k;
        words++;
        if ($urandom_range(3, 0) == 0) idle(1);
      end
      send_pattern(2);
      words += 2;
    end
    idle(3);
    expect_counts(total, words, 0, "bursts under sixteen words");
    expect_state(PrbsLocked, "no lock loss on short bursts");
  endtask

  task automatic lock_loss();
    int total;
    int words;

    scenario = "lock_loss";
    lock_fresh();
    total = 0;
    words = 0;
    send_pattern(3);
    words += 3;
    for (int i = 0; i < PrbsLossRun; i++) begin
      int k;
      k = $urandom_range(32, 1);
      expect_state(PrbsLocked, "locked during the burst");
      send(src_word() ^ flips(k));
      total += k;
      words++;
    end
    expect_state(PrbsSearch, "sixteen errored words lose the lock");
    checks++;
    if (status.losses !== 8'd1) fail("lock loss not counted on the edge of its word");
    idle(3);
    expect_counts(total, words, 1, "burst counted and one lock loss");

    // The generator kept running, so the pattern relocks after a load and
    // eight matches
    send_pattern(PrbsLockRun);
    expect_state(PrbsSearch, "eight words after the loss");
    send_pattern(1);
    expect_state(PrbsLocked, "relocked");
    send_pattern(5);
    idle(3);
    expect_counts(total, words + 5, 1, "counting again after the relock");

    // Sixteen errored words split by gaps still lose the lock
    scenario = "lock_loss_gaps";
    for (int i = 0; i < PrbsLossRun; i++) begin
      send(src_word() ^ 32'h8000_0000);
      idle($urandom_range(2, 0));
    end
    expect_state(PrbsSearch, "gaps do not break an errored run");

    // Zero words while locked are errored words against the own generator
    scenario = "zeros_in_lock";
    lock_fresh();
    total = 0;
    for (int i = 0; i < PrbsLossRun; i++) begin
      total += ones(src_word());
      send(32'h0);
    end
    expect_state(PrbsSearch, "zero words lose the lock");
    idle(3);
    expect_counts(total, PrbsLossRun, 1, "zero words counted against the own generator");
  endtask

  // A word with k flipped bits is examined in cycle u, and the status
  // window is written in cycle u + d. Every other word is clean.
  task automatic clear_around_add(input int d, input int k);
    int u;
    int c;
    int last;
    longint errors_value;
    longint words_value;

    scenario = $sformatf("clear_at_u%0s%0d_k%0d", d < 0 ? "" : "+", d, k);
    lock_fresh();
    u = cycle + ClearBefore;
    c = u + d;
    last = u + ClearAfter;
    while (cycle <= last) begin
      logic [31:0] value;
      value = src_word();
      if (cycle == u) value ^= flips(k);
      send(value, cycle == c);
      if (cycle == c + 1) begin
        expect_counts(u == c - 2 ? k : 0, 1, 0, "on the clear edge the add of cycle c - 2 alone");
      end
    end
    idle(3);

    errors_value = (u > c || u == c - 2) ? k : 0;
    words_value  = 1 + (last - c);
    expect_counts(errors_value, words_value, 0, "after the clear");
  endtask

  task automatic clears();
    for (int d = -3; d <= 3; d++) clear_around_add(d, 1 + $urandom_range(31, 1));
    clear_around_add(2, 32);

    // A lock loss in the clear cycle leaves N at one
    scenario = "clear_meets_loss";
    lock_fresh();
    for (int n = 0; n < 2; n++) begin
      repeat (PrbsLossRun) send(src_word() ^ 32'h1);
      send_pattern(PrbsLockRun + 1);
      expect_state(PrbsLocked, "relocked");
    end
    idle(3);
    checks++;
    if (status.losses !== 8'd2) fail("two lock losses");
    repeat (PrbsLossRun - 1) send(src_word() ^ 32'h1);
    send(src_word() ^ 32'h1, 1'b1);
    expect_state(PrbsSearch, "lost");
    checks++;
    if (status.losses !== 8'd1) fail("lock loss in the clear cycle leaves N at 1");

    // A clear holds no state: SEARCH and LOCKED go on
    scenario = "clear_keeps_state";
    lock_fresh();
    send(src_word(), 1'b1);
    expect_state(PrbsLocked, "clear in LOCKED");
    send_pattern(3);
    idle(3);
    expect_counts(0, 3, 0, "counting after a clear");
  endtask

  task automatic test_bit_cases();
    int k;
    longint errors_before;
    longint words_before;

    // The flipped word is examined, then the test bit drops
    scenario = "test_cleared_after_flip";
    lock_fresh();
    send_pattern(4);
    k = $urandom_range(32, 2);
    send(src_word() ^ flips(k));
    step(1'b0, 1'b1, src_word());
    expect_state(PrbsOff, "test bit cleared");
    idle(4, 1'b0);
    expect_counts(k, 5, 0, "word examined before the test bit dropped");
    repeat (5) step(1'b0, 1'b1, src_word() ^ 32'hF);
    expect_counts(k, 5, 0, "counts hold while not under test");

    // The state and run are forgotten while OFF
    scenario = "test_toggled";
    src_random();
    send_pattern(PrbsLockRun - 2);
    step(1'b0, 1'b1, src_word());
    send_pattern(3);
    expect_state(PrbsSearch, "the run restarts after OFF");
    send_pattern(PrbsLockRun - 2);
    expect_state(PrbsLocked, "load and eight matches after OFF");

    errors_before = status.errors;
    words_before  = status.words;
    for (int i = 0; i < 30; i++) begin
      step(i % 2 == 0, 1'b1, src_word() ^ flips(1));
      checks++;
      if (i > 0 && status.state == PrbsLocked) fail("locked while the test bit toggled");
    end
    idle(3);
    expect_counts(errors_before + 1, words_before + 1, 0, "only the first toggled word counted");

    // Leaving LOCKED by the test bit is no lock loss
    scenario = "test_off_from_lock";
    lock_fresh();
    send_pattern(2);
    step(1'b0, 1'b0, '0);
    idle(3, 1'b0);
    expect_counts(0, 2, 0, "no loss counted when the test bit drops");
  endtask

  // The count assertions take a deposit for a count that moved on its own,
  // so they are killed until the first edge after it has passed.
  task automatic deposit_pause();
    $assertkill(0, u_dut);
  endtask

  task automatic deposit_resume();
    idle(1);
    $asserton(0, u_dut);
  endtask

  // 2^32 errors or 2^48 words take far too long to simulate, so the count
  // flops are deposited just under their maximum and the reference with them.
  task automatic saturation();
    scenario = "errors_saturate";
    lock_fresh();
    deposit_pause();
    u_dut.errors_q = PrbsErrorBits'(ErrorsMax - 3);
    m_errors = ErrorsMax - 3;
    deposit_resume();
    send(src_word() ^ flips(2));
    idle(3);
    expect_counts(ErrorsMax - 1, 1, 0, "two under the maximum");
    send(src_word() ^ flips(5));
    idle(3);
    expect_counts(ErrorsMax, 2, 0, "saturated");
    send(src_word() ^ flips(32));
    idle(3);
    expect_counts(ErrorsMax, 3, 0, "stays saturated");

    scenario = "words_saturate";
    deposit_pause();
    u_dut.words_q = PrbsWordCountBits'(WordsMax - 2);
    m_words = WordsMax - 2;
    deposit_resume();
    send_pattern(4);
    idle(3);
    expect_counts(ErrorsMax, WordsMax, 0, "word count saturated");
    send(src_word(), 1'b1);
    idle(3);
    expect_counts(0, 0, 0, "cleared from saturation");

    scenario = "losses_saturate";
    deposit_pause();
    u_dut.losses_q = PrbsLossBits'(LossesMax - 1);
    m_losses = LossesMax - 1;
    deposit_resume();
    for (int n = 0; n < 3; n++) begin
      repeat (PrbsLossRun) send(src_word() ^ 32'h4);
      send_pattern(PrbsLockRun + 1);
    end
    idle(3);
    checks++;
    if (status.losses !== PrbsLossBits'(LossesMax)) fail("lock-loss count not saturated");
  endtask

  // Reset in the middle of a run with adds in flight
  task automatic mid_run_reset();
    scenario = "mid_run_reset";
    lock_fresh();
    send_pattern(3);
    send(src_word() ^ flips(7));
    send(src_word() ^ flips(3));
    #2;
    rst_n = 1'b0;
    model_reset();
    #1;
    checks++;
    if (status !== '0) fail("status not zero at once in reset");
    test = 1'b1;
    word.valid = 1'b1;
    word.data = src_word();
    @(posedge clk);
    #1;
    checks++;
    if (status !== '0) fail("status not zero in reset");
    rst_n = 1'b1;
    cycle++;
    idle(4);
    expect_counts(0, 0, 0, "nothing in flight survives the reset");
    expect_state(PrbsSearch, "searching after reset");
    src_random();
    send_pattern(PrbsLockRun + 1);
    expect_state(PrbsLocked, "relocked after reset");
  endtask

  // Random traffic checked against the reference in every cycle
  task automatic soak();
    scenario = "soak";
    reset_all();
    src_random();
    for (int i = 0; i < SoakCycles; i++) begin
      int roll;
      bit test_bit;
      bit clear_bit;
      logic [31:0] value;

      roll = $urandom_range(999, 0);
      test_bit = !(roll < 8);
      clear_bit = roll >= 990;
      value = '0;
      if (roll >= 8 && roll < 120) begin
        step(test_bit, 1'b0, '0, clear_bit);
        continue;
      end
      value = src_word();
      if (roll >= 120 && roll < 170) value ^= flips($urandom_range(32, 1));
      if (roll >= 170 && roll < 180) begin
        // An error burst of random length
        int length;
        length = $urandom_range(20, 1);
        for (int b = 0; b < length; b++) send(src_word() ^ flips($urandom_range(4, 1)));
      end
      if (roll >= 180 && roll < 183) src_random();
      if (roll >= 183 && roll < 186) value = 32'($urandom());
      step(test_bit, 1'b1, value, clear_bit);
    end
    idle(3);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    check_reference();
    reset_all();
    lock_needs_eight();
    no_lock_streams();
    valid_gaps();
    flipped_words();
    lock_loss();
    clears();
    test_bit_cases();
    saturation();
    mid_run_reset();
    soak();

    require(n_locks, "lock");
    require(n_losses, "lock loss");
    require(n_clear_meets_add, "clear meeting an add");
    require(n_clear_drops, "clear dropping words in flight");
    require(n_errors_saturated, "error count saturated");
    require(n_words_saturated, "word count saturated");
    require(n_losses_saturated, "lock-loss count saturated");

    $display("%0d checks, %0d mismatches, %0d locks, %0d lock losses, %0d words examined locked",
             checks, errors, n_locks, n_losses, n_locked_words);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_prbs_check: %0d errors", errors);
    end
  end

endmodule

module tb_link_lane;

  import dtau_pkg::*;

  localparam int unsigned Lane = 5;
  localparam int MaxCycles = 4096;
  localparam int MaxXings = 256;
  localparam int XingBase = 8;  // plan index of crossing 0, frames before it lead the release
  localparam int LockCycle = 20;
  localparam int ReleaseLat = 64;
  localparam int PrbsWords = 1024;  // pattern words the reference holds

  // Frame plan per crossing
  typedef enum int {
    PlanGood,
    PlanNone,
    PlanCrc,
    PlanId,
    PlanBx,
    PlanGap,
    PlanStop,
    PlanEarlySof,
    PlanNoSof
  } plan_e;

  // Expected event bits, in the order framing, crc, id, bx, window, down
  localparam int EvFraming = 5;
  localparam int EvCrc = 4;
  localparam int EvId = 3;
  localparam int EvBx = 2;
  localparam int EvWindow = 1;
  localparam int EvDown = 0;

  // DUT
  logic                     clk = 1'b0;
  logic                     rst_n;
  dtau_link_t               link;
  dtau_rel_t                rel;
  logic                     drop;
  logic              [ 1:0] mask;
  logic                     test;
  logic                     prbs_clear;
  logic              [31:0] word;
  logic                     word_valid;
  logic              [ 2:0] word_index;
  logic                     col_valid;
  logic                     col_valid_strobe;
  dtau_lane_status_t        status;
  dtau_prbs_status_t        prbs_status;

  always #5 clk = ~clk;

  dtau_link_lane #(
      .Cfg      (CfgBuild),
      .LaneIndex(Lane)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .link_i            (link),
      .rel_i             (rel),
      .drop_i            (drop),
      .mask_i            (mask),
      .test_i            (test),
      .prbs_clear_i      (prbs_clear),
      .word_o            (word),
      .word_valid_o      (word_valid),
      .word_index_o      (word_index),
      .col_valid_o       (col_valid),
      .col_valid_strobe_o(col_valid_strobe),
      .status_o          (status),
      .prbs_status_o     (prbs_status)
  );

  // SCENARIO STATE
  string scenario;
  int orbit_len;
  int anchor_age;
  int bank_flip;  // first crossing released with bank 1
  int drop_cycle;
  int stray_cycle;  // a lone BC0 header word on the pins
  plan_e plan[MaxXings];
  int plan_shift[MaxXings];

  logic [31:0] pin_data[MaxCycles];
  bit pin_valid[MaxCycles];
  bit pin_sof[MaxCycles];
  bit test_at[MaxCycles];  // LINK_TEST bit as the register holds it
  bit clear_at[MaxCycles];  // status window write to the checker, handshake cycle

  // PRBS stretch on the pins and what the checker must show
  int prbs_first;  // first and last pin cycle of the pattern, -1 for none
  int prbs_last;
  int prbs_gap;  // pin cycle with valid low inside the stretch
  int prbs_flip;  // pin cycle whose word has bit 5 flipped
  bit exp_prbs_check[MaxCycles];
  dtau_prbs_state_e exp_prbs_state[MaxCycles];
  bit exp_count_check[MaxCycles];
  longint exp_words[MaxCycles];
  int exp_errors[MaxCycles];
  int spot_cycle;  // cycle of a count check written from the scenario
  int spot_words;
  int spot_errors;

  bit exp_strobe[MaxCycles];
  bit exp_col_valid[MaxCycles];
  bit [5:0] exp_events[MaxCycles];
  bit exp_masked[MaxCycles];
  bit exp_state_check[MaxCycles];
  dtau_link_state_e exp_state[MaxCycles];
  bit exp_window_fail[MaxCycles];
  bit exp_word_valid[MaxCycles];
  bit exp_word_check[MaxCycles];
  logic [31:0] exp_word[MaxCycles];
  bit seen_valid[MaxXings];

  int errors = 0;
  int checks = 0;

  `include "link_frame.svh"

  function automatic logic [31:0] payload(input int n, input int w);
    logic [31:0] x;
    x = 32'(n * 32'h9E37_79B9) ^ 32'(w * 32'h85EB_CA6B) ^ 32'h5A5A_0F0F;
    return x ^ (x >> 13);
  endfunction

  function automatic int bx_of(input int n);
    return ((n % orbit_len) + orbit_len) % orbit_len;
  endfunction

  function automatic int release_cycle(input int n);
    return LockCycle + ReleaseLat + 10 * n;
  endfunction

  function automatic logic [31:0] header(input int bx, input int id);
    return 32'((id << HdrIdLsb) | ((bx == 0 ? 1 : 0) << HdrBc0Bit) | bx);
  endfunction

  // SCENARIO BUILDER
  task automatic begin_scenario(input string name, input int ol, input int age);
    scenario = name;
    orbit_len = ol;
    anchor_age = age;
    bank_flip = MaxXings;
    drop_cycle = -1;
    stray_cycle = -1;
    prbs_first = -1;
    prbs_last = -1;
    prbs_gap = -1;
    prbs_flip = -1;
    spot_cycle = -1;
    for (int i = 0; i < MaxXings; i++) begin
      plan[i]       = PlanGood;
      plan_shift[i] = 0;
      seen_valid[i] = 1'b0;
    end
    for (int c = 0; c < MaxCycles; c++) begin
      pin_data[c]        = '0;
      pin_valid[c]       = 1'b0;
      pin_sof[c]         = 1'b0;
      exp_strobe[c]      = 1'b0;
      exp_col_valid[c]   = 1'b0;
      exp_events[c]      = '0;
      exp_masked[c]      = 1'b0;
      exp_state_check[c] = 1'b0;
      exp_state[c]       = LinkDown;
      exp_window_fail[c] = 1'b0;
      exp_word_valid[c]  = 1'b0;
      exp_word_check[c]  = 1'b0;
      exp_word[c]        = '0;
      test_at[c]         = 1'b0;
      clear_at[c]        = 1'b0;
      exp_prbs_check[c]  = 1'b0;
      exp_prbs_state[c]  = PrbsOff;
      exp_count_check[c] = 1'b0;
      exp_words[c]       = 0;
      exp_errors[c]      = 0;
    end
  endtask

  // Test bit from cycle first up to and excluding cycle last
  task automatic test_between(input int first, input int last);
    for (int c = first; c < last && c < MaxCycles; c++) test_at[c] = 1'b1;
  endtask

  task automatic set_plan(input int n, input plan_e kind);
    plan[n+XingBase] = kind;
  endtask

  task automatic shift_from(input int n, input int shift);
    for (int i = n + XingBase; i < MaxXings; i++) begin
      plan_shift[i] = shift;
    end
  endtask

  task automatic put(input int c, input logic [31:0] data, input bit valid, input bit sof);
    if (c >= 1 && c < MaxCycles) begin
      pin_data[c]  = data;
      pin_valid[c] = valid;
      pin_sof[c]   = sof;
    end
  endtask

  task automatic render_pins(input int num_xings);
    for (int i = 0; i < num_xings + XingBase + 4; i++) begin
      int n, bx, id, h;
      logic [31:0] words[9];
      frame_words_t frame;
      n  = i - XingBase;
      bx = bx_of(n);
      id = Lane;
      if (plan[i] == PlanNone) continue;
      if (plan[i] == PlanId) id = Lane ^ 1;
      if (plan[i] == PlanBx) bx = (bx + 1) % orbit_len;
      words[0] = header(bx, id);
      if (plan[i] == PlanBx) words[0][HdrBc0Bit] = bx_of(n) == 0;
      for (int w = 1; w < 9; w++) words[w] = payload(n, w);
      frame = frame_of(words);
      if (plan[i] == PlanCrc) frame[9] = frame[9] ^ 32'h0000_0100;
      h = release_cycle(n) - anchor_age + plan_shift[i];
      for (int w = 0; w < 10; w++) begin
        logic [31:0] data;
        bit valid, sof;
        data  = frame[w];
        valid = 1'b1;
        sof   = (w == 0);
        if (plan[i] == PlanGap && w == 4) valid = 1'b0;
        if (plan[i] == PlanStop && w > 5) valid = 1'b0;
        if (plan[i] == PlanEarlySof && w == 6) sof = 1'b1;
        if (plan[i] == PlanNoSof && w == 0) sof = 1'b0;
        put(h + w, data, valid, sof);
      end
    end
    if (stray_cycle > 0) put(stray_cycle, header(0, Lane), 1'b1, 1'b1);
    render_prbs();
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

  task automatic render_prbs();
    int k;
    if (prbs_first < 0) return;
    k = 0;
    for (int c = prbs_first; c <= prbs_last; c++) begin
      if (c == prbs_gap) begin
        put(c, 32'hFFFF_FFFF, 1'b0, 1'b0);
      end else begin
        put(c, prbs_word(k) ^ ((c == prbs_flip) ? 32'h20 : 32'h0), 1'b1, 1'b0);
        k++;
      end
    end
  endtask

  // The checker sees a clean pattern from its first examined word, so it
  // locks on the ninth and counts every later word. A word on the pins in
  // cycle u - 1 is examined in cycle u, its state shows in u + 1 and its
  // counts in u + 3. A status write in cycle w clears the counts for w + 1
  // on, and the scenarios write only once every word has been counted.
  task automatic expect_checker(input int last_cycle);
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
    for (int u = 2; u <= last_cycle; u++) begin
      if (test_at[u] && pin_valid[u-1]) begin
        if (u - 1 < prbs_first || u - 1 > prbs_last) begin
          $fatal(1, "%s: a word outside the pattern is examined", scenario);
        end
        if (u > clear_cycle - 3) $fatal(1, "%s: a word is examined near the clear", scenario);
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
    if (lock_cycle < 0) $fatal(1, "%s: the stretch is too short to lock", scenario);
    for (int c = 2; c <= last_cycle; c++) begin
      exp_prbs_check[c] = 1'b1;
      if (!test_at[c-1]) exp_prbs_state[c] = PrbsOff;
      else if (c > lock_cycle) exp_prbs_state[c] = PrbsLocked;
      else exp_prbs_state[c] = PrbsSearch;
      if (c >= 5) begin
        exp_count_check[c] = 1'b1;
        exp_words[c]       = (c > clear_cycle) ? 0 : words_at[c-3];
        exp_errors[c]      = (c > clear_cycle) ? 0 : flips_at[c-3];
      end
    end
  endtask

  // REFERENCE MODEL
  dtau_link_state_e m_state;
  int m_good;
  int m_bad;
  int m_offset;
  bit m_window_fail;
  int m_xing;
  bit m_open;

  // The word on the pins at cycle c closes a frame when the nine words
  // before it and itself are valid, the first of them alone with sof.
  function automatic bit is_trailer(input int c);
    if (c < 10) return 1'b0;
    for (int k = 0; k < 10; k++) begin
      if (!pin_valid[c-k]) return 1'b0;
      if (pin_sof[c-k] != (k == 9)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic dtau_frame_class_e classify(input int first, input int bx);
    logic [31:0] words[9];
    int last;
    last = first + 9;
    if (first < 1 || last >= MaxCycles || !is_trailer(last)) return FrameFraming;
    for (int w = 0; w < 9; w++) words[w] = pin_data[first+w];
    if (ref_crc(words) != pin_data[last]) return FrameCrc;
    if (pin_data[first][HdrIdLsb+:LinkIdBits] != LinkIdBits'(Lane)) return FrameId;
    if (pin_data[first][HdrBxLsb+:BxBits] != BxBits'(bx)) return FrameBx;
    return FrameGood;
  endfunction

  // Age of the most recent BC0 header before the release cycle, 0 if none
  // within reach of the window.
  function automatic int anchor_age_at(input int r);
    for (int a = 1; a <= AnchorAgeMax + 1; a++) begin
      if (r - a >= 1 && pin_valid[r-a] && pin_sof[r-a] && pin_data[r-a][HdrBc0Bit]) return a;
    end
    return 0;
  endfunction

  task automatic model_reset();
    m_state       = LinkDown;
    m_good        = 0;
    m_bad         = 0;
    m_offset      = AnchorAgeMin;
    m_window_fail = 1'b0;
    m_open        = 1'b0;
  endtask

  task automatic model_cycle(input int c);
    int r, n, bx, age;
    bit in_window, masked, held, quiet;
    dtau_frame_class_e cls;

    r = c - LockCycle - ReleaseLat;
    quiet = test_at[c];

    // Step 1 at the release of the header
    if (r >= 0 && r % 10 == 0) begin
      n      = r / 10;
      bx     = bx_of(n);
      m_xing = n;
      m_open = 1'b1;
      masked = mask[n>=bank_flip];
      held   = test_at[c-1];
      if (held) begin
        m_state = LinkDown;
        m_good  = 0;
        m_bad   = 0;
      end else if (bx == 0) begin
        age = anchor_age_at(c);
        in_window = age >= AnchorAgeMin && age <= AnchorAgeMax;
        m_window_fail = !in_window;
        if (!in_window) begin
          if (!quiet) begin
            exp_events[c+1][EvWindow] = 1'b1;
            exp_masked[c+1] = masked;
            if (m_state == LinkUp) exp_events[c+1][EvDown] = 1'b1;
          end
          m_state = LinkDown;
        end else if (m_state == LinkDown || m_offset != age) begin
          m_offset = age;
          m_state  = LinkAligning;
          m_good   = 0;
        end
      end
      exp_state_check[c+1] = 1'b1;
      exp_state[c+1]       = m_state;
      exp_window_fail[c+1] = m_window_fail;
      for (int i = 0; i < PayloadWords; i++) begin
        exp_word_valid[c+2+i] = 1'b1;
      end
    end

    // Steps 2 to 4 when the trailer entry is read
    if (r >= 0 && r % 10 == 9 && m_open) begin
      n                  = m_xing;
      bx                 = bx_of(n);
      masked             = mask[n>=bank_flip];
      m_open             = 1'b0;
      cls                = classify(c - 9 - m_offset, bx);
      exp_strobe[c+1]    = 1'b1;
      exp_col_valid[c+1] = (m_state == LinkUp) && (cls == FrameGood) && !masked;
      if (exp_col_valid[c+1]) begin
        for (int i = 0; i < PayloadWords; i++) begin
          exp_word_check[c-7+i] = 1'b1;
          exp_word[c-7+i] = pin_data[c-9-m_offset+1+i];
        end
      end
      if (m_state != LinkDown && !quiet) begin
        exp_masked[c+1] = masked;
        case (cls)
          FrameFraming: exp_events[c+1][EvFraming] = 1'b1;
          FrameCrc: exp_events[c+1][EvCrc] = 1'b1;
          FrameId: exp_events[c+1][EvId] = 1'b1;
          FrameBx: exp_events[c+1][EvBx] = 1'b1;
          default: ;
        endcase
      end
      case (m_state)
        LinkAligning: begin
          if (cls != FrameGood) begin
            m_state = LinkDown;
          end else begin
            m_good++;
            if (m_good == AlignGoodFrames) begin
              m_state = LinkUp;
              m_bad   = 0;
            end
          end
        end
        LinkUp: begin
          if (cls == FrameGood) begin
            m_bad = 0;
          end else if (cls == FrameBx) begin
            m_state = LinkDown;
            exp_events[c+1][EvDown] = !quiet;
          end else begin
            m_bad++;
            if (m_bad == DownBadFrames) begin
              m_state = LinkDown;
              exp_events[c+1][EvDown] = !quiet;
            end
          end
        end
        default: ;
      endcase
      exp_state_check[c+1] = 1'b1;
      exp_state[c+1]       = m_state;
      exp_window_fail[c+1] = m_window_fail;
    end

    if (c == drop_cycle) begin
      m_state = LinkDown;
      m_good = 0;
      m_bad = 0;
      exp_state_check[c+1] = 1'b1;
      exp_state[c+1] = LinkDown;
      exp_events[c+1][EvDown] = 1'b0;
    end
  endtask

  // TIMING MODEL
  function automatic dtau_rel_t timing_at(input int c);
    dtau_rel_t value;
    int r, n;
    value = '0;
    r = c - LockCycle - ReleaseLat;
    if (r >= 0) begin
      n                   = r / 10;
      value.active        = 1'b1;
      value.start         = (r % 10) == 0;
      value.phase         = 4'(r % 10);
      value.tag.bx        = BxBits'(bx_of(n));
      value.tag.bc0       = bx_of(n) == 0;
      value.tag.orbit     = OrbitBits'(n / orbit_len);
      value.tag.bank      = n >= bank_flip;
      value.tag.lut_ready = 1'b1;
    end
    return value;
  endfunction

  // CHECKS
  task automatic mismatch(input int c, input string what, input int expected, input int seen);
    errors++;
    if (errors <= 20) begin
      $display("MISMATCH %s cycle %0d %s: expected %0h seen %0h", scenario, c, what, expected,
               seen);
    end
  endtask

  task automatic check_cycle(input int c);
    bit [5:0] events;
    int r;
    events = {
      status.ev_framing, status.ev_crc, status.ev_id, status.ev_bx, status.ev_window, status.ev_down
    };
    checks++;
    if (col_valid_strobe !== exp_strobe[c]) mismatch(c, "strobe", exp_strobe[c], col_valid_strobe);
    if (exp_strobe[c]) begin
      r = c - 10 - LockCycle - ReleaseLat;
      if (col_valid !== exp_col_valid[c]) mismatch(c, "col_valid", exp_col_valid[c], col_valid);
      if (col_valid === 1'b1) seen_valid[r/10+XingBase] = 1'b1;
    end else if (col_valid !== 1'b0) begin
      mismatch(c, "col_valid outside strobe", 0, col_valid);
    end
    if (events !== exp_events[c]) mismatch(c, "events", exp_events[c], events);
    if (events != 0 && status.masked !== exp_masked[c]) begin
      mismatch(c, "masked", exp_masked[c], status.masked);
    end
    if (exp_state_check[c]) begin
      if (status.state !== exp_state[c]) mismatch(c, "state", exp_state[c], status.state);
      if (status.out_of_window !== exp_window_fail[c]) begin
        mismatch(c, "out_of_window", exp_window_fail[c], status.out_of_window);
      end
    end
    if (word_valid !== exp_word_valid[c]) mismatch(c, "word_valid", exp_word_valid[c], word_valid);
    if (exp_word_check[c] && word !== exp_word[c]) mismatch(c, "word", exp_word[c], word);

    // Lane under test, straight from the test bit
    if (test_at[c-1] && events != 0) mismatch(c, "event under test", 0, events);
    r = c - 1 - LockCycle - ReleaseLat;
    if (r >= 0 && r % 10 == 0 && test_at[c-2] && status.state !== LinkDown) begin
      mismatch(c, "state of a crossing under test", LinkDown, status.state);
    end
    if (exp_prbs_check[c] && prbs_status.state !== exp_prbs_state[c]) begin
      mismatch(c, "checker state", exp_prbs_state[c], prbs_status.state);
    end
    if (exp_count_check[c] && prbs_status.words !== PrbsWordCountBits'(exp_words[c])) begin
      mismatch(c, "checker words", int'(exp_words[c]), int'(prbs_status.words));
    end
    if (exp_count_check[c] && prbs_status.errors !== PrbsErrorBits'(exp_errors[c])) begin
      mismatch(c, "checker errors", exp_errors[c], prbs_status.errors);
    end
    if (c == spot_cycle) begin
      checks++;
      if (prbs_status.words !== PrbsWordCountBits'(spot_words)) begin
        mismatch(c, "words at the spot check", spot_words, int'(prbs_status.words));
      end
      if (prbs_status.errors !== PrbsErrorBits'(spot_errors)) begin
        mismatch(c, "errors at the spot check", spot_errors, prbs_status.errors);
      end
    end
    if (exp_count_check[c] && prbs_status.losses !== '0) begin
      mismatch(c, "checker lock losses", 0, prbs_status.losses);
    end
  endtask

  // Checks written straight from the scenario, beside the model
  task automatic expect_valid(input int n, input bit valid);
    checks++;
    if (seen_valid[n+XingBase] !== valid) begin
      mismatch(n, "crossing valid", valid, seen_valid[n+XingBase]);
    end
  endtask

  task automatic expect_valid_range(input int first, input int last, input bit valid);
    for (int n = first; n <= last; n++) expect_valid(n, valid);
  endtask

  task automatic expect_state(input dtau_link_state_e state);
    checks++;
    if (status.state !== state) mismatch(-1, "final state", state, status.state);
  endtask

  // RUN
  task automatic run(input int num_xings);
    int last;
    render_pins(num_xings);
    model_reset();
    last = release_cycle(num_xings) + 12;
    if (prbs_first >= 0) expect_checker(last);
    rst_n = 1'b0;
    link = '0;
    rel = '0;
    drop = 1'b0;
    test = 1'b0;
    prbs_clear = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int c = 1; c <= last; c++) begin
      link = on_pins(link, pin_data[c], pin_valid[c], pin_sof[c]);
      rel = timing_at(c);
      drop = c == drop_cycle;
      test = test_at[c];
      prbs_clear = clear_at[c];
      model_cycle(c);
      check_cycle(c);
      @(posedge clk);
      #1;
    end
  endtask

  // SCENARIOS
  initial begin
    logic [31:0] vector[9];

    rst_n = 1'b0;
    link = '0;
    rel = '0;
    drop = 1'b0;
    mask = 2'b00;
    test = 1'b0;
    prbs_clear = 1'b0;
    prbs_fill();

    // Reference pattern against the words the specification gives
    checks++;
    if (prbs_word(0) !== 32'h7FFF_FFFF || prbs_word(1) !== 32'h3800_0000) begin
      mismatch(0, "reference pattern", 32'h3800_0000, prbs_word(1));
    end

    // Reference CRC against zlib.crc32 values
    vector[0] = 32'h0000_B000;
    for (int w = 1; w < 9; w++) vector[w] = 32'h0101_0101 * 32'(w);
    checks++;
    if (ref_crc(vector) !== 32'h2478_F155)
      mismatch(0, "reference crc", 32'h2478_F155, ref_crc(vector));

    for (int age = 2; age <= 35; age++) begin
      begin_scenario($sformatf("age_%0d", age), 16, age);
      run(40);
      if (age >= AnchorAgeMin && age <= AnchorAgeMax) begin
        expect_valid_range(0, 8, 1'b0);
        expect_valid_range(9, 39, 1'b1);
        expect_state(LinkUp);
      end else begin
        expect_valid_range(0, 39, 1'b0);
        expect_state(LinkDown);
      end
    end

    // A newer BC0 header still in the receiver hides an anchor in the window
    for (int age = 1; age <= 2; age++) begin
      begin_scenario($sformatf("bc0_too_recent_%0d", age), 16, 20);
      stray_cycle = release_cycle(16) - age;
      run(48);
      expect_valid(15, 1'b1);
      expect_valid_range(16, 40, 1'b0);
      expect_valid_range(41, 47, 1'b1);
    end

    begin_scenario("crc_ordinary", 16, 10);
    set_plan(20, PlanCrc);
    run(40);
    expect_valid(19, 1'b1);
    expect_valid(20, 1'b0);
    expect_valid(21, 1'b1);

    begin_scenario("crc_bc0_up", 16, 10);
    set_plan(32, PlanCrc);
    run(48);
    expect_valid(31, 1'b1);
    expect_valid(32, 1'b0);
    expect_valid_range(33, 47, 1'b1);

    begin_scenario("crc_bc0_aligning", 16, 10);
    set_plan(0, PlanCrc);
    run(40);
    expect_valid_range(0, 24, 1'b0);
    expect_valid_range(25, 39, 1'b1);

    begin_scenario("gap_mid_frame", 16, 30);
    set_plan(20, PlanGap);
    run(40);
    expect_valid(20, 1'b0);
    expect_valid(21, 1'b1);

    begin_scenario("stop_mid_frame", 16, 12);
    set_plan(20, PlanStop);
    set_plan(21, PlanNone);
    set_plan(22, PlanNone);
    run(40);
    expect_valid_range(20, 22, 1'b0);
    expect_valid_range(23, 39, 1'b1);

    begin_scenario("sof_early_and_missing", 16, 7);
    set_plan(20, PlanEarlySof);
    set_plan(25, PlanNoSof);
    run(40);
    expect_valid(20, 1'b0);
    expect_valid(21, 1'b1);
    expect_valid(25, 1'b0);
    expect_valid(26, 1'b1);

    begin_scenario("wrong_id", 16, 10);
    set_plan(20, PlanId);
    run(40);
    expect_valid(20, 1'b0);
    expect_valid(21, 1'b1);

    begin_scenario("bx_mismatch", 16, 10);
    set_plan(20, PlanBx);
    run(48);
    expect_valid_range(20, 40, 1'b0);
    expect_valid_range(41, 47, 1'b1);

    begin_scenario("slip_ten_cycles", 16, 20);
    shift_from(20, 10);
    run(48);
    expect_valid(19, 1'b1);
    expect_valid_range(20, 40, 1'b0);
    expect_valid_range(41, 47, 1'b1);

    begin_scenario("three_bad_then_good", 16, 10);
    set_plan(20, PlanCrc);
    set_plan(21, PlanGap);
    set_plan(22, PlanId);
    run(40);
    expect_valid_range(20, 22, 1'b0);
    expect_valid_range(23, 39, 1'b1);

    begin_scenario("four_bad", 16, 10);
    set_plan(20, PlanCrc);
    set_plan(21, PlanGap);
    set_plan(22, PlanId);
    set_plan(23, PlanCrc);
    run(48);
    expect_valid_range(20, 40, 1'b0);
    expect_valid_range(41, 47, 1'b1);

    begin_scenario("phase_change_bc0", 64, 10);
    set_plan(61, PlanNone);
    shift_from(62, 1);
    run(140);
    expect_valid(60, 1'b1);
    expect_valid_range(61, 72, 1'b0);
    expect_valid_range(73, 139, 1'b1);

    begin_scenario("drop", 16, 10);
    drop_cycle = release_cycle(20) + 5;
    run(48);
    expect_valid(19, 1'b1);
    expect_valid_range(20, 40, 1'b0);
    expect_valid_range(41, 47, 1'b1);

    begin_scenario("mask_bank", 16, 10);
    mask = 2'b10;
    bank_flip = 20;
    set_plan(22, PlanCrc);
    run(40);
    expect_valid(19, 1'b1);
    expect_valid_range(20, 39, 1'b0);
    expect_state(LinkUp);
    mask = 2'b00;

    // LANE UNDER TEST
    // Set before lock. X(32) is the bit of cycle R(32) - 1, so clearing it
    // one cycle later leaves the BC0 frame of crossing 32 released under
    // test, and the lane waits for the next orbit.
    begin_scenario("test_before_lock_cleared_for_bx0", 16, 10);
    test_between(1, release_cycle(32) - 1);
    run(48);
    expect_valid_range(0, 40, 1'b0);
    expect_valid_range(41, 47, 1'b1);

    begin_scenario("test_before_lock_cleared_late", 16, 10);
    test_between(1, release_cycle(32));
    run(64);
    expect_valid_range(0, 56, 1'b0);
    expect_valid_range(57, 63, 1'b1);

    // Set on an up lane, one cycle either side of the sample of X(20)
    begin_scenario("test_set_before_release", 16, 10);
    test_between(release_cycle(20) - 1, release_cycle(30) - 1);
    run(48);
    expect_valid(19, 1'b1);
    expect_valid_range(20, 40, 1'b0);
    expect_valid_range(41, 47, 1'b1);

    begin_scenario("test_set_at_release", 16, 10);
    test_between(release_cycle(20), release_cycle(30) - 1);
    run(48);
    expect_valid_range(19, 20, 1'b1);
    expect_valid_range(21, 40, 1'b0);
    expect_valid_range(41, 47, 1'b1);

    // Set while aligning on the BC0 frame of crossing 0
    begin_scenario("test_while_aligning", 16, 10);
    test_between(release_cycle(5) - 1, release_cycle(10) - 1);
    run(32);
    expect_valid_range(0, 24, 1'b0);
    expect_valid_range(25, 31, 1'b1);

    // Set inside crossing 20, whose BX frame still takes the lane down by
    // the normal rule but raises no event
    begin_scenario("test_set_mid_crossing", 16, 10);
    set_plan(20, PlanBx);
    test_between(release_cycle(20) + 3, release_cycle(30) - 1);
    run(48);
    expect_valid(19, 1'b1);
    expect_valid_range(20, 40, 1'b0);
    expect_valid_range(41, 47, 1'b1);

    // Bad frames of every class and a BX 0 with no frame while under test
    begin_scenario("test_with_bad_frames", 16, 10);
    set_plan(21, PlanCrc);
    set_plan(22, PlanId);
    set_plan(23, PlanGap);
    set_plan(24, PlanBx);
    set_plan(25, PlanStop);
    set_plan(26, PlanNone);
    set_plan(27, PlanEarlySof);
    set_plan(28, PlanNoSof);
    set_plan(32, PlanNone);
    test_between(release_cycle(20) - 1, release_cycle(34) - 1);
    run(64);
    expect_valid(19, 1'b1);
    expect_valid_range(20, 56, 1'b0);
    expect_valid_range(57, 63, 1'b1);

    // The pattern in place of frames 21 to 44, from two cycles after the
    // test bit, with a gap, one flipped bit and a relock, then frames again
    begin_scenario("prbs_under_test", 16, 10);
    for (int n = 21; n <= 44; n++) set_plan(n, PlanNone);
    prbs_first = release_cycle(20) + 5;
    prbs_last  = release_cycle(44) - 1;
    prbs_gap   = release_cycle(25) + 4;
    prbs_flip  = release_cycle(30) + 2;
    drop_cycle = release_cycle(36) + 5;
    test_between(release_cycle(20) + 3, release_cycle(44) - 1);

    // Examined from R(20) + 6, locked on the ninth word at R(20) + 14, and
    // 223 words counted up to R(44) - 2 with the gap left out
    spot_cycle = release_cycle(45);
    spot_words = 223;
    spot_errors = 1;
    clear_at[release_cycle(46)] = 1'b1;
    run(64);
    expect_valid(20, 1'b1);
    expect_valid_range(21, 56, 1'b0);
    expect_valid_range(57, 63, 1'b1);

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

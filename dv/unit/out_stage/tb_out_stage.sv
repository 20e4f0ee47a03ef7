module tb_out_stage;

  import dtau_pkg::*;

  localparam int unsigned FrameLength = 10;
  localparam int unsigned Phases = FrameLength + 1;  // word index of the framer, or idle
  localparam int unsigned IdlePhase = FrameLength;
  localparam int unsigned RandomCycles = 12000;
  localparam int unsigned ResetCycles = 3;

  // DUT
  logic       clk = 1'b0;
  logic       rst_n = 1'b1;
  dtau_link_t frame;
  logic       test;
  logic       inject;
  dtau_link_t link;
  dtau_link_t tap;
  logic       replaced;

  always #5 clk = ~clk;

  dtau_out_stage u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .frame_i   (frame),
      .test_i    (test),
      .inject_i  (inject),
      .link_o    (link),
      .tap_o     (tap),
      .replaced_o(replaced)
  );

  // BIT-SERIAL PATTERN
  // Bits b(0) to b(30) are 1, then b(i) = b(i - 28) xor b(i - 31).
  bit prbs_bits[$];

  function automatic bit prbs_bit(input int index);
    while (prbs_bits.size() <= index) begin
      int next = prbs_bits.size();
      prbs_bits.push_back(next < 31 ? 1'b1 : (prbs_bits[next-28] ^ prbs_bits[next-31]));
    end
    return prbs_bits[index];
  endfunction

  function automatic logic [31:0] prbs_word(input int index);
    logic [31:0] word;
    for (int i = 0; i < 32; i++) word[i] = prbs_bit(32 * index + i);
    return word;
  endfunction

  // FRAMER MODEL
  // Ten words with sof on word 0 and data zero between frames, back to back
  // or with gaps.
  int frame_word = -1;  // word index of frame, -1 between frames
  int gap_percent = 0;  // chance of a gap after a frame
  int gap_left = 0;

  always @(posedge clk) begin
    int next_word;
    next_word = frame_word;
    if (gap_left > 0) begin
      gap_left--;
      next_word = -1;
    end else if (frame_word == FrameLength - 1 || frame_word < 0) begin
      if (frame_word == FrameLength - 1 && $urandom_range(99) < gap_percent) begin
        gap_left  = $urandom_range(12);
        next_word = -1;
      end else begin
        next_word = 0;
      end
    end else begin
      next_word = frame_word + 1;
    end

    frame_word <= next_word;
    if (next_word < 0) begin
      frame <= '0;
    end else begin
      frame.valid <= 1'b1;
      frame.sof   <= next_word == 0;
      frame.data  <= $urandom();
    end
  end

  // REFERENCE AND CHECKS
  // Expected outputs of the next cycle, from the inputs of this one
  dtau_link_t want_link;
  dtau_link_t want_tap;
  logic       want_replaced;
  logic       want_pattern;
  int         sent_words;  // pattern words since reset
  logic       resume_pending;  // cleared, no word 0 passed yet
  logic       test_before;
  int         cycle;
  int         checks;
  int         errors;
  int         bit_errors;
  int         injects_under_test;
  int         injects_ignored;
  int         pattern_checked;
  int         frame_checked;
  int         quiet_checked;
  int         quiet_over_frame;
  int         resumed;
  int         resets_under_test;
  int         sets;
  int         clear_phase                                      [Phases];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) begin
    cycle++;

    // Outputs of the cycle that ends here
    checks++;
    if (!rst_n) begin
      if (link !== '0 || tap !== '0 || replaced !== 1'b0) fail("outputs not zero in reset");
    end else begin
      if (link !== want_link) begin
        fail($sformatf(
             "link %0b %0b %h, want %0b %0b %h",
             link.valid,
             link.sof,
             link.data,
             want_link.valid,
             want_link.sof,
             want_link.data
             ));
      end
      if (tap !== want_tap) begin
        fail($sformatf(
             "tap %0b %0b %h, want %0b %0b %h",
             tap.valid,
             tap.sof,
             tap.data,
             want_tap.valid,
             want_tap.sof,
             want_tap.data
             ));
      end
      if (replaced !== want_replaced) begin
        fail($sformatf("replaced %0b, want %0b", replaced, want_replaced));
      end
      if (want_pattern) begin
        bit_errors += $countones(link.data ^ prbs_word(sent_words - 1));
      end
    end

    // Expected outputs of the next cycle
    if (!rst_n) begin
      if (test_before) resets_under_test++;
      sent_words     = 0;
      resume_pending = 1'b0;
      want_link      = '0;
      want_tap       = '0;
      want_replaced  = 1'b0;
      want_pattern   = 1'b0;
    end else begin
      if (test_before && !test) begin
        resume_pending = 1'b1;
        clear_phase[frame_word<0?IdlePhase : frame_word]++;
      end
      if (!test_before && test) sets++;

      want_tap     = frame;
      want_pattern = test;
      if (test) begin
        want_link       = '0;
        want_link.valid = 1'b1;
        want_link.data  = prbs_word(sent_words);
        if (inject) begin
          want_link.data[0] = !want_link.data[0];
          injects_under_test++;
        end
        want_replaced = 1'b1;
        sent_words++;
        pattern_checked++;
      end else if (resume_pending && !(frame.valid && frame.sof)) begin
        want_link     = '0;
        want_replaced = frame.valid;
        quiet_checked++;
        if (frame.valid) quiet_over_frame++;
      end else begin
        if (resume_pending) resumed++;
        resume_pending = 1'b0;
        want_link      = frame;
        want_replaced  = 1'b0;
        frame_checked++;
      end
      if (inject && !test) injects_ignored++;
    end
    test_before = rst_n && test;
  end

  // STIMULUS
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Clear so that the first cycle with the test bit low sees framer word
  // phase, or a gap for IdlePhase.
  task automatic clear_at(input int phase);
    int want_before;
    want_before = (phase == 0) ? FrameLength - 1 : phase - 1;
    if (phase == IdlePhase) begin
      do @(posedge clk); while (!(frame_word < 0 && gap_left >= 2));
    end else begin
      do @(posedge clk); while (frame_word != want_before);
    end
    test <= 1'b0;
  endtask

  task automatic pulse_inject();
    inject <= 1'b1;
    @(posedge clk);
    inject <= 1'b0;
  endtask

  `include "unit_require.svh"

  initial begin
    test   = 1'b0;
    inject = 1'b0;
    frame  = '0;
    cycle  = 0;
    checks = 0;
    errors = 0;
    #1 rst_n = 1'b0;

    // The serial model against the two words the specification gives
    checks++;
    if (prbs_word(0) !== PrbsSeedWord || prbs_word(1) !== 32'h3800_0000) begin
      fail("bit-serial pattern does not start 0x7FFFFFFF, 0x38000000");
    end

    cycles(ResetCycles);
    @(posedge clk);
    rst_n <= 1'b1;

    // Frames pass while not under test
    cycles(60);

    // Set, with an inject on the first pattern word and later ones
    @(posedge clk);
    test <= 1'b1;
    pulse_inject();
    cycles(17);
    pulse_inject();
    pulse_inject();
    cycles(40);

    // Clear at every phase of a back-to-back frame, then in a gap
    for (int phase = 0; phase < FrameLength; phase++) begin
      clear_at(phase);
      cycles(25 + phase);
      @(posedge clk);
      test <= 1'b1;
      cycles(20 + 3 * phase);
    end

    gap_percent = 100;
    clear_at(IdlePhase);
    cycles(40);
    gap_percent = 0;

    // An inject with the test bit low changes nothing
    cycles(7);
    pulse_inject();
    cycles(13);

    // Set for one cycle only, and an inject on the clear
    @(posedge clk);
    test <= 1'b1;
    @(posedge clk);
    test   <= 1'b0;
    inject <= 1'b1;
    @(posedge clk);
    inject <= 1'b0;
    cycles(30);

    // Reset under test restarts the generator from its seed word
    @(posedge clk);
    test <= 1'b1;
    cycles(23);
    rst_n <= 1'b0;
    test  <= 1'b0;
    cycles(ResetCycles);
    rst_n <= 1'b1;
    test  <= 1'b1;
    cycles(50);
    test <= 1'b0;
    cycles(40);

    // Random test bit, injects and gaps
    gap_percent = 30;
    for (int i = 0; i < RandomCycles; i++) begin
      @(posedge clk);
      if ($urandom_range(99) < 3) test <= !test;
      inject <= $urandom_range(99) < 5;
      if (i % 2000 == 1999) gap_percent = $urandom_range(60);
    end
    test   <= 1'b0;
    inject <= 1'b0;
    cycles(40);

    // Coverage
    for (int phase = 0; phase < Phases; phase++) begin
      require(clear_phase[phase], $sformatf("clear meeting phase %0d", phase));
    end
    require(pattern_checked, "pattern words");
    require(frame_checked, "framer words passed");
    require(quiet_over_frame, "valid low over a framer word");
    require(resumed, "frames resumed at word 0");
    require(injects_under_test, "inject under test");
    require(injects_ignored, "inject not under test");
    require(resets_under_test, "reset under test");
    require(sets, "set");

    // A far-end checker counts one bit error for each flipped word
    checks++;
    if (bit_errors != injects_under_test) begin
      fail($sformatf("%0d bit errors on the pins for %0d injects", bit_errors, injects_under_test));
    end

    $display("out_stage: %0d cycles, %0d pattern words, %0d framer words, %0d quiet, %0d resumed",
             cycle, pattern_checked, frame_checked, quiet_checked, resumed);
    $display("out_stage: %0d sets, %0d injects under test, %0d ignored, %0d resets under test",
             sets, injects_under_test, injects_ignored, resets_under_test);
    $display("out_stage: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

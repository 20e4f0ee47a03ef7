// Output register of one link with its PRBS-31 test pattern and readout tap.
module dtau_out_stage (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  dtau_pkg::dtau_link_t frame_i,    // framer's next word
    input  logic                 test_i,     // OUT_TEST bit of this link
    input  logic                 inject_i,   // cycle after an OUT_TEST_INJECT write for this link
    output dtau_pkg::dtau_link_t link_o,
    output dtau_pkg::dtau_link_t tap_o,      // framer word in its pin cycle
    output logic                 replaced_o  // link_o is not the framer word
);

  import dtau_pkg::*;

  // PATTERN GENERATOR
  // The flop holds the next pattern word, so the select reads no XOR.
  logic [PrbsWordBits-1:0] pattern_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_q <= PrbsSeedWord;
    end else if (test_i) begin
      pattern_q <= prbs_next_word(pattern_q[PrbsWordBits-1:1]);
    end
  end

  // RETURN TO FRAMES
  // After a clear the link stays quiet until the framer starts a frame, so a
  // receiver never sees the tail of a frame.
  logic frame_start;
  logic waiting_q;
  logic hold;
  logic pass;

  assign frame_start = frame_i.valid && frame_i.sof;
  assign hold        = !test_i && waiting_q && !frame_start;
  assign pass        = !test_i && !hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= test_i || hold;
    end
  end

  // OUTPUT SELECT
  dtau_link_t next;

  always_comb begin
    next = '0;
    if (test_i) begin
      next.valid   = 1'b1;
      next.data    = pattern_q;
      next.data[0] = pattern_q[0] ^ inject_i;
    end else if (pass) begin
      next = frame_i;
    end
  end

  // OUTPUT AND TAP REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_o     <= '0;
      tap_o      <= '0;
      replaced_o <= 1'b0;
    end else begin
      link_o     <= next;
      tap_o      <= frame_i;
      replaced_o <= test_i || (hold && frame_i.valid);
    end
  end

  // ASSERTIONS
  // The reset only disables the checks below.
  // verilator lint_off SYNCASYNCNET
  a_pattern_no_sof :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      test_i
  ) |-> link_o.valid && !link_o.sof);

  a_frames_when_not_under_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      test_i
  ) && !$past(
      waiting_q
  ) |-> link_o == tap_o && !replaced_o);

  a_frames_resume_at_word0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      waiting_q
  ) && !waiting_q |-> link_o.valid && link_o.sof && link_o == tap_o);

  a_quiet_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      hold
  ) |-> !link_o.valid && !link_o.sof);

  a_replaced_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !replaced_o |-> link_o == tap_o || !tap_o.valid);

  a_generator_not_locked_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pattern_q[PrbsWordBits-1:1] != '0);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {test_i, inject_i, waiting_q}
  ));
  // verilator lint_on SYNCASYNCNET

endmodule

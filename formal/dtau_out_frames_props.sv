module dtau_out_frames_props (
    input logic                 clk_i,
    input logic                 rst_ni,
    input dtau_pkg::dtau_link_t frame_i,
    input logic                 test_i,
    input logic                 inject_i,
    input dtau_pkg::dtau_link_t link_o,
    input dtau_pkg::dtau_link_t tap_o,
    input logic                 replaced_o
);

  import dtau_pkg::*;
  import dtau_prbs_ref_pkg::*;

  // LINK MODEL
  // A wait starts with the test bit and ends in the first cycle without it
  // that has a word 0 from the framer.
  dtau_link_t        frame_q;  // framer word of the cycle before
  logic              test_q;
  logic              inject_q;
  logic              waiting_q;
  logic              free_q;  // neither under test nor waiting in the cycle before
  logic              resumed_q;  // the wait ended in the cycle before
  logic       [31:0] pattern_q;  // next pattern word
  logic       [31:0] sent_q;  // pattern word of the cycle before
  logic              frame_start;

  assign frame_start = frame_i.valid && frame_i.sof;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q   <= '0;
      test_q    <= 1'b0;
      inject_q  <= 1'b0;
      waiting_q <= 1'b0;
      free_q    <= 1'b0;
      resumed_q <= 1'b0;
      pattern_q <= 32'h7FFF_FFFF;
      sent_q    <= '0;
    end else begin
      frame_q   <= frame_i;
      test_q    <= test_i;
      inject_q  <= inject_i;
      waiting_q <= test_i || (waiting_q && !frame_start);
      free_q    <= !test_i && !waiting_q;
      resumed_q <= !test_i && waiting_q && frame_start;
      sent_q    <= pattern_q;
      if (test_i) pattern_q <= prbs_ref_next(pattern_q);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      tap_is_framer_word : assert (tap_o == frame_q);
      frames_when_free : assert (!free_q || (link_o == frame_q && !replaced_o));
      wait_ends_at_word0 : assert (!resumed_q || (link_o == frame_q && link_o.valid && link_o.sof));
      quiet_while_waiting :
      assert (!(!test_q && waiting_q && !resumed_q) || (!link_o.valid && !link_o.sof));
      pattern_under_test :
      assert (!test_q || (link_o.valid && !link_o.sof
          && link_o.data == (sent_q ^ 32'(inject_q)) && replaced_o));
    end
  end

endmodule

module dtau_out_frames_sva (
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

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // WAIT AND PATTERN
  logic        waiting_q;
  logic [31:0] pattern_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      pattern_q <= 32'h7FFF_FFFF;
    end else begin
      waiting_q <= test_i || (waiting_q && !(frame_i.valid && frame_i.sof));
      if (test_i) pattern_q <= prbs_ref_next(pattern_q);
    end
  end

  // PROPERTIES
  tap_is_framer_word :
  assert property (##1 tap_o == $past(frame_i));

  frames_when_free :
  assert property (!test_i && !waiting_q |=> link_o == $past(frame_i) && !replaced_o);

  wait_ends_at_word0 :
  assert property (!test_i && waiting_q && frame_i.valid && frame_i.sof |=> link_o == $past(
      frame_i
  ));

  quiet_while_waiting :
  assert property (!test_i && waiting_q && !(frame_i.valid && frame_i.sof) |=>
      !link_o.valid && !link_o.sof);

  pattern_under_test :
  assert property (test_i |=> link_o.valid && !link_o.sof && replaced_o && link_o.data == ($past(
      pattern_q
  ) ^ 32'($past(
      inject_i
  ))));

endmodule

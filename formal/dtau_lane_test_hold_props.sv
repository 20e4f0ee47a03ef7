module dtau_lane_test_hold_props (
    input logic                        clk_i,
    input logic                        rst_ni,
    input dtau_pkg::dtau_rel_t         rel_i,
    input logic                        test_i,
    input logic                        col_valid_i,
    input dtau_pkg::dtau_lane_status_t status_i
);

  import dtau_pkg::*;

  // CROSSING UNDER TEST
  // X(n) is the test bit of the cycle before the release start of crossing n.
  // It is kept from the start to the next one, which is also the cycle of
  // the tower valid bit and the last status of crossing n.
  logic test_q;
  logic held_q;  // X(n) of the crossing released last
  logic window_q;  // out-of-window flag of the cycle before

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q   <= 1'b0;
      held_q   <= 1'b0;
      window_q <= 1'b0;
    end else begin
      test_q   <= test_i;
      window_q <= status_i.out_of_window;
      if (rel_i.active && rel_i.start) held_q <= test_q;
    end
  end

  logic events;

  assign events = status_i.ev_framing || status_i.ev_crc || status_i.ev_id || status_i.ev_bx
      || status_i.ev_window || status_i.ev_down;

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      no_event_under_test : assert (!test_q || !events);
      held_crossing_quiet : assert (!held_q || !events);
      held_crossing_down : assert (!held_q || status_i.state == LinkDown);
      held_crossing_invalid : assert (!held_q || !col_valid_i);
      held_window_flag : assert (!held_q || status_i.out_of_window == window_q);
    end
  end

endmodule

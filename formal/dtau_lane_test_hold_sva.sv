module dtau_lane_test_hold_sva (
    input logic                        clk_i,
    input logic                        rst_ni,
    input dtau_pkg::dtau_rel_t         rel_i,
    input logic                        test_i,
    input logic                        col_valid_o,
    input dtau_pkg::dtau_lane_status_t status_o
);

  import dtau_pkg::*;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // CROSSING UNDER TEST
  // X(n) is kept from the release start of crossing n to the next start.
  logic test_q;
  logic held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      test_q <= test_i;
      if (rel_i.active && rel_i.start) held_q <= test_q;
    end
  end

  logic events;

  assign events = status_o.ev_framing || status_o.ev_crc || status_o.ev_id || status_o.ev_bx
      || status_o.ev_window || status_o.ev_down;

  // PROPERTIES
  no_event_under_test :
  assert property (test_i |=> !events);

  held_crossing_quiet :
  assert property (held_q |-> !events);

  held_crossing_down :
  assert property (held_q |-> status_o.state == LinkDown);

  held_crossing_invalid :
  assert property (held_q |-> !col_valid_o);

  held_window_flag :
  assert property (held_q |-> $stable(status_o.out_of_window));

endmodule

module dtau_exch_test_hold_sva (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        xing_start_i,
    input logic                        test_i,
    input logic                        result_valid_o,
    input dtau_pkg::dtau_exch_result_t result_o,
    input dtau_pkg::dtau_exch_status_t status_o
);

  import dtau_pkg::*;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned ResultDelay = 13;  // R + 58

  logic events;

  assign events = status_o.ev_window || status_o.ev_framing || status_o.ev_crc || status_o.ev_id
      || status_o.ev_bx || status_o.ev_playback || status_o.ev_bank || status_o.ev_down;

  // PROPERTIES
  // X(n) is the test bit of the cycle before the start at R + 45.
  no_event_under_test :
  assert property (test_i |=> !events);

  held_result_unused :
  assert property (xing_start_i && $past(
      test_i
  ) |-> ##ResultDelay result_valid_o && !result_o.used && result_o.state == LinkDown);

  held_crossing_quiet :
  assert property (xing_start_i && $past(
      test_i
  ) |-> ##(ResultDelay+1) !events && $stable(
      status_o.last_cls
  ));

  held_crossing_down :
  assert property (xing_start_i && $past(
      test_i
  ) |-> ##(ResultDelay+1) status_o.state == LinkDown [* CyclesPerBx]);

endmodule

module dtau_exch_test_hold_props (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        start_i,         // R + 45
    input logic                        test_i,
    input logic                        result_valid_i,
    input dtau_pkg::dtau_exch_result_t result_i,
    input dtau_pkg::dtau_exch_status_t status_i
);

  import dtau_pkg::*;

  localparam int unsigned ResultDelay = 13;  // R + 58

  // CROSSING UNDER TEST
  // X(n) is the test bit of R + 44, the cycle before the start. The next
  // crossing starts before the result, so X travels with its start.
  logic                             test_q;
  logic             [ResultDelay:1] start_q;  // bit d: start d cycles ago
  logic             [ResultDelay:1] held_q;  // bit d: X of that start
  logic                             judged_q;  // X of the crossing judged last
  logic                             after_result_q;  // status of the result cycle
  dtau_exch_class_e                 last_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q         <= 1'b0;
      start_q        <= '0;
      held_q         <= '0;
      judged_q       <= 1'b0;
      after_result_q <= 1'b0;
      last_class_q   <= ExchGood;
    end else begin
      test_q         <= test_i;
      start_q        <= {start_q[ResultDelay-1:1], start_i};
      held_q         <= {held_q[ResultDelay-1:1], start_i && test_q};
      after_result_q <= start_q[ResultDelay];
      last_class_q   <= status_i.last_cls;
      if (start_q[ResultDelay]) judged_q <= held_q[ResultDelay];
    end
  end

  // The lane reads a frame for ten cycles after each start.
  always_comb begin
    if (start_i) begin
      crossings_spaced : assume (start_q[CyclesPerBx-1:1] == '0);
    end
  end

  logic events;

  assign events = status_i.ev_window || status_i.ev_framing || status_i.ev_crc || status_i.ev_id
      || status_i.ev_bx || status_i.ev_playback || status_i.ev_bank || status_i.ev_down;

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      no_event_under_test : assert (!test_q || !events);
      held_result_unused :
      assert (!held_q[ResultDelay]
          || (result_valid_i && !result_i.used && result_i.state == LinkDown));
      held_crossing_down : assert (!judged_q || status_i.state == LinkDown);
      held_crossing_quiet : assert (!(judged_q && after_result_q) || !events);
      held_class_kept : assert (!(judged_q && after_result_q) || status_i.last_cls == last_class_q);
    end
  end

endmodule

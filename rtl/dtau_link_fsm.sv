// Frame class at release and link state machine of one lane.
module dtau_link_fsm #(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common module signature, the state machine is the same in every build.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  dtau_pkg::dtau_rel_t                                rel_i,
    input  logic                                               drop_i,
    input  logic                                               test_i,
    input  logic                        [                 1:0] mask_i,
    input  logic                                               in_window_i,
    input  logic                                               at_anchor_i,
    input  logic                        [dtau_pkg::BxBits-1:0] rd_bx_i,
    input  logic                                               rd_valid_i,
    input  logic                                               rd_sof_i,
    input  logic                                               rd_trailer_i,
    input  dtau_pkg::dtau_rx_class_e                           rd_class_i,
    output logic                                               load_o,
    output logic                                               col_valid_o,
    output logic                                               col_valid_strobe_o,
    output dtau_pkg::dtau_lane_status_t                        status_o
);

  import dtau_pkg::*;

  localparam logic [3:0] LastPhase = 4'(FrameWords - 1);

  // RELEASE TIMELINE
  logic start;
  logic align_check;
  logic last;
  logic open_q;  // a crossing is being read
  logic test_q;  // test bit of the cycle before, X(n) at a release
  logic hold;

  // The BC0 flag of the tag stands for a compare of the BX number with 0,
  // which would sit in front of the buffer read select.
  assign start       = rel_i.active && rel_i.start;
  assign align_check = start && rel_i.tag.bc0;
  assign last        = rel_i.active && open_q && (rel_i.phase == LastPhase);
  assign hold        = start && test_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q <= 1'b0;
    end else begin
      test_q <= test_i;
    end
  end

  // HEADER CAPTURE
  logic bx_ok_q;
  logic mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      bx_ok_q <= 1'b0;
      mask_q  <= 1'b0;
    end else if (start) begin
      open_q  <= 1'b1;
      bx_ok_q <= rd_bx_i == rel_i.tag.bx;
      mask_q  <= mask_i[rel_i.tag.bank];
    end else if (last) begin
      open_q <= 1'b0;
    end
  end

  // FRAME CLASS
  dtau_frame_class_e frame_class;
  logic              frame_good;

  always_comb begin
    if (!rd_trailer_i) begin
      frame_class = FrameFraming;
    end else if (rd_class_i == RxCrc) begin
      frame_class = FrameCrc;
    end else if (rd_class_i == RxId) begin
      frame_class = FrameId;
    end else if (!bx_ok_q) begin
      frame_class = FrameBx;
    end else begin
      frame_class = FrameGood;
    end
  end

  assign frame_good = frame_class == FrameGood;

  // STATE MACHINE
  dtau_link_state_e state_q;
  dtau_link_state_e state_d;
  dtau_link_state_e state_aligned;
  logic             window_fail_q;
  logic             window_fail_d;
  logic             counted;
  logic             down_event;

  dtau_lane_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (drop_i),
      .hold_i       (hold),
      .align_i      (align_check),
      .align_found_i(in_window_i),
      .align_moved_i(!at_anchor_i),
      .align_lost_i (!in_window_i),
      .update_i     (last),
      .good_i       (frame_good),
      .bad_i        (!frame_good),
      .fatal_i      (frame_class == FrameBx),
      .load_o       (load_o),
      .state_o      (state_q),
      .aligned_o    (state_aligned),
      .next_o       (state_d),
      .counted_o    (counted),
      .down_o       (down_event)
  );

  // A crossing under test skips the window check, so the flag holds.
  logic window_check;

  assign window_check  = align_check && !test_q;
  assign window_fail_d = window_check ? !in_window_i : window_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_fail_q <= 1'b0;
    end else begin
      window_fail_q <= window_fail_d;
    end
  end

  // OUTPUTS
  // The events stop in the first cycle of the test bit, while the state
  // follows X(n) at the next release.
  logic events_on;

  assign events_on = !test_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_o        <= 1'b0;
      col_valid_strobe_o <= 1'b0;
      status_o           <= '0;
    end else begin
      col_valid_o            <= last && (state_aligned == LinkUp) && frame_good && !mask_q;
      col_valid_strobe_o     <= last;
      status_o.state         <= state_d;
      status_o.out_of_window <= window_fail_d;
      status_o.masked        <= start ? mask_i[rel_i.tag.bank] : mask_q;
      status_o.ev_framing    <= events_on && counted && (frame_class == FrameFraming);
      status_o.ev_crc        <= events_on && counted && (frame_class == FrameCrc);
      status_o.ev_id         <= events_on && counted && (frame_class == FrameId);
      status_o.ev_bx         <= events_on && counted && (frame_class == FrameBx);
      status_o.ev_window     <= events_on && window_check && !in_window_i;
      status_o.ev_down       <= events_on && down_event;
    end
  end

  // ASSERTIONS
  logic header_sof_q;  // start of frame seen with the header

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_sof_q <= 1'b0;
    end else if (start) begin
      header_sof_q <= rd_valid_i && rd_sof_i;
    end
  end

  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  a_valid_with_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_valid_o |-> col_valid_strobe_o);

  a_valid_from_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_valid_o |-> $past(state_q == LinkUp));

  a_good_frame_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last && frame_good |-> header_sof_q && rd_valid_i && !rd_sof_i);

  a_quiet_under_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_i |=> !(status_o.ev_framing
      || status_o.ev_crc || status_o.ev_id || status_o.ev_bx || status_o.ev_window
      || status_o.ev_down));

  a_held_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold |=> (state_q == LinkDown) && (status_o.out_of_window == $past(
      window_fail_q
  )));

  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {status_o.ev_framing, status_o.ev_crc, status_o.ev_id, status_o.ev_bx}
  ));
  // verilator lint_on SYNCASYNCNET

endmodule

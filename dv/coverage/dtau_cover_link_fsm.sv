// Cover points of the link state machine, bound into every lane.
module dtau_cover_link_fsm (
    input logic clk_i,
    input logic rst_ni,
    input logic last_i,
    input logic load_i,
    input logic align_check_i,
    input logic in_window_i,
    input logic drop_i,
    input dtau_pkg::dtau_link_state_e state_i,
    input dtau_pkg::dtau_link_state_e state_next_i,
    input dtau_pkg::dtau_frame_class_e frame_class_i,
    input logic test_i,
    input logic hold_i  // release of a crossing under test
);

  import dtau_pkg::*;

  // STATE AND FRAME CLASS
  // Written out one by one, because Verilator counts every pass of a
  // generate loop as one cover point.
  c_down_good :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkDown && frame_class_i == FrameGood);

  c_down_framing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkDown && frame_class_i == FrameFraming);

  c_down_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkDown && frame_class_i == FrameCrc);

  c_down_id :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkDown && frame_class_i == FrameId);

  c_down_bx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkDown && frame_class_i == FrameBx);

  c_aligning_good :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkAligning && frame_class_i == FrameGood);

  c_aligning_framing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkAligning && frame_class_i == FrameFraming);

  c_aligning_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkAligning && frame_class_i == FrameCrc);

  c_aligning_id :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkAligning && frame_class_i == FrameId);

  c_aligning_bx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkAligning && frame_class_i == FrameBx);

  c_up_good :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkUp && frame_class_i == FrameGood);

  c_up_framing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkUp && frame_class_i == FrameFraming);

  c_up_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkUp && frame_class_i == FrameCrc);

  c_up_id :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkUp && frame_class_i == FrameId);

  c_up_bx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && state_i == LinkUp && frame_class_i == FrameBx);

  // TRANSITIONS
  c_down_to_aligning :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_i && state_i == LinkDown);

  c_up_realign :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_i && state_i == LinkUp);

  c_aligning_to_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == LinkAligning && state_next_i == LinkUp);

  c_aligning_to_down :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && !drop_i && state_i == LinkAligning && state_next_i == LinkDown);

  c_up_to_down_bx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && !drop_i && state_i == LinkUp && frame_class_i == FrameBx);

  c_up_to_down_bad_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_i && !drop_i && state_i == LinkUp && frame_class_i != FrameBx
      && state_next_i == LinkDown);

  c_out_of_window_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      align_check_i && !in_window_i && state_i == LinkUp);

  c_relock_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_i && state_i == LinkUp);

  // LANE UNDER TEST
  logic left_test_q;  // held since the last alignment

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_test_q <= 1'b0;
    end else if (hold_i) begin
      left_test_q <= 1'b1;
    end else if (load_i) begin
      left_test_q <= 1'b0;
    end
  end

  c_test_from_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_i && state_i == LinkUp);

  c_test_from_aligning :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_i && state_i == LinkAligning);

  c_test_anchor_in_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_i && align_check_i && in_window_i);

  c_test_event_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      test_i && last_i && state_i != LinkDown && frame_class_i != FrameGood);

  c_test_rejoin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_i && left_test_q);

endmodule

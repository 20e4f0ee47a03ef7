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
    input dtau_pkg::dtau_frame_class_e frame_class_i
);

  import dtau_pkg::*;

  localparam int NumStates = 3;
  localparam int NumClasses = 5;

  // STATE AND FRAME CLASS
  for (genvar s = 0; s < NumStates; s++) begin : g_state
    for (genvar k = 0; k < NumClasses; k++) begin : g_class
      c_frame :
      cover property (@(posedge clk_i) disable iff (!rst_ni)
          last_i && state_i == dtau_link_state_e'(s) && frame_class_i == dtau_frame_class_e'(k));
    end
  end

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

endmodule

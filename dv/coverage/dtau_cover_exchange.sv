// Cover points of the exchange lane check, bound into every exchange lane.
module dtau_cover_exchange (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        drop_i,
    input logic                        trailer_i,      // crossing judged
    input dtau_pkg::dtau_exch_class_e  frame_class_i,
    input dtau_pkg::dtau_link_state_e  state_i,        // after the alignment step
    input dtau_pkg::dtau_link_state_e  state_next_i,
    input logic                        used_i,
    input logic                        test_i,
    input logic                        hold_i,         // judgement of a crossing under test
    input logic                        load_i,         // alignment
    input dtau_pkg::dtau_link_state_e  state_before_i  // before the alignment step
);

  import dtau_pkg::*;

  // FRAME CLASS
  c_good :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && frame_class_i == ExchGood);

  c_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && frame_class_i == ExchWindow);

  c_framing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && frame_class_i == ExchFraming);

  c_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && frame_class_i == ExchCrc);

  c_id :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && frame_class_i == ExchId);

  c_bx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && frame_class_i == ExchBx);

  c_playback :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && frame_class_i == ExchPlayback);

  c_bank :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && frame_class_i == ExchBank);

  // LANE STATE AND USE
  c_up_to_down_bx :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && !drop_i && state_i == LinkUp && frame_class_i == ExchBx);

  c_up_to_down_bad_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trailer_i && !drop_i && state_i == LinkUp && frame_class_i != ExchBx
      && state_next_i == LinkDown);

  c_lane_used :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trailer_i && used_i);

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
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      hold_i && state_before_i == LinkUp);

  c_test_good_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      hold_i && frame_class_i == ExchGood);

  c_test_event_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      test_i && trailer_i && state_i != LinkDown && frame_class_i != ExchGood);

  c_test_rejoin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_i && left_test_q);

endmodule

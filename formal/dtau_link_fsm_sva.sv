module dtau_link_fsm_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drop_i,
    input logic align_check,
    input logic in_window_i,
    input logic last,
    input logic frame_good,
    input logic mask_q,
    input logic hold,
    input logic col_valid_o
);

  localparam int unsigned Cycles = dtau_pkg::CyclesPerBx;

  sequence good_crossing;
    (!drop_i && !hold) [* Cycles - 1] ##0 (last && frame_good);
  endsequence

  // Aligned at a BX 0 crossing and followed by nine good frames, the lane is
  // UP for the tenth crossing, the last step of the recovery bound.
  valid_after_alignment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_check && in_window_i && !drop_i && !hold
      ##0 (##1 good_crossing) [* dtau_pkg::AlignGoodFrames]
      ##1 ((!drop_i && !hold) [* Cycles - 1] ##0 (last && frame_good && !mask_q))
      |=> col_valid_o);

endmodule

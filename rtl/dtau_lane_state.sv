// DOWN, ALIGNING and UP state of one input or exchange lane.
module dtau_lane_state #(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common module signature, the rules are the same in every build.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       drop_i,         // relock, DOWN without a down event
    input  logic                       hold_i,         // crossing under test, DOWN and no alignment
    input  logic                       align_i,        // alignment step, BX 0 only
    input  logic                       align_found_i,  // a point to align on
    input  logic                       align_moved_i,  // realign a lane that is not DOWN
    input  logic                       align_lost_i,   // no point to align on, lane to DOWN
    input  logic                       update_i,       // update step
    input  logic                       good_i,         // frames neither good nor bad change nothing
    input  logic                       bad_i,
    input  logic                       fatal_i,        // bad frame that takes UP to DOWN at once
    output logic                       load_o,         // alignment restarts the good count
    output dtau_pkg::dtau_link_state_e state_o,
    output dtau_pkg::dtau_link_state_e aligned_o,      // state after the alignment step
    output dtau_pkg::dtau_link_state_e next_o,
    output logic                       counted_o,      // update of a lane ALIGNING or UP
    output logic                       down_o          // left UP for DOWN, not by relock
);

  import dtau_pkg::*;

  localparam int unsigned GoodBits = $clog2(AlignGoodFrames);
  localparam int unsigned BadBits = $clog2(DownBadFrames);
  localparam logic [GoodBits-1:0] GoodToUp = GoodBits'(AlignGoodFrames - 1);
  localparam logic [BadBits-1:0] BadToDown = BadBits'(DownBadFrames - 1);

  dtau_link_state_e                state_q;
  dtau_link_state_e                state_d;
  logic             [GoodBits-1:0] good_q;
  logic             [GoodBits-1:0] good_d;
  logic             [ BadBits-1:0] bad_q;
  logic             [ BadBits-1:0] bad_d;

  // ALIGNMENT
  dtau_link_state_e                aligned;
  logic             [GoodBits-1:0] aligned_good;
  logic                            lost;

  assign load_o = align_i && !hold_i && align_found_i && ((state_q == LinkDown) || align_moved_i);
  assign lost   = align_i && !hold_i && align_lost_i;

  // A crossing under test skips the alignment and finds the lane DOWN, so
  // the update that follows counts nothing and raises no down event.
  always_comb begin
    aligned      = state_q;
    aligned_good = good_q;
    if (hold_i) begin
      aligned      = LinkDown;
      aligned_good = '0;
    end else if (lost) begin
      aligned = LinkDown;
    end else if (load_o) begin
      aligned      = LinkAligning;
      aligned_good = '0;
    end
  end

  // UPDATE
  // The update reads the state after alignment, so both steps of one
  // crossing can fall in the same cycle.
  always_comb begin
    state_d = aligned;
    good_d  = aligned_good;
    bad_d   = bad_q;
    down_o  = lost && (state_q == LinkUp);

    if (update_i) begin
      unique case (aligned)
        LinkAligning: begin
          if (bad_i) begin
            state_d = LinkDown;
          end else if (good_i && (aligned_good == GoodToUp)) begin
            state_d = LinkUp;
            bad_d   = '0;
          end else if (good_i) begin
            good_d = aligned_good + GoodBits'(1);
          end
        end
        LinkUp: begin
          if (good_i) begin
            bad_d = '0;
          end else if (bad_i && (fatal_i || (bad_q == BadToDown))) begin
            state_d = LinkDown;
            down_o  = 1'b1;
          end else if (bad_i) begin
            bad_d = bad_q + BadBits'(1);
          end
        end
        default: ;
      endcase
    end

    if (state_d == LinkDown) begin
      good_d = '0;
      bad_d  = '0;
    end

    if (drop_i) begin
      state_d = LinkDown;
      good_d  = '0;
      bad_d   = '0;
      down_o  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LinkDown;
      good_q  <= '0;
      bad_q   <= '0;
    end else begin
      state_q <= state_d;
      good_q  <= good_d;
      bad_q   <= bad_d;
    end
  end

  assign state_o   = state_q;
  assign aligned_o = aligned;
  assign next_o    = state_d;
  assign counted_o = update_i && (aligned != LinkDown);

  // ASSERTIONS
  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {LinkDown, LinkAligning, LinkUp});

  a_up_from_aligning :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == LinkUp) && ($past(
      state_q
  ) != LinkUp) |-> $past(
      state_q
  ) == LinkAligning);

  a_aligning_only_at_bx0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == LinkAligning) && ($past(
      state_q
  ) != LinkAligning) |-> $past(
      load_o
  ));

  a_load_at_bx0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_o |-> align_i);

  a_hold_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_i |-> (next_o == LinkDown) && !load_o && !down_o && !counted_o);

  a_class_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i |-> !(good_i && bad_i));

  a_counts_zero_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == LinkDown) |-> (good_q == '0) && (bad_q == '0));
  // verilator lint_on SYNCASYNCNET

endmodule

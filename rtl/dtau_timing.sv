// Local timing flywheel, release timeline and configuration bank commit.
module dtau_timing
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned LaneGroups = dtau_pkg::lane_groups(Cfg)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     bc0_i,
    input  logic                [  OrbitLenBits-1:0] orbit_len_i,
    input  logic                [ReleaseLatBits-1:0] release_lat_i,
    input  logic                                     relock_i,
    input  logic                                     commit_valid_i,
    input  logic                [     OrbitBits-1:0] commit_orbit_i,
    input  logic                                     lut_init_done_i,
    input  logic                [  RegionIdBits-1:0] region_id_i,
    input  logic                [  NumExchLanes-1:0] exch_mask_i,
    output dtau_rel_t                                rel_o,
    output dtau_rel_t           [    LaneGroups-1:0] lane_rel_o,
    output logic                [    LaneGroups-1:0] drop_lanes_o,
    output dtau_timing_status_t                      status_o
);

  localparam logic [3:0] LastPhase = 4'(CyclesPerBx - 1);
  localparam int unsigned HoldBits = $clog2(CommitHold);

  // ---------------------------------------------------------------------------
  // LOCK AND RELOCK
  // ---------------------------------------------------------------------------

  logic                           locked_q;
  logic                           relock_pending_q;
  logic                           lock;
  logic                           drop;
  logic                           rel_boundary;
  logic      [        BxBits-1:0] last_bx_q;  // orbit length minus one, sampled at lock
  logic      [ReleaseLatBits-1:0] release_lat;

  dtau_rel_t                      rel_q;
  dtau_rel_t                      rel_d;
  logic                           active_bank_q;
  logic                           swap;

  // A relock in the same cycle as bc0_i wins, so the wait for bc0_i restarts.
  assign lock = !locked_q && bc0_i && !relock_i;
  assign rel_boundary = rel_q.active && rel_q.phase == LastPhase;
  assign drop = (relock_i || relock_pending_q) && (!rel_q.active || rel_boundary);

  // The orbit length is sampled in every unlocked cycle, so bc0_i only
  // decides the lock flag and the lock cycle keeps its own sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      relock_pending_q <= 1'b0;
      last_bx_q <= '0;
    end else begin
      if (drop) begin
        locked_q <= 1'b0;
        relock_pending_q <= 1'b0;
      end else if (lock) begin
        locked_q <= 1'b1;
      end else if (relock_i && locked_q) begin
        relock_pending_q <= 1'b1;
      end
      if (!locked_q) begin
        last_bx_q <= orbit_len_i - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOCAL TIME
  // ---------------------------------------------------------------------------

  logic [   BxBits-1:0] bx_q;
  logic [          3:0] phase_q;
  logic [OrbitBits-1:0] orbit_q;
  logic                 checking_q;  // set from the second orbit on
  logic                 orbit_end;
  logic                 bc0_expected;
  logic                 bc0_error_q;
  logic                 bx_start_q;  // locked and phase 0

  assign orbit_end = phase_q == LastPhase && bx_q == last_bx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bx_q <= '0;
      phase_q <= '0;
      orbit_q <= '0;
      checking_q <= 1'b0;
    end else if (!locked_q) begin
      // Loaded with the lock values in every unlocked cycle. Only the orbit
      // count is shown while unlocked, so only it waits for the lock.
      bx_q <= '0;
      phase_q <= 4'd1;
      checking_q <= 1'b0;
      if (lock) begin
        orbit_q <= '0;
      end
    end else if (drop) begin
      checking_q <= 1'b0;
    end else begin
      if (phase_q == LastPhase) begin
        phase_q <= '0;
        bx_q <= orbit_end ? '0 : bx_q + 1'b1;
      end else begin
        phase_q <= phase_q + 1'b1;
      end
      if (orbit_end) begin
        orbit_q <= orbit_q + 1'b1;
        checking_q <= 1'b1;
      end
    end
  end

  // Misplaced or missing bc0_i is only reported, the schedule stays put. A
  // missing one can only be seen from the second orbit on.
  assign bc0_expected = bx_q == '0 && phase_q == '0;

  // The readout budgets the BX start from a flop, so it is decoded from the
  // next phase. The phase holds on a drop, when the lock falls anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bx_start_q <= 1'b0;
    end else begin
      bx_start_q <= locked_q && !drop && phase_q == LastPhase;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bc0_error_q <= 1'b0;
    end else begin
      bc0_error_q <= locked_q && (bc0_i ? !bc0_expected : checking_q && bc0_expected);
    end
  end

  // ---------------------------------------------------------------------------
  // RELEASE TIMELINE
  // ---------------------------------------------------------------------------

  logic                           waiting_q;  // locked, first release not reached
  logic      [ReleaseLatBits-1:0] lead_q;  // cycles left to the first release
  logic      [     OrbitBits-1:0] zero_orbit_q;  // orbit number of the next BX 0 release
  logic                           first_start;
  logic                           next_start;
  logic                           next_is_zero;
  logic                           boundary_zero;
  logic                           bank_at_zero;
  dtau_tag_t                      held_tag_q;  // tag shown while the timeline is stopped

  // A latency of 0 cannot be met by a registered timeline and releases one cycle after lock.
  assign release_lat = release_lat_i == '0 ? ReleaseLatBits'(1) : release_lat_i;

  assign first_start = (lock && release_lat == ReleaseLatBits'(1)) || (waiting_q && lead_q == ReleaseLatBits'(1));
  assign next_start = (first_start || rel_boundary) && !drop;
  assign next_is_zero = first_start || rel_q.tag.bx == last_bx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      lead_q <= '0;
    end else begin
      if (drop) begin
        waiting_q <= 1'b0;
      end else if (lock) begin
        waiting_q <= release_lat != ReleaseLatBits'(1);
      end else if (waiting_q) begin
        waiting_q <= lead_q != ReleaseLatBits'(1);
      end
      if (!locked_q) begin
        lead_q <= release_lat - 1'b1;
      end else if (waiting_q) begin
        lead_q <= lead_q - 1'b1;
      end
    end
  end

  // A first release can follow bc0_i by one cycle, so bc0_i reaches the
  // active and start flags. Phase and tag are loaded from registers alone,
  // and while the timeline is stopped the tag register holds the tag of a
  // first release, ready for that cycle. rel_o shows the last tag instead.
  // The playback bit stays 0 here, the grid takes it from the spy at release.
  assign boundary_zero = rel_q.tag.bx == last_bx_q;

  always_comb begin
    rel_d = rel_q;
    rel_d.active = next_start || (rel_q.active && !drop);
    rel_d.start = next_start;
    if (!rel_q.active || drop || rel_boundary) begin
      rel_d.phase = '0;
    end else begin
      rel_d.phase = rel_q.phase + 1'b1;
    end
    if (!rel_q.active || drop) begin
      rel_d.tag.bx = '0;
      rel_d.tag.bc0 = 1'b1;
      rel_d.tag.orbit = zero_orbit_q;
      rel_d.tag.bank = bank_at_zero;
      rel_d.tag.lut_ready = lut_init_done_i;
      rel_d.tag.region_id = region_id_i;
      rel_d.tag.exch_mask = exch_mask_i;
    end else if (rel_boundary) begin
      rel_d.tag.bx = boundary_zero ? '0 : rel_q.tag.bx + 1'b1;
      rel_d.tag.bc0 = boundary_zero;
      rel_d.tag.bank = boundary_zero ? bank_at_zero : active_bank_q;
      rel_d.tag.lut_ready = lut_init_done_i;
      rel_d.tag.region_id = region_id_i;
      rel_d.tag.exch_mask = exch_mask_i;
      if (boundary_zero) begin
        rel_d.tag.orbit = zero_orbit_q;
      end
    end
  end

  // The orbit of the next BX 0 release counts up in the cycle after such a
  // release starts. Nothing reads it before the next crossing boundary.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q <= '0;
      held_tag_q <= '0;
      zero_orbit_q <= '0;
    end else begin
      rel_q <= rel_d;
      if (rel_q.active) begin
        held_tag_q <= rel_q.tag;
      end
      if (drop) begin
        zero_orbit_q <= '0;
      end else if (rel_q.active && rel_q.start && rel_q.tag.bc0) begin
        zero_orbit_q <= zero_orbit_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LANE COPIES
  // ---------------------------------------------------------------------------

  // Every group of lanes gets its own copy of the fields that lanes read and
  // of the drop, loaded from the same next value as rel_q, so the copies never
  // lag it. The copies are kept apart because synthesis would otherwise join
  // equal registers and bring back one driver for all lanes. The orbit number
  // and the LUT flag are read by no lane and come from rel_q.
  typedef struct packed {
    logic              active;
    logic              start;
    logic [3:0]        phase;
    logic [BxBits-1:0] bx;
    logic              bc0;
    logic              bank;
  } lane_fields_t;

  for (genvar group = 0; group < LaneGroups; group++) begin : gen_lane_copy
    (* keep *)lane_fields_t copy_q;
    (* keep *)logic         drop_copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q      <= '0;
        drop_copy_q <= 1'b0;
      end else begin
        copy_q.active <= rel_d.active;
        copy_q.start  <= rel_d.start;
        copy_q.phase  <= rel_d.phase;
        copy_q.bx     <= rel_d.tag.bx;
        copy_q.bc0    <= rel_d.tag.bc0;
        copy_q.bank   <= rel_d.tag.bank;
        drop_copy_q   <= drop;
      end
    end

    always_comb begin
      lane_rel_o[group]          = rel_q;
      lane_rel_o[group].active   = copy_q.active;
      lane_rel_o[group].start    = copy_q.start;
      lane_rel_o[group].phase    = copy_q.phase;
      lane_rel_o[group].tag.bx   = copy_q.bx;
      lane_rel_o[group].tag.bc0  = copy_q.bc0;
      lane_rel_o[group].tag.bank = copy_q.bank;
    end

    assign drop_lanes_o[group] = drop_copy_q;
  end

  // ---------------------------------------------------------------------------
  // COMMIT
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CommitIdle,
    CommitWait,
    CommitHolding
  } commit_state_e;

  commit_state_e                 commit_state_q;
  logic          [OrbitBits-1:0] target_q;
  logic          [OrbitBits-1:0] orbit_distance;
  logic                          target_reached;
  logic          [ HoldBits-1:0] hold_q;

  // Orbit of the next BX 0 release against the target, modulo 2^32
  assign orbit_distance = zero_orbit_q - target_q;
  assign target_reached = !orbit_distance[OrbitBits-1];
  assign swap = commit_state_q == CommitWait && next_start && next_is_zero && target_reached;
  assign bank_at_zero = commit_state_q == CommitWait && target_reached ? !active_bank_q : active_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_state_q <= CommitIdle;
      target_q <= '0;
      hold_q <= '0;
      active_bank_q <= 1'b0;
    end else begin
      unique case (commit_state_q)
        CommitIdle: begin
          if (commit_valid_i) begin
            commit_state_q <= CommitWait;
            target_q <= commit_orbit_i;
          end
        end
        CommitWait: begin
          if (swap) begin
            commit_state_q <= CommitHolding;
            hold_q <= HoldBits'(CommitHold - 1);
            active_bank_q <= !active_bank_q;
          end
        end
        CommitHolding: begin
          if (hold_q == '0) begin
            commit_state_q <= CommitIdle;
          end else begin
            hold_q <= hold_q - 1'b1;
          end
        end
        default: commit_state_q <= CommitIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------

  always_comb begin
    rel_o = rel_q;
    if (!rel_q.active) begin
      rel_o.tag = held_tag_q;
    end
  end

  assign status_o.locked = locked_q;
  assign status_o.bx_start = bx_start_q;
  assign status_o.running = rel_q.active;
  assign status_o.ev_bc0_error = bc0_error_q;
  assign status_o.orbit = orbit_q;
  assign status_o.commit_pending = commit_state_q != CommitIdle;
  assign status_o.active_bank = active_bank_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  start_at_phase_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_o.start |-> rel_o.active && rel_o.phase == '0);

  phase_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_o.phase <= LastPhase);

  crossing_every_ten_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_o.start |-> ##(CyclesPerBx) (rel_o.start || !rel_o.active));

  tag_stable_in_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_o.active && !rel_o.start |-> $stable(
      rel_o.tag
  ));

  release_only_while_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_o.active |-> status_o.locked);

  drop_stops_timeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_lanes_o[0] |-> !rel_o.active && !status_o.locked);

  for (genvar group = 0; group < LaneGroups; group++) begin : gen_copy_checks
    lane_copy_follows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_rel_o[group].active == rel_o.active && lane_rel_o[group].start == rel_o.start &&
      lane_rel_o[group].phase == rel_o.phase && (!rel_o.active || lane_rel_o[group].tag == rel_o.tag) &&
      drop_lanes_o[group] == drop_lanes_o[0]);
  end

  bc0_tag_at_bx_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_o.start |-> rel_o.tag.bc0 == (rel_o.tag.bx == '0));

  bank_flips_at_bx_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      status_o.active_bank
  ) |-> rel_o.start && rel_o.tag.bx == '0);

  tag_bank_is_active_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_o.start |-> rel_o.tag.bank == status_o.active_bank);

  bx_start_at_phase_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_o.bx_start == (locked_q && phase_q == '0));

  playback_not_in_timeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rel_o.tag.playback);

  no_commit_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_i |-> !status_o.commit_pending);

  // verilator lint_on SYNCASYNCNET

endmodule

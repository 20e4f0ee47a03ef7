// Level-1 accept strobes, event number and the decision on every accept.
module dtau_l1a
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned SlotBits = $clog2(Cfg.ReadoutXings)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     l1a_i,
    input  logic                                     ecr_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the lock flag and the phase 0 strobe are read.
    input  dtau_timing_status_t                      timing_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [  OrbitLenBits-1:0] orbit_len_i,
    input  logic                [ReleaseLatBits-1:0] release_lat_i,
    // verilator lint_off UNUSEDSIGNAL
    // The busy thresholds belong to the derandomizer.
    input  dtau_readout_ctrl_t                       ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [  RegionIdBits-1:0] region_id_i,
    input  logic                [       OccBits-1:0] payload_occ_i,
    input  logic                [       OccBits-1:0] desc_occ_i,
    output logic                                     queue_o,
    output dtau_frag_desc_t                          desc_o,
    output logic                                     data_o,
    output logic                [      SlotBits-1:0] read_slot_o,
    output logic                                     ev_l1a_o,
    output logic                                     ev_lost_o,
    output logic                                     ev_skipped_o,
    output logic                                     ev_no_data_o,
    output logic                                     ev_truncated_o,
    output logic                                     ev_strobe_o,
    output logic                [  EventNumBits-1:0] next_event_o,
    output logic                                     not_sync_o,
    output logic                                     gap_pending_o
);

  localparam int unsigned Xings = Cfg.ReadoutXings;
  localparam int unsigned LatPlusBits = ReleaseLatBits + 1;
  localparam int unsigned TenthScaleBits = 8;
  localparam logic [TenthScaleBits-1:0] TenthScale = 8'd205;
  localparam int unsigned TenthShift = 11;
  localparam int unsigned ProductBits = LatPlusBits + TenthScaleBits;
  localparam int unsigned TenthBits = ProductBits - TenthShift;
  localparam int unsigned TenthMax = (1 << ReleaseLatBits) / CyclesPerBx;
  localparam int unsigned NewestLag = 6;  // A - q at which the crossing is complete before its reads
  localparam int unsigned OldestLag = Xings + 5;  // A - q at which the crossing is not yet overwritten
  localparam int unsigned BoundNeed = $clog2(OldestLag + TenthMax + 1);
  localparam int unsigned BoundBits = BoundNeed > L1aLatBits ? BoundNeed : L1aLatBits;
  localparam logic [SlotBits-1:0] LastSlot = SlotBits'(Xings - 1);

  // ---------------------------------------------------------------------------
  // LOCK SAMPLES
  // ---------------------------------------------------------------------------

  // Sampled in every unlocked cycle like the timing unit, so the lock cycle
  // keeps its own sample.
  logic [     BxBits-1:0] last_bx_q;
  logic [ L1aLatBits-1:0] latency_q;  // A
  logic [LatPlusBits-1:0] release_next_q;  // L + 1

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_bx_q <= '0;
      latency_q <= '0;
      release_next_q <= '0;
    end else if (!timing_i.locked) begin
      last_bx_q <= orbit_len_i - 1'b1;
      latency_q <= ctrl_i.l1a_lat;
      release_next_q <= release_lat_i == '0 ? LatPlusBits'(2) : LatPlusBits'(release_lat_i) + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RECORDED RANGE
  // ---------------------------------------------------------------------------

  // q = floor((L + 1) / 10) as (L + 1) * 205 >> 11, which is exact up to
  // 1,024. Both stages run in every cycle and settle three cycles after the
  // lock, well before the first phase 0 strobe at t0 + 10.
  logic [TenthBits-1:0] tenth;
  logic [TenthBits-1:0] tenth_q;
  logic                 range_ok_q;

  assign tenth = TenthBits'((ProductBits'(release_next_q) * ProductBits'(TenthScale)) >> TenthShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenth_q <= '0;
      range_ok_q <= 1'b0;
    end else begin
      tenth_q <= tenth;
      range_ok_q <= BoundBits'(latency_q) >= BoundBits'(NewestLag) + BoundBits'(tenth_q)
          && BoundBits'(latency_q) <= BoundBits'(OldestLag) + BoundBits'(tenth_q);
    end
  end

  // ---------------------------------------------------------------------------
  // ACCEPTED CROSSING FLYWHEEL
  // ---------------------------------------------------------------------------

  // The registers describe crossing n = m - A of the next phase 0 strobe.
  // While unlocked that is m = 1. Until n reaches 0 only the lead counts
  // down, then BX, orbit and slot advance with every strobe.
  logic                  started_q;  // n >= 0 at the next strobe
  logic [L1aLatBits-1:0] lead_q;  // strobes left before crossing 0
  logic [    BxBits-1:0] fly_bx_q;
  logic [ OrbitBits-1:0] fly_orbit_q;
  logic [  SlotBits-1:0] fly_slot_q;
  logic                  bx_wrap;
  logic                  slot_wrap;

  assign bx_wrap   = fly_bx_q >= last_bx_q;
  assign slot_wrap = fly_slot_q >= LastSlot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      lead_q <= '0;
      fly_bx_q <= '0;
      fly_orbit_q <= '0;
      fly_slot_q <= '0;
    end else if (!timing_i.locked) begin
      // READOUT_CTRL refuses A below 6, the first two cases only keep the
      // flywheel right for any value.
      started_q <= ctrl_i.l1a_lat <= L1aLatBits'(1);
      lead_q <= ctrl_i.l1a_lat - 1'b1;
      fly_bx_q <= BxBits'(ctrl_i.l1a_lat == '0);
      fly_orbit_q <= '0;
      fly_slot_q <= SlotBits'(ctrl_i.l1a_lat == '0);
    end else if (timing_i.bx_start) begin
      if (started_q) begin
        fly_bx_q <= bx_wrap ? '0 : fly_bx_q + 1'b1;
        fly_orbit_q <= fly_orbit_q + OrbitBits'(bx_wrap);
        fly_slot_q <= slot_wrap ? '0 : fly_slot_q + 1'b1;
      end else begin
        started_q <= lead_q <= L1aLatBits'(1);
        lead_q <= lead_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STROBES
  // ---------------------------------------------------------------------------

  logic                 counted;  // a strobe in this cycle counts
  logic                 take_l1a;
  logic                 accepted;  // locked and n >= 0
  logic                 l1a_q;
  logic                 ecr_q;
  logic                 strobe_q;
  logic                 recorded_q;
  logic [   BxBits-1:0] accepted_bx_q;
  logic [OrbitBits-1:0] accepted_orbit_q;
  logic [ SlotBits-1:0] accepted_slot_q;

  assign counted  = !timing_i.locked || timing_i.bx_start;
  assign take_l1a = l1a_i && counted;
  assign accepted = timing_i.bx_start && started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1a_q <= 1'b0;
      ecr_q <= 1'b0;
      strobe_q <= 1'b0;
      recorded_q <= 1'b0;
      accepted_bx_q <= '0;
      accepted_orbit_q <= '0;
      accepted_slot_q <= '0;
    end else begin
      l1a_q <= take_l1a;
      ecr_q <= ecr_i && counted;
      strobe_q <= (l1a_i || ecr_i) && !counted;
      if (take_l1a) begin
        recorded_q <= accepted && range_ok_q;
        accepted_bx_q <= accepted ? fly_bx_q : '0;
        accepted_orbit_q <= accepted ? fly_orbit_q : '0;
        accepted_slot_q <= accepted ? fly_slot_q : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------

  // Taken in cycle c + 1 with ENABLE, P, Q and REGION_ID of that cycle.
  logic                    desc_full;
  logic                    payload_full;
  logic                    skipped;
  logic                    lost;
  logic                    queued;
  logic [EventNumBits-1:0] event_num;
  logic                    not_sync;
  logic [EventNumBits-1:0] event_q;
  logic                    not_sync_q;
  logic                    gap_q;

  assign desc_full    = desc_occ_i >= OccBits'(Cfg.DerandDescs);
  assign payload_full = payload_occ_i >= OccBits'(Cfg.DerandFragments);
  assign skipped      = l1a_q && !ctrl_i.enable;
  assign lost         = l1a_q && ctrl_i.enable && desc_full;
  assign queued       = l1a_q && ctrl_i.enable && !desc_full;

  // An ECR in the cycle of an L1A applies first.
  assign event_num    = ecr_q ? '0 : event_q;
  assign not_sync     = not_sync_q && !ecr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      not_sync_q <= 1'b1;
      gap_q <= 1'b0;
    end else begin
      if (l1a_q) begin
        event_q <= event_num + 1'b1;
      end else if (ecr_q) begin
        event_q <= '0;
      end
      if (ecr_q) begin
        not_sync_q <= 1'b0;
      end
      if (skipped || lost) begin
        gap_q <= 1'b1;
      end else if (queued) begin
        gap_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------

  assign queue_o = queued;
  assign data_o = queued && recorded_q && !payload_full;
  assign read_slot_o = accepted_slot_q;

  assign desc_o.event_num = event_num;
  assign desc_o.bx = accepted_bx_q;
  assign desc_o.orbit = accepted_orbit_q;
  assign desc_o.region_id = region_id_i;
  assign desc_o.flags.not_sync = not_sync;
  assign desc_o.flags.gap = gap_q;
  assign desc_o.flags.truncated = recorded_q && payload_full;
  assign desc_o.flags.no_data = !recorded_q;

  assign ev_l1a_o = l1a_q;
  assign ev_lost_o = lost;
  assign ev_skipped_o = skipped;
  assign ev_no_data_o = queued && !recorded_q;
  assign ev_truncated_o = queued && recorded_q && payload_full;
  assign ev_strobe_o = strobe_q;

  assign next_event_o = event_q;
  assign not_sync_o = not_sync_q;
  assign gap_pending_o = gap_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_l1a_o |-> $onehot(
      {ev_skipped_o, ev_lost_o, queue_o}
  ));

  a_no_outcome_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ev_l1a_o |-> !(ev_skipped_o || ev_lost_o || queue_o || data_o));

  a_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_o |-> $onehot(
      {data_o, ev_no_data_o, ev_truncated_o}
  ));

  a_phase_zero_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    timing_i.locked && !timing_i.bx_start |=> !ev_l1a_o);

  a_data_only_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_o |-> $past(timing_i.bx_start));

  // The range against the divide it replaces
  a_recorded_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    timing_i.bx_start |-> range_ok_q == (
      32'(latency_q) >= NewestLag + 32'(release_next_q) / CyclesPerBx &&
      32'(latency_q) <= OldestLag + 32'(release_next_q) / CyclesPerBx));

  a_bx_in_orbit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    timing_i.locked |-> fly_bx_q <= last_bx_q);

  a_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(read_slot_o) < Xings);

  a_event_increments :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_l1a_o |=> next_event_o == $past(
      desc_o.event_num
  ) + 1'b1);

  // verilator lint_on SYNCASYNCNET

endmodule

// Readout of the output frames of each accepted crossing to the DAQ port.
module dtau_readout
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      l1a_i,
    input  logic                                      ecr_i,
    input  dtau_timing_status_t                       timing_i,
    input  dtau_rel_t                                 rel_i,
    input  logic                 [  OrbitLenBits-1:0] orbit_len_i,
    input  logic                 [ReleaseLatBits-1:0] release_lat_i,
    input  dtau_readout_ctrl_t                        ctrl_i,
    input  logic                 [  RegionIdBits-1:0] region_id_i,
    input  dtau_link_t           [  ReadoutLinks-1:0] link_tx_i,
    input  logic                 [  ReadoutLinks-1:0] replaced_i,
    input  logic                                      marks_clear_i,
    output dtau_daq_t                                 daq_tx_o,
    input  logic                                      daq_ready_i,
    output logic                                      busy_o,
    output dtau_readout_status_t                      status_o
);

  localparam int unsigned SlotBits = $clog2(Cfg.ReadoutXings);

  // ---------------------------------------------------------------------------
  // L1A DECISION
  // ---------------------------------------------------------------------------

  logic            [     OccBits-1:0] payload_occupancy;
  logic            [     OccBits-1:0] desc_occupancy;
  logic            [     OccBits-1:0] payload_high;
  logic            [     OccBits-1:0] desc_high;
  logic                               frag_queue;
  dtau_frag_desc_t                    frag_desc;
  logic                               frag_data;
  logic            [    SlotBits-1:0] read_slot;
  logic                               ev_l1a;
  logic                               ev_lost;
  logic                               ev_skipped;
  logic                               ev_no_data;
  logic                               ev_truncated;
  logic                               ev_strobe;
  logic            [EventNumBits-1:0] next_event;
  logic                               not_sync;
  logic                               gap_pending;

  dtau_l1a #(
      .Cfg(Cfg)
  ) u_l1a (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .l1a_i         (l1a_i),
      .ecr_i         (ecr_i),
      .timing_i      (timing_i),
      .orbit_len_i   (orbit_len_i),
      .release_lat_i (release_lat_i),
      .ctrl_i        (ctrl_i),
      .region_id_i   (region_id_i),
      .payload_occ_i (payload_occupancy),
      .desc_occ_i    (desc_occupancy),
      .queue_o       (frag_queue),
      .desc_o        (frag_desc),
      .data_o        (frag_data),
      .read_slot_o   (read_slot),
      .ev_l1a_o      (ev_l1a),
      .ev_lost_o     (ev_lost),
      .ev_skipped_o  (ev_skipped),
      .ev_no_data_o  (ev_no_data),
      .ev_truncated_o(ev_truncated),
      .ev_strobe_o   (ev_strobe),
      .next_event_o  (next_event),
      .not_sync_o    (not_sync),
      .gap_pending_o (gap_pending)
  );

  // ---------------------------------------------------------------------------
  // LATENCY BUFFER
  // ---------------------------------------------------------------------------

  logic                    row_valid;
  logic              [2:0] row_index;
  dtau_readout_row_t       row;

  dtau_latency_buffer #(
      .Cfg(Cfg)
  ) u_latency_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .timing_i   (timing_i),
      .rel_i      (rel_i),
      .link_tx_i  (link_tx_i),
      .replaced_i (replaced_i),
      .read_i     (frag_data),
      .read_slot_i(read_slot),
      .row_valid_o(row_valid),
      .row_index_o(row_index),
      .row_o      (row)
  );

  // ---------------------------------------------------------------------------
  // DERANDOMIZER AND SENDER
  // ---------------------------------------------------------------------------

  logic busy;
  logic ev_sent;
  logic ev_sec;
  logic ev_ded;

  dtau_derand #(
      .Cfg(Cfg)
  ) u_derand (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timing_i      (timing_i),
      .ctrl_i        (ctrl_i),
      .queue_i       (frag_queue),
      .desc_i        (frag_desc),
      .data_i        (frag_data),
      .row_valid_i   (row_valid),
      .row_index_i   (row_index),
      .row_i         (row),
      .marks_clear_i (marks_clear_i),
      .daq_tx_o      (daq_tx_o),
      .daq_ready_i   (daq_ready_i),
      .busy_o        (busy),
      .payload_occ_o (payload_occupancy),
      .desc_occ_o    (desc_occupancy),
      .payload_high_o(payload_high),
      .desc_high_o   (desc_high),
      .ev_sent_o     (ev_sent),
      .ev_sec_o      (ev_sec),
      .ev_ded_o      (ev_ded)
  );

  assign busy_o = busy;

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------

  assign status_o = '{
          payload_occ: payload_occupancy,
          desc_occ: desc_occupancy,
          payload_high: payload_high,
          desc_high: desc_high,
          busy: busy,
          not_sync: not_sync,
          gap_pending: gap_pending,
          next_event: next_event,
          ev_l1a: ev_l1a,
          ev_sent: ev_sent,
          ev_truncated: ev_truncated,
          ev_lost: ev_lost,
          ev_no_data: ev_no_data,
          ev_skipped: ev_skipped,
          ev_sec: ev_sec,
          ev_ded: ev_ded,
          ev_strobe: ev_strobe
      };

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  // The read request is the data pulse alone, so the wrapper holds no gate.
  a_data_is_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frag_data |-> frag_queue);

  // verilator lint_on SYNCASYNCNET

endmodule

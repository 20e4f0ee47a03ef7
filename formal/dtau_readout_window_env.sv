module dtau_readout_window_env
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned LaneGroups = dtau_pkg::lane_groups(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bc0_i,
    input logic relock_i,
    input logic commit_valid_i,
    input logic [OrbitBits-1:0] commit_orbit_i,
    input logic lut_init_done_i,
    input logic [RegionIdBits-1:0] region_id_i,
    input logic [NumExchLanes-1:0] exch_mask_i,
    input logic [OrbitLenBits-1:0] orbit_len_i,
    input logic [ReleaseLatBits-1:0] release_lat_i,
    input dtau_readout_ctrl_t ctrl_i,
    input logic l1a_i,
    input logic ecr_i,
    input logic [ReadoutLinks-1:0][WordBits-1:0] link_data_i,
    input logic [ReadoutLinks-1:0] link_valid_i,
    input logic [ReadoutLinks-1:0] replaced_i,  // output test flags, free
    input logic marks_clear_i,
    input logic daq_ready_i,
    input logic track_i,  // oracle pick of the tracked crossing
    input logic [2:0] track_row_i,  // oracle pick of the tracked row
    output dtau_daq_t daq_tx_o,
    output logic busy_o
);

  // TIMING UNIT
  dtau_rel_t                            rel;
  dtau_rel_t           [LaneGroups-1:0] lane_rel;
  logic                [LaneGroups-1:0] drop_lanes;
  dtau_timing_status_t                  timing_status;

  dtau_timing #(
      .Cfg(Cfg)
  ) u_timing (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bc0_i          (bc0_i),
      .orbit_len_i    (orbit_len_i),
      .release_lat_i  (release_lat_i),
      .relock_i       (relock_i),
      .commit_valid_i (commit_valid_i),
      .commit_orbit_i (commit_orbit_i),
      .lut_init_done_i(lut_init_done_i),
      .region_id_i    (region_id_i),
      .exch_mask_i    (exch_mask_i),
      .rel_o          (rel),
      .lane_rel_o     (lane_rel),
      .drop_lanes_o   (drop_lanes),
      .status_o       (timing_status)
  );

  // OUTPUT FRAMES
  // Word 0 of every link leaves at its fixed offset after each release start,
  // as top_latency proves on the whole top. Data and the valid bits of the
  // other words are free.
  logic [DitauOffset-1:0] start_q;  // bit i: release start i + 1 cycles ago
  dtau_link_t [ReadoutLinks-1:0] link_tx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[DitauOffset-2:0], rel.start};
    end
  end

  for (genvar link = 0; link < ReadoutLinks; link++) begin : gen_link
    localparam int unsigned Offset = link == DitauLink ? DitauOffset
        : link == SumsLink ? SumsOffset : OutputOffset;

    assign link_tx[link].data  = link_data_i[link];
    assign link_tx[link].sof   = start_q[Offset-1];
    assign link_tx[link].valid = link_valid_i[link] || start_q[Offset-1];
  end

  // READOUT
  dtau_readout_status_t readout_status;

  dtau_readout #(
      .Cfg(Cfg)
  ) u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .l1a_i        (l1a_i),
      .ecr_i        (ecr_i),
      .timing_i     (timing_status),
      .rel_i        (rel),
      .orbit_len_i  (orbit_len_i),
      .release_lat_i(release_lat_i),
      .ctrl_i       (ctrl_i),
      .region_id_i  (region_id_i),
      .link_tx_i    (link_tx),
      .replaced_i   (replaced_i),
      .marks_clear_i(marks_clear_i),
      .daq_tx_o     (daq_tx_o),
      .daq_ready_i  (daq_ready_i),
      .busy_o       (busy_o),
      .status_o     (readout_status)
  );

endmodule

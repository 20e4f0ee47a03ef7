// Cover points of the readout: fragment flags, occupancies, busy, strobes and DAQ stalls.
module dtau_cover_readout
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     l1a_i,
    input logic                                     ecr_i,
    input dtau_timing_status_t                      timing_i,
    input logic                [ReleaseLatBits-1:0] release_lat_i,
    input dtau_readout_ctrl_t                       ctrl_i,
    input logic                                     queue_i,        // decision, cycle c + 1
    input logic                                     data_i,
    input dtau_frag_desc_t                          desc_i,
    input logic                [       OccBits-1:0] payload_occ_i,
    input logic                [       OccBits-1:0] desc_occ_i,
    input dtau_daq_t                                daq_tx_i,
    input logic                                     daq_ready_i,
    input logic                                     busy_i
);

  localparam int unsigned Xings = Cfg.ReadoutXings;
  localparam logic [OccBits-1:0] PayloadDepth = OccBits'(Cfg.DerandFragments);
  localparam logic [OccBits-1:0] DescDepth = OccBits'(Cfg.DerandDescs);
  localparam logic [OccBits-1:0] HoldLimit = OccBits'(Cfg.DerandDescs - Cfg.BusyReaction);
  localparam int unsigned WordIndexBits = 7;
  localparam int unsigned CrossingBits = 11;
  localparam int unsigned FullTrailer = FragmentWords - 2;
  localparam int unsigned ShortTrailer = HeaderOnlyWords - 2;

  // DAQ WORD INDEX
  logic                     taken;
  logic                     stalled;
  logic [WordIndexBits-1:0] word_q;  // words of the fragment taken so far
  logic [WordIndexBits-1:0] word;
  logic                     short_q;
  logic                     short_fragment;

  assign taken = daq_tx_i.valid && daq_ready_i;
  assign stalled = daq_tx_i.valid && !daq_ready_i;
  assign word = daq_tx_i.sof ? '0 : word_q;
  assign short_fragment = daq_tx_i.sof ? (daq_tx_i.data[12] || daq_tx_i.data[13]) : short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      short_q <= 1'b0;
    end else if (taken) begin
      word_q  <= daq_tx_i.eof ? '0 : word + 1'b1;
      short_q <= short_fragment;
    end
  end

  // HEADER FLAGS
  logic header_taken;
  logic trailer_taken;

  assign header_taken  = taken && daq_tx_i.sof;
  assign trailer_taken = taken && 32'(word) == (short_fragment ? ShortTrailer : FullTrailer);

  c_header_no_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_taken && daq_tx_i.data[12]);

  c_header_truncated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_taken && daq_tx_i.data[13]);

  c_header_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_taken && daq_tx_i.data[14]);

  c_header_not_sync :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_taken && daq_tx_i.data[15]);

  // TRAILER FLAGS
  c_trailer_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trailer_taken && daq_tx_i.data[16]);

  c_trailer_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trailer_taken && daq_tx_i.data[17]);

  // OCCUPANCIES AT DEPTH AND THRESHOLDS
  c_payload_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) payload_occ_i == PayloadDepth);

  c_desc_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) desc_occ_i == DescDepth);

  c_payload_at_busy_on :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.enable && payload_occ_i == ctrl_i.busy_on);

  // With busy held, BUSY_OFF is the last value of P that keeps it.
  c_payload_at_busy_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.enable && timing_i.locked && busy_i && payload_occ_i == ctrl_i.busy_off);

  c_desc_at_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.enable && desc_occ_i == HoldLimit);

  c_desc_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_i.enable && desc_occ_i == HoldLimit ##1 desc_occ_i == HoldLimit - 1'b1);

  // BUSY RISE BY ONE OCCUPANCY
  logic busy_may_rise;

  assign busy_may_rise = timing_i.locked && ctrl_i.enable && !busy_i;

  c_busy_from_payload :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      busy_may_rise && payload_occ_i >= ctrl_i.busy_on && desc_occ_i < HoldLimit ##1 busy_i);

  c_busy_from_descriptors :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      busy_may_rise && payload_occ_i < ctrl_i.busy_on && desc_occ_i >= HoldLimit ##1 busy_i);

  // BUSY WITH ENABLE CLEAR
  c_busy_enable_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      timing_i.locked && !ctrl_i.enable ##1 timing_i.locked && !ctrl_i.enable && busy_i);

  c_enable_set_payload_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !ctrl_i.enable ##1 ctrl_i.enable && busy_i && payload_occ_i == PayloadDepth);

  c_busy_fall_enable_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      timing_i.locked && !ctrl_i.enable ##1 timing_i.locked && !ctrl_i.enable && busy_i
      ##1 !ctrl_i.enable && !busy_i);

  // STROBES
  logic counted;
  logic l1a_locked;

  assign counted = !timing_i.locked || timing_i.bx_start;
  assign l1a_locked = l1a_i && timing_i.locked && timing_i.bx_start;

  c_l1a_next_crossing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l1a_locked ##CyclesPerBx l1a_locked);

  c_ecr_with_l1a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counted && l1a_i && ecr_i);

  // L1A_LAT EDGES
  // A and q are sampled while unlocked, like the L1A unit, and m counts the
  // phase 0 strobes of the lock, so n = m - A >= 0 is m >= A.
  logic        [  L1aLatBits-1:0] latency_q;
  logic        [CrossingBits-1:0] tenth_q;
  logic        [CrossingBits-1:0] crossing_q;
  logic        [CrossingBits-1:0] crossing;
  logic                           edge_l1a_q;
  logic                           started_q;
  logic        [             3:0] edge_q;  // A at 5 + q, 6 + q, D + 5 + q, D + 6 + q
  logic        [CrossingBits-1:0] lat_min;
  int unsigned                    release_next;  // L + 1, with L = 1 for RELEASE_LAT 0

  assign release_next = (release_lat_i == '0) ? 2 : 32'(release_lat_i) + 1;
  assign crossing = crossing_q == '1 ? crossing_q : crossing_q + 1'b1;
  assign lat_min = CrossingBits'(L1aLatMin) + tenth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_q  <= '0;
      tenth_q    <= '0;
      crossing_q <= '0;
      edge_l1a_q <= 1'b0;
      started_q  <= 1'b0;
      edge_q     <= '0;
    end else begin
      if (!timing_i.locked) begin
        latency_q <= ctrl_i.l1a_lat;
        tenth_q <= CrossingBits'(release_next / CyclesPerBx);
        crossing_q <= '0;
      end else if (timing_i.bx_start) begin
        crossing_q <= crossing;
      end
      edge_l1a_q <= l1a_locked;
      if (l1a_locked) begin
        started_q <= crossing >= CrossingBits'(latency_q);
        edge_q <= {
          CrossingBits'(latency_q) == lat_min + CrossingBits'(Xings),
          CrossingBits'(latency_q) == lat_min + CrossingBits'(Xings - 1),
          CrossingBits'(latency_q) == lat_min,
          CrossingBits'(latency_q) == lat_min - 1'b1
        };
      end
    end
  end

  logic edge_decided;

  assign edge_decided = edge_l1a_q && queue_i && started_q;

  c_lat_below_no_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      edge_decided && edge_q[0] && desc_i.flags.no_data);

  c_lat_min_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) edge_decided && edge_q[1] && data_i);

  c_lat_max_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) edge_decided && edge_q[2] && data_i);

  c_lat_above_no_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      edge_decided && edge_q[3] && desc_i.flags.no_data);

  // READY LOW AT EVERY WORD
  // A covergroup, because Verilator gives every pass of a generate loop of
  // cover properties one shared count.
  covergroup cg_ready_low @(posedge clk_i);
    full_word: coverpoint word iff (rst_ni && stalled && !short_fragment) {
      bins at[] = {[0 : FragmentWords - 1]};
    }
    short_word: coverpoint word iff (rst_ni && stalled && short_fragment) {
      bins at[] = {[0 : HeaderOnlyWords - 1]};
    }
  endgroup

  cg_ready_low ready_low = new();

endmodule

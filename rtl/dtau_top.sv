// Top level of the tau, e/gamma, jet and energy sums trigger processor.
module dtau_top
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type axil_req_t = dtau_pkg::dtau_axil_req_t,
    parameter type axil_rsp_t = dtau_pkg::dtau_axil_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       bc0_i,
    input  dtau_link_t link_rx_i  [Cfg.NumLinks],
    input  dtau_link_t exch_rx_i  [NumExchLanes],
    output dtau_link_t link_tx_o  [  NumTxLinks],
    input  axil_req_t  axil_req_i,
    output axil_rsp_t  axil_rsp_o,
    output logic       irq_o,
    input  logic       l1a_i,
    input  logic       ecr_i,
    output dtau_daq_t  daq_tx_o,
    input  logic       daq_ready_i,
    output logic       busy_o
);

  // ---------------------------------------------------------------------------
  // RESET AND TIMING
  // ---------------------------------------------------------------------------

  localparam int unsigned LaneGroups = lane_groups(Cfg);

  logic                                     rst_n;
  logic                [  OrbitLenBits-1:0] orbit_len;
  logic                [ReleaseLatBits-1:0] release_lat;
  logic                                     relock;
  logic                                     commit_valid;
  logic                [     OrbitBits-1:0] commit_orbit;
  dtau_rel_t                                rel;
  dtau_rel_t           [    LaneGroups-1:0] lane_rel;
  logic                [    LaneGroups-1:0] drop_lanes;
  dtau_timing_status_t                      timing_status;
  dtau_lut_status_t                         lut_status;
  logic                [  RegionIdBits-1:0] region_id;
  logic                [  NumExchLanes-1:0] exch_mask;

  dtau_rst_sync #(
      .Cfg(Cfg)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  dtau_timing #(
      .Cfg(Cfg)
  ) u_timing (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .bc0_i          (bc0_i),
      .orbit_len_i    (orbit_len),
      .release_lat_i  (release_lat),
      .relock_i       (relock),
      .commit_valid_i (commit_valid),
      .commit_orbit_i (commit_orbit),
      .lut_init_done_i(lut_status.init_done),
      .region_id_i    (region_id),
      .exch_mask_i    (exch_mask),
      .rel_o          (rel),
      .lane_rel_o     (lane_rel),
      .drop_lanes_o   (drop_lanes),
      .status_o       (timing_status)
  );

  // ---------------------------------------------------------------------------
  // LINK LANES
  // ---------------------------------------------------------------------------

  logic              [             1:0][MaxLinks-1:0] link_mask;
  logic              [Cfg.NumLinks-1:0][        31:0] lane_word;
  logic              [Cfg.NumLinks-1:0]               lane_word_valid;
  logic              [Cfg.NumLinks-1:0][         2:0] lane_word_index;
  logic              [Cfg.NumLinks-1:0]               lane_col_valid;
  logic              [Cfg.NumLinks-1:0]               lane_col_valid_strobe;
  dtau_lane_status_t [Cfg.NumLinks-1:0]               lane_status;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the register block once it drives the test bits.
  dtau_prbs_status_t [Cfg.NumLinks-1:0]               lane_prbs_status;
  logic              [Cfg.NumLinks-1:0]               link_test;
  logic              [Cfg.NumLinks-1:0]               lane_prbs_clear;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : gen_lane
    dtau_link_lane #(
        .Cfg      (Cfg),
        .LaneIndex(link)
    ) u_lane (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .link_i            (link_rx_i[link]),
        .rel_i             (lane_rel[link/LaneGroupLinks]),
        .drop_i            (drop_lanes[link/LaneGroupLinks]),
        .mask_i            ({link_mask[1][link], link_mask[0][link]}),
        .test_i            (link_test[link]),
        .prbs_clear_i      (lane_prbs_clear[link]),
        .word_o            (lane_word[link]),
        .word_valid_o      (lane_word_valid[link]),
        .word_index_o      (lane_word_index[link]),
        .col_valid_o       (lane_col_valid[link]),
        .col_valid_strobe_o(lane_col_valid_strobe[link]),
        .status_o          (lane_status[link]),
        .prbs_status_o     (lane_prbs_status[link])
    );
  end

  // ---------------------------------------------------------------------------
  // SPY AND PLAYBACK
  // ---------------------------------------------------------------------------

  logic          [Cfg.NumLinks-1:0][31:0] grid_word;
  logic          [Cfg.NumLinks-1:0]       grid_col_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Without the spy the tie-off looks only at valid.
  dtau_win_req_t                          spy_win_req;
  // verilator lint_on UNUSEDSIGNAL
  dtau_win_rsp_t                          spy_win_rsp;
  logic                                   playback;

  if (Cfg.HasSpy) begin : gen_spy
    dtau_spy #(
        .Cfg(Cfg)
    ) u_spy (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .rel_i             (rel),
        .word_i            (lane_word),
        .word_valid_i      (lane_word_valid[0]),
        .word_index_i      (lane_word_index[0]),
        .col_valid_i       (lane_col_valid),
        .col_valid_strobe_i(lane_col_valid_strobe[0]),
        .word_o            (grid_word),
        .col_valid_o       (grid_col_valid),
        .playback_o        (playback),
        .win_req_i         (spy_win_req),
        .win_rsp_o         (spy_win_rsp)
    );
  end else begin : gen_no_spy
    assign grid_word      = lane_word;
    assign grid_col_valid = lane_col_valid;
    assign playback       = 1'b0;
    assign spy_win_rsp    = '{done: spy_win_req.valid, error: 1'b1, rdata: '0};
  end

  // ---------------------------------------------------------------------------
  // GRID, PILE-UP AND ROW PIPELINE
  // ---------------------------------------------------------------------------

  localparam int unsigned PuEventBits = $clog2(Cfg.GridCols / 2 + 3);

  logic          [             1:0][     ThrBits-1:0]                 seed_thr;
  logic          [             1:0][     ThrBits-1:0]                 eg_thr;
  logic          [             1:0][     ThrBits-1:0]                 jet_thr;
  logic          [             1:0][     ThrBits-1:0]                 ntt_thr;
  logic          [             1:0][     ThrBits-1:0]                 sum_thr;
  logic          [             1:0][   HtThrBits-1:0]                 ht_thr;
  dtau_coef_t    [             1:0][ MaxCoreRows-1:0]                 sum_coef;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] grid_et;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0]                 grid_valid;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0][   HoeBits-1:0] grid_hoe;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0]                 grid_fg;
  logic                                                               grid_xing_valid;
  dtau_xing_t                                                         grid_xing;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] pu_et;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] pu_raw_et;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0]                 pu_valid;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0][   HoeBits-1:0] pu_hoe;
  logic          [Cfg.GridRows-1:0][Cfg.GridCols-1:0]                 pu_fg;
  logic                                                               pu_xing_valid;
  dtau_xing_t                                                         pu_xing;
  dtau_win_req_t                                                      pu_win_req;
  dtau_win_rsp_t                                                      pu_win_rsp;
  logic                                                               pu_init_done;
  logic          [ PuEventBits-1:0]                                   pu_sec_count;
  logic          [ PuEventBits-1:0]                                   pu_ded_count;
  logic                                                               pu_cap_valid;
  logic                                                               pu_cap_bank;
  logic          [            10:0]                                   pu_cap_addr;
  logic                                                               row_valid;
  logic          [             2:0]                                   row_index;
  dtau_cluster_t [ Cfg.RowKeep-1:0]                                   row_clus;
  dtau_xing_t                                                         row_xing;

  // Every lane releases in lockstep, so lane 0 gives the word strobes
  dtau_grid #(
      .Cfg(Cfg)
  ) u_grid (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .rel_i             (rel),
      .word_i            (grid_word),
      .word_valid_i      (lane_word_valid[0]),
      .word_index_i      (lane_word_index[0]),
      .col_valid_i       (grid_col_valid),
      .col_valid_strobe_i(lane_col_valid_strobe[0]),
      .playback_i        (playback),
      .ntt_thr_i         (ntt_thr),
      .et_o              (grid_et),
      .valid_o           (grid_valid),
      .hoe_o             (grid_hoe),
      .fg_o              (grid_fg),
      .xing_valid_o      (grid_xing_valid),
      .xing_o            (grid_xing)
  );

  dtau_pileup #(
      .Cfg(Cfg)
  ) u_pileup (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .active_bank_i(timing_status.active_bank),
      .et_i         (grid_et),
      .valid_i      (grid_valid),
      .hoe_i        (grid_hoe),
      .fg_i         (grid_fg),
      .xing_valid_i (grid_xing_valid),
      .xing_i       (grid_xing),
      .et_o         (pu_et),
      .raw_et_o     (pu_raw_et),
      .valid_o      (pu_valid),
      .hoe_o        (pu_hoe),
      .fg_o         (pu_fg),
      .xing_valid_o (pu_xing_valid),
      .xing_o       (pu_xing),
      .win_req_i    (pu_win_req),
      .win_rsp_o    (pu_win_rsp),
      .init_done_o  (pu_init_done),
      .sec_count_o  (pu_sec_count),
      .ded_count_o  (pu_ded_count),
      .cap_valid_o  (pu_cap_valid),
      .cap_bank_o   (pu_cap_bank),
      .cap_addr_o   (pu_cap_addr)
  );

  dtau_row_pipe #(
      .Cfg(Cfg)
  ) u_row_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .et_i        (pu_et),
      .valid_i     (pu_valid),
      .hoe_i       (pu_hoe),
      .fg_i        (pu_fg),
      .xing_valid_i(pu_xing_valid),
      .xing_i      (pu_xing),
      .seed_thr_i  (seed_thr),
      .eg_thr_i    (eg_thr),
      .row_valid_o (row_valid),
      .row_index_o (row_index),
      .clus_o      (row_clus),
      .xing_o      (row_xing)
  );

  // ---------------------------------------------------------------------------
  // JETS
  // ---------------------------------------------------------------------------

  localparam int unsigned JetSlots = jet_slots(Cfg);
  localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2);

  logic                      jet_row_valid;
  logic       [         2:0] jet_row_index;
  dtau_jet_t  [JetSlots-1:0] jet_row;
  dtau_xing_t                jet_xing;

  dtau_jet_finder #(
      .Cfg(Cfg)
  ) u_jet_finder (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .raw_et_i    (pu_raw_et),
      .et_i        (pu_et),
      .valid_i     (pu_valid),
      .xing_valid_i(pu_xing_valid),
      .xing_i      (pu_xing),
      .jet_thr_i   (jet_thr),
      .row_valid_o (jet_row_valid),
      .row_index_o (jet_row_index),
      .jets_o      (jet_row),
      .xing_o      (jet_xing)
  );

  // ---------------------------------------------------------------------------
  // CANDIDATE PATH
  // ---------------------------------------------------------------------------

  dtau_win_req_t                                        cal_win_req;
  dtau_win_rsp_t                                        cal_win_rsp;
  dtau_win_req_t                                        iso_win_req;
  dtau_win_rsp_t                                        iso_win_rsp;
  dtau_win_req_t                                        eg_shape_win_req;
  dtau_win_rsp_t                                        eg_shape_win_rsp;
  dtau_win_req_t                                        eg_hoe_win_req;
  dtau_win_rsp_t                                        eg_hoe_win_rsp;
  dtau_drop_t                                           drop;
  dtau_drop_t                                           eg_drop;
  dtau_link_t                                           cand_tx          [4];
  dtau_link_t                                           jet_tx           [2];
  dtau_win_req_t                                        jet_win_req;
  dtau_win_rsp_t                                        jet_win_rsp;
  dtau_drop_t                                           jet_drop;
  dtau_cand_pkg::dtau_lut_report_t                      jet_lut;
  logic                                                 jet_valid;
  logic                            [PairBits-1:0]       jet_index;
  logic                            [         1:0][31:0] jet_word;
  logic                                                 jet_start;
  dtau_xing_t                                           jet_start_xing;
  logic                            [         4:0]       jet_overflow;
  dtau_cand_pkg::dtau_lut_events_t                      jet_events;
  logic                                                 tau_start;
  dtau_xing_t                                           tau_start_xing;
  logic                            [         4:0]       tau_overflow;
  logic                                                 tau_valid;
  logic                            [PairBits-1:0]       tau_index;
  logic                            [         1:0][31:0] tau_word;

  dtau_cand_path #(
      .Cfg(Cfg)
  ) u_cand_path (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .active_bank_i     (timing_status.active_bank),
      .row_valid_i       (row_valid),
      .row_index_i       (row_index),
      .clus_i            (row_clus),
      .xing_i            (row_xing),
      .cal_win_req_i     (cal_win_req),
      .cal_win_rsp_o     (cal_win_rsp),
      .iso_win_req_i     (iso_win_req),
      .iso_win_rsp_o     (iso_win_rsp),
      .eg_shape_win_req_i(eg_shape_win_req),
      .eg_shape_win_rsp_o(eg_shape_win_rsp),
      .eg_hoe_win_req_i  (eg_hoe_win_req),
      .eg_hoe_win_rsp_o  (eg_hoe_win_rsp),
      .pu_init_done_i    (pu_init_done),
      .pu_sec_count_i    (pu_sec_count),
      .pu_ded_count_i    (pu_ded_count),
      .pu_cap_valid_i    (pu_cap_valid),
      .pu_cap_bank_i     (pu_cap_bank),
      .pu_cap_addr_i     (pu_cap_addr),
      .jet_lut_i         (jet_lut),
      .tx_next_o         (cand_tx),
      .lut_status_o      (lut_status),
      .drop_o            (drop),
      .eg_drop_o         (eg_drop),
      .frame_start_o     (tau_start),
      .frame_xing_o      (tau_start_xing),
      .sort_overflow_o   (tau_overflow),
      .tau_valid_o       (tau_valid),
      .tau_index_o       (tau_index),
      .tau_word_o        (tau_word)
  );

  dtau_jet_path #(
      .Cfg(Cfg)
  ) u_jet_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .active_bank_i  (timing_status.active_bank),
      .row_valid_i    (jet_row_valid),
      .row_index_i    (jet_row_index),
      .jets_i         (jet_row),
      .xing_i         (jet_xing),
      .win_req_i      (jet_win_req),
      .win_rsp_o      (jet_win_rsp),
      .tx_next_o      (jet_tx),
      .lut_report_o   (jet_lut),
      .drop_o         (jet_drop),
      .jet_valid_o    (jet_valid),
      .jet_index_o    (jet_index),
      .jet_word_o     (jet_word),
      .frame_start_o  (jet_start),
      .frame_xing_o   (jet_start_xing),
      .sort_overflow_o(jet_overflow),
      .jet_events_o   (jet_events)
  );

  // Next words of the framers, and what the output stage makes of them
  dtau_link_t                  tx_next       [NumTxLinks];
  dtau_link_t                  link_tap      [NumTxLinks];
  logic       [NumTxLinks-1:0] link_replaced;
  logic       [NumTxLinks-1:0] out_test;
  logic       [NumTxLinks-1:0] out_inject;

  // Tau on links 0 and 1, e/gamma on 2 and 3, jets on 4 and 5
  for (genvar link = 0; link < 4; link++) begin : gen_cand_tx
    assign tx_next[link] = cand_tx[link];
  end

  assign tx_next[4] = jet_tx[0];
  assign tx_next[5] = jet_tx[1];

  // ---------------------------------------------------------------------------
  // ENERGY SUMS
  // ---------------------------------------------------------------------------

  dtau_energy_sums #(
      .Cfg(Cfg)
  ) u_energy_sums (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .et_i          (pu_et),
      .xing_valid_i  (pu_xing_valid),
      .xing_i        (pu_xing),
      .sum_thr_i     (sum_thr),
      .ht_thr_i      (ht_thr),
      .coef_i        (sum_coef),
      .jet_valid_i   (jet_valid),
      .jet_index_i   (jet_index),
      .jet_word_i    (jet_word),
      .jet_start_i   (jet_start),
      .jet_xing_i    (jet_start_xing),
      .jet_overflow_i(jet_overflow),
      .jet_events_i  (jet_events),
      .tx_next_o     (tx_next[SumsLink])
  );

  // ---------------------------------------------------------------------------
  // DI-TAU EXCHANGE
  // ---------------------------------------------------------------------------

  logic              [             1:0][RegionIdBits-1:0] exch_id;
  dtau_pair_rule_t   [             1:0]                   ditau_rule;
  dtau_exch_status_t [NumExchLanes-1:0]                   exch_status;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the register block once it drives the test bits.
  dtau_prbs_status_t [NumExchLanes-1:0]                   exch_prbs_status;
  logic              [NumExchLanes-1:0]                   exch_test;
  logic              [NumExchLanes-1:0]                   exch_prbs_clear;
  // verilator lint_on UNUSEDSIGNAL

  // The exchange lanes relock with the input lanes of group 0
  dtau_exchange #(
      .Cfg(Cfg)
  ) u_exchange (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .exch_rx_i      (exch_rx_i),
      .drop_i         (drop_lanes[0]),
      .test_i         (exch_test),
      .prbs_clear_i   (exch_prbs_clear),
      .frame_start_i  (tau_start),
      .frame_xing_i   (tau_start_xing),
      .sort_overflow_i(tau_overflow),
      .tau_valid_i    (tau_valid),
      .tau_index_i    (tau_index),
      .tau_word_i     (tau_word),
      .exch_id_i      (exch_id),
      .rule_i         (ditau_rule),
      .status_o       (exch_status),
      .prbs_status_o  (exch_prbs_status),
      .tx_next_o      (tx_next[DitauLink])
  );

  // ---------------------------------------------------------------------------
  // OUTPUT LINKS
  // ---------------------------------------------------------------------------

  for (genvar link = 0; link < NumTxLinks; link++) begin : gen_out_stage
    dtau_out_stage u_out_stage (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .frame_i   (tx_next[link]),
        .test_i    (out_test[link]),
        .inject_i  (out_inject[link]),
        .link_o    (link_tx_o[link]),
        .tap_o     (link_tap[link]),
        .replaced_o(link_replaced[link])
    );
  end

  // ---------------------------------------------------------------------------
  // READOUT
  // ---------------------------------------------------------------------------

  dtau_readout_ctrl_t                      readout_ctrl;
  logic                                    readout_marks_clear;
  dtau_readout_status_t                    readout_status;
  dtau_link_t           [ReadoutLinks-1:0] readout_links;

  // The readout records the framer words from the taps, in their pin cycles
  for (genvar link = 0; link < ReadoutLinks; link++) begin : gen_readout_link
    assign readout_links[link] = link_tap[link];
  end

  dtau_readout #(
      .Cfg(Cfg)
  ) u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .l1a_i        (l1a_i),
      .ecr_i        (ecr_i),
      .timing_i     (timing_status),
      .rel_i        (rel),
      .orbit_len_i  (orbit_len),
      .release_lat_i(release_lat),
      .ctrl_i       (readout_ctrl),
      .region_id_i  (region_id),
      .link_tx_i    (readout_links),
      .replaced_i   (link_replaced),
      .marks_clear_i(readout_marks_clear),
      .daq_tx_o     (daq_tx_o),
      .daq_ready_i  (daq_ready_i),
      .busy_o       (busy_o),
      .status_o     (readout_status)
  );

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------

  dtau_csr #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_csr (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .axil_req_i           (axil_req_i),
      .axil_rsp_o           (axil_rsp_o),
      .orbit_len_o          (orbit_len),
      .release_lat_o        (release_lat),
      .relock_o             (relock),
      .commit_valid_o       (commit_valid),
      .commit_orbit_o       (commit_orbit),
      .timing_status_i      (timing_status),
      .seed_thr_o           (seed_thr),
      .eg_thr_o             (eg_thr),
      .jet_thr_o            (jet_thr),
      .ntt_thr_o            (ntt_thr),
      .sum_thr_o            (sum_thr),
      .ht_thr_o             (ht_thr),
      .sum_coef_o           (sum_coef),
      .link_mask_o          (link_mask),
      .region_id_o          (region_id),
      .exch_id_o            (exch_id),
      .exch_mask_o          (exch_mask),
      .ditau_rule_o         (ditau_rule),
      .exch_status_i        (exch_status),
      .lane_status_i        (lane_status),
      .cal_win_req_o        (cal_win_req),
      .cal_win_rsp_i        (cal_win_rsp),
      .iso_win_req_o        (iso_win_req),
      .iso_win_rsp_i        (iso_win_rsp),
      .eg_shape_win_req_o   (eg_shape_win_req),
      .eg_shape_win_rsp_i   (eg_shape_win_rsp),
      .eg_hoe_win_req_o     (eg_hoe_win_req),
      .eg_hoe_win_rsp_i     (eg_hoe_win_rsp),
      .jet_win_req_o        (jet_win_req),
      .jet_win_rsp_i        (jet_win_rsp),
      .pu_win_req_o         (pu_win_req),
      .pu_win_rsp_i         (pu_win_rsp),
      .spy_win_req_o        (spy_win_req),
      .spy_win_rsp_i        (spy_win_rsp),
      .lut_status_i         (lut_status),
      .drop_i               (drop),
      .eg_drop_i            (eg_drop),
      .jet_drop_i           (jet_drop),
      .readout_ctrl_o       (readout_ctrl),
      .readout_marks_clear_o(readout_marks_clear),
      .readout_status_i     (readout_status),
      .link_test_o          (link_test),
      .exch_test_o          (exch_test),
      .out_test_o           (out_test),
      .out_inject_o         (out_inject),
      .prbs_clear_o         (lane_prbs_clear),
      .exch_prbs_clear_o    (exch_prbs_clear),
      .prbs_status_i        (lane_prbs_status),
      .exch_prbs_status_i   (exch_prbs_status),
      .irq_o                (irq_o)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  for (genvar link = 1; link < Cfg.NumLinks; link++) begin : gen_lockstep
    lanes_in_lockstep :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      lane_word_valid[link] == lane_word_valid[0] &&
      lane_word_index[link] == lane_word_index[0] &&
      lane_col_valid_strobe[link] == lane_col_valid_strobe[0]);
  end

  jet_frames_with_the_others :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    link_tap[4].valid == link_tap[0].valid && link_tap[4].sof == link_tap[0].sof &&
    link_tap[5].valid == link_tap[0].valid && link_tap[5].sof == link_tap[0].sof);

  logic tau_sof;
  logic sums_sof;

  assign tau_sof  = link_tap[0].sof;
  assign sums_sof = link_tap[SumsLink].sof;

  sums_frame_after_the_others :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    tau_sof |-> ##(SumsOffset - OutputOffset) sums_sof);

  sums_frame_only_after_the_others :
  assert property (@(posedge clk_i) disable iff (!rst_n) sums_sof |-> $past(
      tau_sof, SumsOffset - OutputOffset
  ));

  logic tau_tx_valid;
  logic ditau_sof;
  logic ditau_valid;

  assign tau_tx_valid = link_tap[0].valid;
  assign ditau_sof    = link_tap[DitauLink].sof;
  assign ditau_valid  = link_tap[DitauLink].valid;

  ditau_frame_after_the_others :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    tau_sof |-> ##(DitauOffset - OutputOffset) ditau_sof && ditau_valid);

  ditau_frame_only_after_the_others :
  assert property (@(posedge clk_i) disable iff (!rst_n) ditau_sof |-> $past(
      tau_sof, DitauOffset - OutputOffset
  ));

  ditau_valid_follows_the_others :
  assert property (@(posedge clk_i) disable iff (!rst_n) ditau_valid |-> $past(
      tau_tx_valid, DitauOffset - OutputOffset
  ));

  // verilator lint_on SYNCASYNCNET

endmodule

// Tau and e/gamma candidate paths from the row pipeline to the output links.
module dtau_cand_path #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    localparam int unsigned PuEventBits = $clog2(Cfg.GridCols / 2 + 3),
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    active_bank_i,
    input  logic                                                    row_valid_i,
    input  logic                            [            2:0]       row_index_i,
    input  dtau_pkg::dtau_cluster_t         [Cfg.RowKeep-1:0]       clus_i,
    input  dtau_pkg::dtau_xing_t                                    xing_i,
    input  win_req_t                                                cal_win_req_i,
    output win_rsp_t                                                cal_win_rsp_o,
    input  win_req_t                                                iso_win_req_i,
    output win_rsp_t                                                iso_win_rsp_o,
    input  win_req_t                                                eg_shape_win_req_i,
    output win_rsp_t                                                eg_shape_win_rsp_o,
    input  win_req_t                                                eg_hoe_win_req_i,
    output win_rsp_t                                                eg_hoe_win_rsp_o,
    input  logic                                                    pu_init_done_i,
    input  logic                            [PuEventBits-1:0]       pu_sec_count_i,
    input  logic                            [PuEventBits-1:0]       pu_ded_count_i,
    input  logic                                                    pu_cap_valid_i,
    input  logic                                                    pu_cap_bank_i,
    input  logic                            [           10:0]       pu_cap_addr_i,
    input  dtau_cand_pkg::dtau_lut_report_t                         jet_lut_i,
    output dtau_pkg::dtau_link_t                                    tx_next_o         [4],
    output dtau_pkg::dtau_lut_status_t                              lut_status_o,
    output dtau_pkg::dtau_drop_t                                    drop_o,
    output dtau_pkg::dtau_drop_t                                    eg_drop_o,
    output logic                                                    frame_start_o,
    output dtau_pkg::dtau_xing_t                                    frame_xing_o,
    output logic                            [            4:0]       sort_overflow_o,
    output logic                                                    tau_valid_o,
    output logic                            [   PairBits-1:0]       tau_index_o,
    output logic                            [            1:0][31:0] tau_word_o
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned Keep = Cfg.RowKeep;
  localparam int unsigned NumOut = Cfg.NumOut;
  localparam int unsigned CalAddrBits = cal_addr_bits(Cfg);
  localparam int unsigned IsoAddrBits = iso_addr_bits(Cfg);
  localparam int unsigned IsoDataBits = 2 * IsoThrBits;
  localparam int unsigned CalEventBits = $clog2(3 * Keep + 1);
  localparam int unsigned IsoEventBits = $clog2(3 * 2 + 1);
  localparam int unsigned CalReplicaBits = (Keep > 1) ? $clog2(Keep) : 1;
  localparam int unsigned ShapeAddrBits = eg_shape_addr_bits(Cfg);
  localparam int unsigned HoeAddrBits = eg_hoe_addr_bits(Cfg);
  localparam int unsigned EgEventBits = $clog2(3 * 2 + 1);
  localparam int unsigned CalibDelay = 4;  // row in to calibrated row out
  localparam int unsigned EventSumBits = 8;  // events of all six LUTs in one cycle

  localparam int unsigned RowToWord0 = OutputOffset - RowOut;

  // CALIBRATION
  logic       [          Keep-1:0]                    cal_lookup_valid;
  logic       [          Keep-1:0]                    cal_lookup_bank;
  logic       [          Keep-1:0][  CalAddrBits-1:0] cal_lookup_addr;
  logic       [          Keep-1:0]                    cal_lookup_cand;
  logic       [               1:0]                    cal_lookup_next;
  logic       [          Keep-1:0]                    cal_result_valid;
  logic       [          Keep-1:0][CalFactorBits-1:0] cal_lookup_data;
  logic       [          Keep-1:0]                    cal_lookup_sec;
  logic       [          Keep-1:0]                    cal_lookup_ded;
  logic                                               cal_init_done;
  logic       [  CalEventBits-1:0]                    cal_sec_count;
  logic       [  CalEventBits-1:0]                    cal_ded_count;
  logic                                               cal_cap_valid;
  logic                                               cal_cap_bank;
  logic       [CalReplicaBits-1:0]                    cal_cap_replica;
  logic       [   CalAddrBits-1:0]                    cal_cap_addr;

  logic                                               calib_valid;
  logic       [               2:0]                    calib_index;
  dtau_cand_t [          Keep-1:0]                    calib_cand;
  dtau_xing_t                                         calib_xing;
  logic                                               calib_sec;
  logic                                               calib_ded;

  dtau_calib #(
      .Cfg(Cfg)
  ) u_calib (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .row_valid_i   (row_valid_i),
      .row_index_i   (row_index_i),
      .clus_i        (clus_i),
      .xing_i        (xing_i),
      .lookup_valid_o(cal_lookup_valid),
      .lookup_bank_o (cal_lookup_bank),
      .lookup_addr_o (cal_lookup_addr),
      .lookup_cand_o (cal_lookup_cand),
      .lookup_next_o (cal_lookup_next),
      .lookup_data_i (cal_lookup_data),
      .lookup_sec_i  (cal_lookup_sec),
      .lookup_ded_i  (cal_lookup_ded),
      .row_valid_o   (calib_valid),
      .row_index_o   (calib_index),
      .cand_o        (calib_cand),
      .xing_o        (calib_xing),
      .cal_sec_o     (calib_sec),
      .cal_ded_o     (calib_ded)
  );

  dtau_lut #(
      .Cfg      (Cfg),
      .win_req_t(win_req_t),
      .win_rsp_t(win_rsp_t),
      .Words    (1 << CalAddrBits),
      .Width    (CalFactorBits),
      .Ports    (Keep),
      .Default  (CalFactorBits'(CalDefault))
  ) u_cal_lut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_bank_i (active_bank_i),
      .lookup_valid_i(cal_lookup_valid),
      .lookup_bank_i (cal_lookup_bank),
      .lookup_addr_i (cal_lookup_addr),
      .lookup_cand_i (cal_lookup_cand),
      .lookup_next_i (cal_lookup_next),
      .lookup_valid_o(cal_result_valid),
      .lookup_data_o (cal_lookup_data),
      .lookup_sec_o  (cal_lookup_sec),
      .lookup_ded_o  (cal_lookup_ded),
      .win_req_i     (cal_win_req_i),
      .win_rsp_o     (cal_win_rsp_o),
      .init_done_o   (cal_init_done),
      .sec_count_o   (cal_sec_count),
      .ded_count_o   (cal_ded_count),
      .cap_valid_o   (cal_cap_valid),
      .cap_bank_o    (cal_cap_bank),
      .cap_replica_o (cal_cap_replica),
      .cap_addr_o    (cal_cap_addr)
  );

  // SORT
  logic                    sorted_valid;
  dtau_cand_t [NumOut-1:0] sorted;
  logic       [       4:0] sort_overflow;
  dtau_xing_t              sorted_xing;
  logic                    sorted_cal_sec;
  logic                    sorted_cal_ded;

  dtau_sorter #(
      .Cfg   (Cfg),
      .cand_t(dtau_cand_t),
      .side_t(logic [1:0])
  ) u_sorter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_valid_i    (calib_valid),
      .row_index_i    (calib_index),
      .cand_i         (calib_cand),
      .xing_i         (calib_xing),
      .side_i         ({calib_sec, calib_ded}),
      .sorted_valid_o (sorted_valid),
      .sorted_o       (sorted),
      .sort_overflow_o(sort_overflow),
      .xing_o         (sorted_xing),
      .side_o         ({sorted_cal_sec, sorted_cal_ded})
  );

  assign drop_o = '{
          valid: sorted_valid,
          presort: sorted_xing.presort_overflow,
          sort: sort_overflow
      };

  // ISOLATION DECISION
  logic [             1:0]                  iso_lookup_valid;
  logic [             1:0]                  iso_lookup_bank;
  logic [             1:0][IsoAddrBits-1:0] iso_lookup_addr;
  logic [             1:0]                  iso_lookup_cand;
  logic [             1:0]                  iso_lookup_next;
  logic [             1:0]                  iso_result_valid;
  logic [             1:0][IsoDataBits-1:0] iso_lookup_data;
  logic [             1:0]                  iso_lookup_sec;
  logic [             1:0]                  iso_lookup_ded;
  logic                                     iso_init_done;
  logic [IsoEventBits-1:0]                  iso_sec_count;
  logic [IsoEventBits-1:0]                  iso_ded_count;
  logic                                     iso_cap_valid;
  logic                                     iso_cap_bank;
  logic                                     iso_cap_replica;
  logic [ IsoAddrBits-1:0]                  iso_cap_addr;

  logic                                     cand_valid;
  logic [    PairBits-1:0]                  cand_index;
  logic [             1:0][           31:0] cand_word;
  logic                                     iso_sec;
  logic                                     iso_ded;

  dtau_iso_decision #(
      .Cfg(Cfg)
  ) u_iso_decision (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sorted_valid_i(sorted_valid),
      .sorted_i      (sorted),
      .xing_i        (sorted_xing),
      .lookup_valid_o(iso_lookup_valid),
      .lookup_bank_o (iso_lookup_bank),
      .lookup_addr_o (iso_lookup_addr),
      .lookup_cand_o (iso_lookup_cand),
      .lookup_next_o (iso_lookup_next),
      .lookup_data_i (iso_lookup_data),
      .lookup_sec_i  (iso_lookup_sec),
      .lookup_ded_i  (iso_lookup_ded),
      .cand_valid_o  (cand_valid),
      .cand_index_o  (cand_index),
      .cand_word_o   (cand_word),
      .iso_sec_o     (iso_sec),
      .iso_ded_o     (iso_ded)
  );

  dtau_lut #(
      .Cfg      (Cfg),
      .win_req_t(win_req_t),
      .win_rsp_t(win_rsp_t),
      .Words    (1 << IsoAddrBits),
      .Width    (IsoDataBits),
      .Ports    (2),
      .Default  ('0)
  ) u_iso_lut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_bank_i (active_bank_i),
      .lookup_valid_i(iso_lookup_valid),
      .lookup_bank_i (iso_lookup_bank),
      .lookup_addr_i (iso_lookup_addr),
      .lookup_cand_i (iso_lookup_cand),
      .lookup_next_i (iso_lookup_next),
      .lookup_valid_o(iso_result_valid),
      .lookup_data_o (iso_lookup_data),
      .lookup_sec_o  (iso_lookup_sec),
      .lookup_ded_o  (iso_lookup_ded),
      .win_req_i     (iso_win_req_i),
      .win_rsp_o     (iso_win_rsp_o),
      .init_done_o   (iso_init_done),
      .sec_count_o   (iso_sec_count),
      .ded_count_o   (iso_ded_count),
      .cap_valid_o   (iso_cap_valid),
      .cap_bank_o    (iso_cap_bank),
      .cap_replica_o (iso_cap_replica),
      .cap_addr_o    (iso_cap_addr)
  );

  // E/GAMMA CANDIDATES
  // The kept seeds wait as long as calibration takes, so both sorters see
  // the same rows in the same cycles and their lists meet the framers
  // together.
  dtau_eg_cand_t [      Keep-1:0]           eg_row;
  dtau_eg_cand_t [CalibDelay-1:0][Keep-1:0] eg_delay_q;

  always_comb begin
    for (int slot = 0; slot < Keep; slot++) eg_row[slot] = eg_cand_of(clus_i[slot]);
  end

  always_ff @(posedge clk_i) begin
    eg_delay_q <= {eg_delay_q[CalibDelay-2:0], eg_row};
  end

  // E/GAMMA SORT
  logic                       eg_sorted_valid;
  dtau_eg_cand_t [NumOut-1:0] eg_sorted;
  logic          [       4:0] eg_sort_overflow;
  dtau_xing_t                 eg_sorted_xing;
  // The e/gamma list carries no flags of its own beside the crossing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       eg_side;
  /* verilator lint_on UNUSEDSIGNAL */

  dtau_sorter #(
      .Cfg   (Cfg),
      .cand_t(dtau_eg_cand_t),
      .side_t(logic)
  ) u_eg_sorter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_valid_i    (calib_valid),
      .row_index_i    (calib_index),
      .cand_i         (eg_delay_q[CalibDelay-1]),
      .xing_i         (calib_xing),
      .side_i         (1'b0),
      .sorted_valid_o (eg_sorted_valid),
      .sorted_o       (eg_sorted),
      .sort_overflow_o(eg_sort_overflow),
      .xing_o         (eg_sorted_xing),
      .side_o         (eg_side)
  );

  assign eg_drop_o = '{
          valid: eg_sorted_valid,
          presort: eg_sorted_xing.presort_overflow,
          sort: eg_sort_overflow
      };

  // E/GAMMA DECISIONS
  logic [              1:0]                      eg_lookup_valid;
  logic [              1:0]                      eg_lookup_bank;
  logic [              1:0]                      eg_lookup_cand;
  logic [              1:0]                      eg_lookup_next;
  logic [              1:0][  ShapeAddrBits-1:0] shape_lookup_addr;
  logic [              1:0]                      shape_result_valid;
  logic [              1:0][EgShapeWordBits-1:0] shape_lookup_data;
  logic [              1:0]                      shape_lookup_sec;
  logic [              1:0]                      shape_lookup_ded;
  logic [              1:0][    HoeAddrBits-1:0] hoe_lookup_addr;
  logic [              1:0]                      hoe_result_valid;
  logic [              1:0][  EgHoeWordBits-1:0] hoe_lookup_data;
  logic [              1:0]                      hoe_lookup_sec;
  logic [              1:0]                      hoe_lookup_ded;
  logic                                          shape_init_done;
  logic [  EgEventBits-1:0]                      shape_sec_count;
  logic [  EgEventBits-1:0]                      shape_ded_count;
  logic                                          shape_cap_valid;
  logic                                          shape_cap_bank;
  logic                                          shape_cap_replica;
  logic [ShapeAddrBits-1:0]                      shape_cap_addr;
  logic                                          hoe_init_done;
  logic [  EgEventBits-1:0]                      hoe_sec_count;
  logic [  EgEventBits-1:0]                      hoe_ded_count;
  logic                                          hoe_cap_valid;
  logic                                          hoe_cap_bank;
  logic                                          hoe_cap_replica;
  logic [  HoeAddrBits-1:0]                      hoe_cap_addr;

  logic                                          eg_cand_valid;
  logic [     PairBits-1:0]                      eg_cand_index;
  logic [              1:0][               31:0] eg_cand_word;
  logic                                          shape_sec;
  logic                                          shape_ded;
  logic                                          hoe_sec;
  logic                                          hoe_ded;

  dtau_eg_decision #(
      .Cfg(Cfg)
  ) u_eg_decision (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sorted_valid_i(eg_sorted_valid),
      .sorted_i      (eg_sorted),
      .xing_i        (eg_sorted_xing),
      .lookup_valid_o(eg_lookup_valid),
      .lookup_bank_o (eg_lookup_bank),
      .lookup_cand_o (eg_lookup_cand),
      .lookup_next_o (eg_lookup_next),
      .shape_addr_o  (shape_lookup_addr),
      .shape_data_i  (shape_lookup_data),
      .shape_sec_i   (shape_lookup_sec),
      .shape_ded_i   (shape_lookup_ded),
      .hoe_addr_o    (hoe_lookup_addr),
      .hoe_data_i    (hoe_lookup_data),
      .hoe_sec_i     (hoe_lookup_sec),
      .hoe_ded_i     (hoe_lookup_ded),
      .cand_valid_o  (eg_cand_valid),
      .cand_index_o  (eg_cand_index),
      .cand_word_o   (eg_cand_word),
      .shape_sec_o   (shape_sec),
      .shape_ded_o   (shape_ded),
      .hoe_sec_o     (hoe_sec),
      .hoe_ded_o     (hoe_ded)
  );

  dtau_lut #(
      .Cfg      (Cfg),
      .win_req_t(win_req_t),
      .win_rsp_t(win_rsp_t),
      .Words    (1 << ShapeAddrBits),
      .Width    (EgShapeWordBits),
      .Ports    (2),
      .Default  ('0)
  ) u_eg_shape_lut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_bank_i (active_bank_i),
      .lookup_valid_i(eg_lookup_valid),
      .lookup_bank_i (eg_lookup_bank),
      .lookup_addr_i (shape_lookup_addr),
      .lookup_cand_i (eg_lookup_cand),
      .lookup_next_i (eg_lookup_next),
      .lookup_valid_o(shape_result_valid),
      .lookup_data_o (shape_lookup_data),
      .lookup_sec_o  (shape_lookup_sec),
      .lookup_ded_o  (shape_lookup_ded),
      .win_req_i     (eg_shape_win_req_i),
      .win_rsp_o     (eg_shape_win_rsp_o),
      .init_done_o   (shape_init_done),
      .sec_count_o   (shape_sec_count),
      .ded_count_o   (shape_ded_count),
      .cap_valid_o   (shape_cap_valid),
      .cap_bank_o    (shape_cap_bank),
      .cap_replica_o (shape_cap_replica),
      .cap_addr_o    (shape_cap_addr)
  );

  dtau_lut #(
      .Cfg      (Cfg),
      .win_req_t(win_req_t),
      .win_rsp_t(win_rsp_t),
      .Words    (1 << HoeAddrBits),
      .Width    (EgHoeWordBits),
      .Ports    (2),
      .Default  ('0)
  ) u_eg_hoe_lut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_bank_i (active_bank_i),
      .lookup_valid_i(eg_lookup_valid),
      .lookup_bank_i (eg_lookup_bank),
      .lookup_addr_i (hoe_lookup_addr),
      .lookup_cand_i (eg_lookup_cand),
      .lookup_next_i (eg_lookup_next),
      .lookup_valid_o(hoe_result_valid),
      .lookup_data_o (hoe_lookup_data),
      .lookup_sec_o  (hoe_lookup_sec),
      .lookup_ded_o  (hoe_lookup_ded),
      .win_req_i     (eg_hoe_win_req_i),
      .win_rsp_o     (eg_hoe_win_rsp_o),
      .init_done_o   (hoe_init_done),
      .sec_count_o   (hoe_sec_count),
      .ded_count_o   (hoe_ded_count),
      .cap_valid_o   (hoe_cap_valid),
      .cap_bank_o    (hoe_cap_bank),
      .cap_replica_o (hoe_cap_replica),
      .cap_addr_o    (hoe_cap_addr)
  );

  // OUTPUT FRAMES
  dtau_lut_events_t start_events;
  dtau_lut_events_t late_events;

  always_comb begin
    start_events         = '0;
    start_events.cal_sec = sorted_cal_sec;
    start_events.cal_ded = sorted_cal_ded;
    start_events.pu_sec  = sorted_xing.pu_sec;
    start_events.pu_ded  = sorted_xing.pu_ded;
    late_events          = '0;
    late_events.iso_sec  = iso_sec;
    late_events.iso_ded  = iso_ded;
  end

  // The shape and H/E events take the calibration and isolation places of
  // the e/gamma summary.
  dtau_lut_events_t eg_start_events;
  dtau_lut_events_t eg_late_events;
  logic             frame_start;

  always_comb begin
    eg_start_events        = '0;
    eg_start_events.pu_sec = eg_sorted_xing.pu_sec;
    eg_start_events.pu_ded = eg_sorted_xing.pu_ded;
    eg_late_events         = '0;
    eg_late_events.cal_sec = shape_sec;
    eg_late_events.cal_ded = shape_ded;
    eg_late_events.iso_sec = hoe_sec;
    eg_late_events.iso_ded = hoe_ded;
  end

  // Both lists are sorted in the same cycles, so the tau list starts both frames.
  dtau_out_frames #(
      .Cfg    (Cfg),
      .Framers(2),
      .Kinds  ({KindEg, KindTau})
  ) u_frames (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sorted_valid_i (sorted_valid),
      .xing_i         ({eg_sorted_xing, sorted_xing}),
      .sort_overflow_i({eg_sort_overflow, sort_overflow}),
      .start_events_i ({eg_start_events, start_events}),
      .late_events_i  ({eg_late_events, late_events}),
      .cand_valid_i   ({eg_cand_valid, cand_valid}),
      .cand_index_i   ({eg_cand_index, cand_index}),
      .cand_word_i    ({eg_cand_word, cand_word}),
      .frame_start_o  (frame_start),
      .tx_next_o      (tx_next_o)
  );

  // TAU FRAME TO THE EXCHANGE
  assign frame_start_o   = frame_start;
  assign frame_xing_o    = sorted_xing;
  assign sort_overflow_o = sort_overflow;
  assign tau_valid_o     = cand_valid;
  assign tau_index_o     = cand_index;
  assign tau_word_o      = cand_word;

  // LUT STATUS
  // Each LUT sits at its capture code, calibration at 0 and jets at 5.
  dtau_lut_status #(
      .Luts   (6),
      .SumBits(EventSumBits)
  ) u_lut_status (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_i({
        jet_lut_i.init_done,
        hoe_init_done,
        shape_init_done,
        pu_init_done_i,
        iso_init_done,
        cal_init_done
      }),
      .sec_count_i({
        jet_lut_i.sec_count,
        EventSumBits'(hoe_sec_count),
        EventSumBits'(shape_sec_count),
        EventSumBits'(pu_sec_count_i),
        EventSumBits'(iso_sec_count),
        EventSumBits'(cal_sec_count)
      }),
      .ded_count_i({
        jet_lut_i.ded_count,
        EventSumBits'(hoe_ded_count),
        EventSumBits'(shape_ded_count),
        EventSumBits'(pu_ded_count_i),
        EventSumBits'(iso_ded_count),
        EventSumBits'(cal_ded_count)
      }),
      .cap_valid_i({
        jet_lut_i.cap_valid,
        hoe_cap_valid,
        shape_cap_valid,
        pu_cap_valid_i,
        iso_cap_valid,
        cal_cap_valid
      }),
      .cap_bank_i({
        jet_lut_i.cap_bank, hoe_cap_bank, shape_cap_bank, pu_cap_bank_i, iso_cap_bank, cal_cap_bank
      }),
      .cap_replica_i({
        jet_lut_i.cap_replica,
        2'(hoe_cap_replica),
        2'(shape_cap_replica),
        2'd0,
        2'(iso_cap_replica),
        2'(cal_cap_replica)
      }),
      .cap_addr_i({
        jet_lut_i.cap_addr,
        11'(hoe_cap_addr),
        11'(shape_cap_addr),
        pu_cap_addr_i,
        11'(iso_cap_addr),
        11'(cal_cap_addr)
      }),
      .lut_status_o(lut_status_o)
  );

  // ASSERTIONS
  // Lint builds the long delay from flops that see the reset as data.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_valid_i && row_index_i == '0 |-> ##(RowToWord0 - 1)
                   tx_next_o[0].sof && tx_next_o[1].sof && tx_next_o[2].sof && tx_next_o[3].sof)
  else $error("dtau_cand_path: word 0 not formed a cycle before its pin cycle");
  /* verilator lint_on SYNCASYNCNET */

  assert property (@(posedge clk_i) disable iff (!rst_ni) |cal_result_valid |=> calib_valid)
  else $error("dtau_cand_path: calibration lookup out of its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) |iso_result_valid |=> cand_valid)
  else $error("dtau_cand_path: isolation lookup out of its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   |shape_result_valid || |hoe_result_valid |=> eg_cand_valid)
  else $error("dtau_cand_path: e/gamma lookup out of its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) eg_sorted_valid == sorted_valid)
  else $error("dtau_cand_path: e/gamma and tau lists out of step");

  // Both sorters take the same seeds, so the register block sums the
  // pre-sort count once and the two sort overflows must agree.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sorted_valid |-> eg_drop_o.presort == drop_o.presort &&
                   eg_drop_o.sort == drop_o.sort)
  else $error("dtau_cand_path: e/gamma and tau drops differ");

endmodule

// Candidate path from the row pipeline to the output links.
module dtau_cand_path #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    localparam int unsigned PuEventBits = $clog2(Cfg.GridCols / 2 + 3)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         active_bank_i,
    input  logic                                         row_valid_i,
    input  logic                       [            2:0] row_index_i,
    input  dtau_pkg::dtau_cluster_t    [Cfg.RowKeep-1:0] clus_i,
    input  dtau_pkg::dtau_xing_t                         xing_i,
    input  win_req_t                                     cal_win_req_i,
    output win_rsp_t                                     cal_win_rsp_o,
    input  win_req_t                                     iso_win_req_i,
    output win_rsp_t                                     iso_win_rsp_o,
    input  logic                                         pu_init_done_i,
    input  logic                       [PuEventBits-1:0] pu_sec_count_i,
    input  logic                       [PuEventBits-1:0] pu_ded_count_i,
    input  logic                                         pu_cap_valid_i,
    input  logic                                         pu_cap_bank_i,
    input  logic                       [           10:0] pu_cap_addr_i,
    output dtau_pkg::dtau_link_t                         link_tx_o     [2],
    output dtau_pkg::dtau_lut_status_t                   lut_status_o,
    output dtau_pkg::dtau_drop_t                         drop_o
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned Keep = Cfg.RowKeep;
  localparam int unsigned NumOut = Cfg.NumOut;
  localparam int unsigned PairBits = $clog2(NumOut / 2);
  localparam int unsigned CalAddrBits = cal_addr_bits(Cfg);
  localparam int unsigned IsoAddrBits = iso_addr_bits(Cfg);
  localparam int unsigned IsoDataBits = 2 * IsoThrBits;
  localparam int unsigned CalEventBits = $clog2(3 * Keep + 1);
  localparam int unsigned IsoEventBits = $clog2(3 * 2 + 1);
  localparam int unsigned CalReplicaBits = (Keep > 1) ? $clog2(Keep) : 1;
  localparam int unsigned BacklogBits = 16;

  // Sorted list to frame start. Row 0 reaches the sorted list ten cycles
  // after the input and word 0 leaves eight cycles after that.
  localparam int unsigned FrameStartDelay = 3;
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

  // OUTPUT FRAMES
  logic             [FrameStartDelay-1:0] start_pipe_q;
  dtau_lut_events_t                       start_events;
  dtau_lut_events_t                       late_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[FrameStartDelay-2:0], sorted_valid};
    end
  end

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

  dtau_out_framer #(
      .Cfg(Cfg)
  ) u_out_framer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (start_pipe_q[FrameStartDelay-1]),
      .xing_i         (sorted_xing),
      .sort_overflow_i(sort_overflow),
      .start_events_i (start_events),
      .late_events_i  (late_events),
      .cand_valid_i   (cand_valid),
      .cand_index_i   (cand_index),
      .cand_word_i    (cand_word),
      .link_tx_o      (link_tx_o)
  );

  // LUT STATUS
  // The event bits carry one count per cycle. Events found together wait in
  // a saturating backlog and leave as one pulse per cycle, so the counters
  // in the register block see every one of them.
  logic [BacklogBits-1:0] sec_backlog_q;
  logic [BacklogBits-1:0] ded_backlog_q;
  logic [  BacklogBits:0] sec_pending;
  logic [  BacklogBits:0] ded_pending;
  logic                   ev_sec_q;
  logic                   ev_ded_q;
  logic                   cap_valid_q;
  logic [LutCodeBits-1:0] cap_lut_q;
  logic                   cap_bank_q;
  logic [            1:0] cap_replica_q;
  logic [           10:0] cap_addr_q;

  assign sec_pending = (BacklogBits + 1)'(sec_backlog_q) + (BacklogBits + 1)'(cal_sec_count) +
      (BacklogBits + 1)'(iso_sec_count) + (BacklogBits + 1)'(pu_sec_count_i);
  assign ded_pending = (BacklogBits + 1)'(ded_backlog_q) + (BacklogBits + 1)'(cal_ded_count) +
      (BacklogBits + 1)'(iso_ded_count) + (BacklogBits + 1)'(pu_ded_count_i);

  function automatic logic [BacklogBits-1:0] drain(logic [BacklogBits:0] pending);
    logic [BacklogBits:0] left;
    left = (pending == '0) ? '0 : pending - 1'b1;
    return left[BacklogBits] ? '1 : left[BacklogBits-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_backlog_q <= '0;
      ded_backlog_q <= '0;
      ev_sec_q      <= 1'b0;
      ev_ded_q      <= 1'b0;
      cap_valid_q   <= 1'b0;
    end else begin
      sec_backlog_q <= drain(sec_pending);
      ded_backlog_q <= drain(ded_pending);
      ev_sec_q      <= sec_pending != '0;
      ev_ded_q      <= ded_pending != '0;
      cap_valid_q   <= cal_cap_valid || iso_cap_valid || pu_cap_valid_i;
    end
  end

  // Calibration, then isolation, wins when LUTs capture in one cycle.
  always_ff @(posedge clk_i) begin
    if (cal_cap_valid) begin
      cap_lut_q     <= 3'd0;
      cap_bank_q    <= cal_cap_bank;
      cap_replica_q <= 2'(cal_cap_replica);
      cap_addr_q    <= 11'(cal_cap_addr);
    end else if (iso_cap_valid) begin
      cap_lut_q     <= 3'd1;
      cap_bank_q    <= iso_cap_bank;
      cap_replica_q <= 2'(iso_cap_replica);
      cap_addr_q    <= 11'(iso_cap_addr);
    end else begin
      cap_lut_q     <= 3'd2;
      cap_bank_q    <= pu_cap_bank_i;
      cap_replica_q <= 2'd0;
      cap_addr_q    <= pu_cap_addr_i;
    end
  end

  always_comb begin
    lut_status_o             = '0;
    lut_status_o.init_done   = cal_init_done && iso_init_done && pu_init_done_i;
    lut_status_o.ev_sec      = ev_sec_q;
    lut_status_o.ev_ded      = ev_ded_q;
    lut_status_o.cap_valid   = cap_valid_q;
    lut_status_o.cap_lut     = cap_lut_q;
    lut_status_o.cap_bank    = cap_bank_q;
    lut_status_o.cap_replica = cap_replica_q;
    lut_status_o.cap_addr    = cap_addr_q;
  end

  // ASSERTIONS
  // Lint builds the long delay from flops that see the reset as data.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_valid_i && row_index_i == '0 |-> ##RowToWord0 link_tx_o[0].sof && link_tx_o[1].sof)
  else $error("dtau_cand_path: word 0 missed its cycle");
  /* verilator lint_on SYNCASYNCNET */

  assert property (@(posedge clk_i) disable iff (!rst_ni) |cal_result_valid |=> calib_valid)
  else $error("dtau_cand_path: calibration lookup out of its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) |iso_result_valid |=> cand_valid)
  else $error("dtau_cand_path: isolation lookup out of its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_valid_q |-> ev_ded_q)
  else $error("dtau_cand_path: capture without an uncorrectable event");

endmodule

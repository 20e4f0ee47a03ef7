// AXI4-Lite register block with counters, sticky errors and LUT window forwarding.
module dtau_csr
  import dtau_pkg::*;
  import dtau_csr_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type axil_req_t = dtau_pkg::dtau_axil_req_t,
    parameter type axil_rsp_t = dtau_pkg::dtau_axil_rsp_t,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Protection bits are ignored.
    input  axil_req_t                                                   axil_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output axil_rsp_t                                                   axil_rsp_o,
    output logic                 [  OrbitLenBits-1:0]                   orbit_len_o,
    output logic                 [ReleaseLatBits-1:0]                   release_lat_o,
    output logic                                                        relock_o,
    output logic                                                        commit_valid_o,
    output logic                 [     OrbitBits-1:0]                   commit_orbit_o,
    input  dtau_timing_status_t                                         timing_status_i,
    output logic                 [               1:0][     ThrBits-1:0] seed_thr_o,
    output logic                 [               1:0][     ThrBits-1:0] ntt_thr_o,
    output logic                 [               1:0][     ThrBits-1:0] eg_thr_o,
    output logic                 [               1:0][     ThrBits-1:0] jet_thr_o,
    output logic                 [               1:0][     ThrBits-1:0] sum_thr_o,
    output logic                 [               1:0][   HtThrBits-1:0] ht_thr_o,
    output dtau_coef_t           [               1:0][ MaxCoreRows-1:0] sum_coef_o,
    output logic                 [               1:0][    MaxLinks-1:0] link_mask_o,
    output logic                 [  RegionIdBits-1:0]                   region_id_o,
    output logic                 [               1:0][RegionIdBits-1:0] exch_id_o,
    output logic                 [  NumExchLanes-1:0]                   exch_mask_o,
    output dtau_pair_rule_t      [               1:0]                   ditau_rule_o,
    input  dtau_lane_status_t    [  Cfg.NumLinks-1:0]                   lane_status_i,
    input  dtau_exch_status_t    [  NumExchLanes-1:0]                   exch_status_i,
    output win_req_t                                                    cal_win_req_o,
    input  win_rsp_t                                                    cal_win_rsp_i,
    output win_req_t                                                    iso_win_req_o,
    input  win_rsp_t                                                    iso_win_rsp_i,
    output win_req_t                                                    pu_win_req_o,
    input  win_rsp_t                                                    pu_win_rsp_i,
    output win_req_t                                                    spy_win_req_o,
    input  win_rsp_t                                                    spy_win_rsp_i,
    output win_req_t                                                    eg_shape_win_req_o,
    input  win_rsp_t                                                    eg_shape_win_rsp_i,
    output win_req_t                                                    eg_hoe_win_req_o,
    input  win_rsp_t                                                    eg_hoe_win_rsp_i,
    output win_req_t                                                    jet_win_req_o,
    input  win_rsp_t                                                    jet_win_rsp_i,
    input  dtau_lut_status_t                                            lut_status_i,
    input  dtau_drop_t                                                  drop_i,
    input  dtau_drop_t                                                  eg_drop_i,
    input  dtau_drop_t                                                  jet_drop_i,
    output dtau_readout_ctrl_t                                          readout_ctrl_o,
    output logic                                                        readout_marks_clear_o,
    input  dtau_readout_status_t                                        readout_status_i,
    output logic                 [  Cfg.NumLinks-1:0]                   link_test_o,
    output logic                 [  NumExchLanes-1:0]                   exch_test_o,
    output logic                 [    NumTxLinks-1:0]                   out_test_o,
    // Written bits, in the cycle after the OUT_TEST_INJECT handshake
    output logic                 [    NumTxLinks-1:0]                   out_inject_o,
    // In the handshake cycle of a write to the lane's status window
    output logic                 [  Cfg.NumLinks-1:0]                   prbs_clear_o,
    output logic                 [  NumExchLanes-1:0]                   exch_prbs_clear_o,
    input  dtau_prbs_status_t    [  Cfg.NumLinks-1:0]                   prbs_status_i,
    input  dtau_prbs_status_t    [  NumExchLanes-1:0]                   exch_prbs_status_i,
    output logic                                                        irq_o
);

  // ---------------------------------------------------------------------------
  // ADDRESS DECODE
  // ---------------------------------------------------------------------------

  decode_t write_decode;
  decode_t read_decode;

  dtau_csr_decode #(
      .Cfg(Cfg)
  ) u_write_decode (
      .addr_i  (axil_req_i.awaddr[AddrBits-1:0]),
      .decode_o(write_decode)
  );

  dtau_csr_decode #(
      .Cfg(Cfg)
  ) u_read_decode (
      .addr_i  (axil_req_i.araddr[AddrBits-1:0]),
      .decode_o(read_decode)
  );

  // ---------------------------------------------------------------------------
  // AXI WRITE CHANNEL
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WriteIdle,
    WriteAccept,
    WriteWindow,
    WriteResponse
  } write_state_e;

  write_state_e        write_state_q;
  decode_t             write_decode_q;
  logic         [31:0] write_data_q;
  logic                write_strobe_ok_q;
  logic                write_taken;
  logic                write_error;
  logic                write_to_window;
  logic         [ 1:0] bresp_q;
  logic                commit_busy;
  logic                readout_write_error;
  logic                window_write_done;
  logic                window_error;

  assign commit_busy = commit_valid_o || timing_status_i.commit_pending;

  // AW and W are taken together, with ready raised the cycle after both are
  // seen, so that ready comes from a flop and decode from registered address.
  assign write_taken = write_state_q == WriteAccept && axil_req_i.awvalid && axil_req_i.wvalid;

  always_comb begin
    write_error = !write_strobe_ok_q;
    unique case (write_decode_q.sel)
      SelNone, SelId, SelCaps, SelStatus, SelOrbitCount, SelLutStatus: write_error = 1'b1;
      SelOrbitLen: begin
        if (write_data_q < OrbitLenMin || write_data_q > 32'((1 << OrbitLenBits) - 1)) begin
          write_error = 1'b1;
        end
      end
      SelSeedThr, SelNttThr, SelEgThr, SelJetThr, SelSumThr, SelHtThr, SelSumCoef, SelLinkMask0,
          SelLinkMask1, SelDitauThr, SelDitauWp, SelDitauDr2, SelLutCommit: begin
        if (commit_busy) write_error = 1'b1;
      end
      SelWindow: begin
        if (write_decode_q.active || (write_decode_q.win != TargetSpy && commit_busy)) begin
          write_error = 1'b1;
        end
      end
      SelReadout: if (readout_write_error) write_error = 1'b1;
      default: ;
    endcase
  end

  assign write_to_window = write_decode_q.sel == SelWindow && !write_error;

  logic write_accepted;  // register write without error, in the handshake cycle
  assign write_accepted = write_taken && !write_error && !write_to_window;

  // Counter clears check the strobes only, since the commit check applies to
  // shadowed registers. This keeps the commit pending input, which arrives
  // late, off the path to the 36 link counters.
  logic clear_taken;
  assign clear_taken = write_taken && write_strobe_ok_q;

  // The SUM_COEF enables take a kept copy of their select, loaded with the
  // decode, and the AXI valids join last. Through the shared accept terms the
  // valids reached the 32 enables of a coefficient row too late.
  (* keep *)logic sum_coef_sel_q;
  logic sum_coef_write;

  assign sum_coef_write = axil_req_i.awvalid && axil_req_i.wvalid && write_state_q == WriteAccept
      && sum_coef_sel_q && write_strobe_ok_q && !commit_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_state_q <= WriteIdle;
      write_decode_q <= '0;
      sum_coef_sel_q <= 1'b0;
      write_data_q <= '0;
      write_strobe_ok_q <= 1'b0;
      bresp_q <= AxiOkay;
    end else begin
      unique case (write_state_q)
        WriteIdle: begin
          if (axil_req_i.awvalid && axil_req_i.wvalid) begin
            write_state_q <= WriteAccept;
            write_decode_q <= write_decode;
            sum_coef_sel_q <= write_decode.sel == SelSumCoef;
            write_data_q <= axil_req_i.wdata;
            write_strobe_ok_q <= axil_req_i.wstrb == 4'hF;
          end
        end
        WriteAccept: begin
          if (!write_taken) begin
            write_state_q <= WriteIdle;
          end else if (write_to_window) begin
            write_state_q <= WriteWindow;
          end else begin
            write_state_q <= WriteResponse;
            bresp_q <= write_error ? AxiSlvErr : AxiOkay;
          end
        end
        WriteWindow: begin
          if (window_write_done) begin
            write_state_q <= WriteResponse;
            bresp_q <= window_error ? AxiSlvErr : AxiOkay;
          end
        end
        WriteResponse: begin
          if (axil_req_i.bready) write_state_q <= WriteIdle;
        end
        default: write_state_q <= WriteIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // AXI READ CHANNEL
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ReadIdle,
    ReadAccept,
    ReadWindow,
    ReadResponse
  } read_state_e;

  read_state_e        read_state_q;
  decode_t            read_decode_q;
  logic               read_taken;
  logic               read_to_window;
  logic        [31:0] read_value;
  logic        [31:0] rdata_q;
  logic        [ 1:0] rresp_q;
  logic               window_read_done;
  logic        [31:0] window_rdata;

  assign read_taken = read_state_q == ReadAccept && axil_req_i.arvalid;
  assign read_to_window = read_decode_q.sel == SelWindow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= ReadIdle;
      read_decode_q <= '0;
      rdata_q <= '0;
      rresp_q <= AxiOkay;
    end else begin
      unique case (read_state_q)
        ReadIdle: begin
          if (axil_req_i.arvalid) begin
            read_state_q  <= ReadAccept;
            read_decode_q <= read_decode;
          end
        end
        ReadAccept: begin
          if (!read_taken) begin
            read_state_q <= ReadIdle;
          end else if (read_to_window) begin
            read_state_q <= ReadWindow;
          end else begin
            read_state_q <= ReadResponse;
            rdata_q <= read_value;
            rresp_q <= read_decode_q.sel == SelNone ? AxiSlvErr : AxiOkay;
          end
        end
        ReadWindow: begin
          if (window_read_done) begin
            read_state_q <= ReadResponse;
            rdata_q <= window_error ? '0 : window_rdata;
            rresp_q <= window_error ? AxiSlvErr : AxiOkay;
          end
        end
        ReadResponse: begin
          if (axil_req_i.rready) read_state_q <= ReadIdle;
        end
        default: read_state_q <= ReadIdle;
      endcase
    end
  end

  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.awready = write_state_q == WriteAccept;
    axil_rsp_o.wready = write_state_q == WriteAccept;
    axil_rsp_o.bvalid = write_state_q == WriteResponse;
    axil_rsp_o.bresp = bresp_q;
    axil_rsp_o.arready = read_state_q == ReadAccept;
    axil_rsp_o.rvalid = read_state_q == ReadResponse;
    axil_rsp_o.rdata = rdata_q;
    axil_rsp_o.rresp = rresp_q;
  end

  // ---------------------------------------------------------------------------
  // WINDOW FORWARDING
  // ---------------------------------------------------------------------------

  logic                      write_pending;
  logic                      read_pending;
  win_req_t [NumTargets-1:0] window_req;
  win_rsp_t [NumTargets-1:0] window_rsp;

  assign write_pending = write_state_q == WriteWindow;
  assign read_pending  = read_state_q == ReadWindow;

  dtau_csr_window #(
      .Cfg       (Cfg),
      .NumTargets(NumTargets),
      .win_req_t (win_req_t),
      .win_rsp_t (win_rsp_t)
  ) u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_pending_i(write_pending),
      .write_start_i  (write_taken && write_to_window),
      .write_target_i (write_decode_q.win),
      .write_word_i   (write_decode_q.word),
      .write_data_i   (write_data_q),
      .read_pending_i (read_pending),
      .read_start_i   (read_taken && read_to_window),
      .read_target_i  (read_decode_q.win),
      .read_active_i  (read_decode_q.active),
      .read_word_i    (read_decode_q.word),
      .write_done_o   (window_write_done),
      .read_done_o    (window_read_done),
      .error_o        (window_error),
      .rdata_o        (window_rdata),
      .win_req_o      (window_req),
      .win_rsp_i      (window_rsp)
  );

  assign cal_win_req_o = window_req[TargetCal];
  assign iso_win_req_o = window_req[TargetIso];
  assign pu_win_req_o = window_req[TargetPileup];
  assign spy_win_req_o = window_req[TargetSpy];
  assign eg_shape_win_req_o = window_req[TargetEgShape];
  assign eg_hoe_win_req_o = window_req[TargetEgHoe];
  assign jet_win_req_o = window_req[TargetJet];

  assign window_rsp[TargetCal] = cal_win_rsp_i;
  assign window_rsp[TargetIso] = iso_win_rsp_i;
  assign window_rsp[TargetPileup] = pu_win_rsp_i;
  assign window_rsp[TargetSpy] = spy_win_rsp_i;
  assign window_rsp[TargetEgShape] = eg_shape_win_rsp_i;
  assign window_rsp[TargetEgHoe] = eg_hoe_win_rsp_i;
  assign window_rsp[TargetJet] = jet_win_rsp_i;

  // ---------------------------------------------------------------------------
  // CONTROL, CONFIGURATION AND STICKY REGISTERS
  // ---------------------------------------------------------------------------

  logic               shadow;  // bank written and read by software
  logic [ErrBits-1:0] irq_enable;
  logic [ErrBits-1:0] sticky;

  assign shadow = !timing_status_i.active_bank;

  dtau_csr_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_data_i       (write_data_q),
      .ctrl_write_i       (write_accepted && write_decode_q.sel == SelCtrl),
      .orbit_len_write_i  (write_accepted && write_decode_q.sel == SelOrbitLen),
      .release_lat_write_i(write_accepted && write_decode_q.sel == SelReleaseLat),
      .commit_write_i     (write_accepted && write_decode_q.sel == SelLutCommit),
      .irq_enable_write_i (write_accepted && write_decode_q.sel == SelIrqEnable),
      .sticky_write_i     (write_accepted && write_decode_q.sel == SelErrSticky),
      .seed_thr_write_i   (write_accepted && write_decode_q.sel == SelSeedThr),
      .ntt_thr_write_i    (write_accepted && write_decode_q.sel == SelNttThr),
      .eg_thr_write_i     (write_accepted && write_decode_q.sel == SelEgThr),
      .jet_thr_write_i    (write_accepted && write_decode_q.sel == SelJetThr),
      .sum_thr_write_i    (write_accepted && write_decode_q.sel == SelSumThr),
      .ht_thr_write_i     (write_accepted && write_decode_q.sel == SelHtThr),
      .sum_coef_write_i   (sum_coef_write),
      .sum_coef_row_i     (write_decode_q.index[$clog2(MaxCoreRows)-1:0]),
      .link_mask0_write_i (write_accepted && write_decode_q.sel == SelLinkMask0),
      .link_mask1_write_i (write_accepted && write_decode_q.sel == SelLinkMask1),
      .ditau_thr_write_i  (write_accepted && write_decode_q.sel == SelDitauThr),
      .ditau_wp_write_i   (write_accepted && write_decode_q.sel == SelDitauWp),
      .ditau_dr2_write_i  (write_accepted && write_decode_q.sel == SelDitauDr2),
      .shadow_i           (shadow),
      .timing_status_i    (timing_status_i),
      .lane_status_i      (lane_status_i),
      .exch_status_i      (exch_status_i),
      .lut_status_i       (lut_status_i),
      .drop_i             (drop_i),
      .eg_drop_i          (eg_drop_i),
      .jet_drop_i         (jet_drop_i),
      .readout_status_i   (readout_status_i),
      .orbit_len_o        (orbit_len_o),
      .release_lat_o      (release_lat_o),
      .relock_o           (relock_o),
      .commit_valid_o     (commit_valid_o),
      .commit_orbit_o     (commit_orbit_o),
      .irq_enable_o       (irq_enable),
      .sticky_o           (sticky),
      .seed_thr_o         (seed_thr_o),
      .ntt_thr_o          (ntt_thr_o),
      .eg_thr_o           (eg_thr_o),
      .jet_thr_o          (jet_thr_o),
      .sum_thr_o          (sum_thr_o),
      .ht_thr_o           (ht_thr_o),
      .sum_coef_o         (sum_coef_o),
      .link_mask_o        (link_mask_o),
      .ditau_rule_o       (ditau_rule_o),
      .irq_o              (irq_o)
  );

  // ---------------------------------------------------------------------------
  // LUT AND DROP COUNTERS
  // ---------------------------------------------------------------------------

  logic [WordBits-1:0] lut_err_count;
  logic [WordBits-1:0] lut_err_capture;
  logic [WordBits-1:0] drop_count;
  logic [WordBits-1:0] eg_drop_count;
  logic [WordBits-1:0] jet_drop_count;

  dtau_csr_counters #(
      .Cfg(Cfg)
  ) u_counters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lut_status_i     (lut_status_i),
      .drop_i           (drop_i),
      .eg_drop_i        (eg_drop_i),
      .jet_drop_i       (jet_drop_i),
      .clear_lut_count_i(clear_taken && write_decode_q.sel == SelLutErrCount),
      .clear_capture_i  (clear_taken && write_decode_q.sel == SelLutErrCapture),
      .clear_drop_i     (clear_taken && write_decode_q.sel == SelDropCount),
      .clear_eg_drop_i  (clear_taken && write_decode_q.sel == SelEgDropCount),
      .clear_jet_drop_i (clear_taken && write_decode_q.sel == SelJetDropCount),
      .lut_err_count_o  (lut_err_count),
      .lut_err_capture_o(lut_err_capture),
      .drop_count_o     (drop_count),
      .eg_drop_count_o  (eg_drop_count),
      .jet_drop_count_o (jet_drop_count)
  );

  // ---------------------------------------------------------------------------
  // LINK STATUS
  // ---------------------------------------------------------------------------

  logic [Cfg.NumLinks-1:0][31:0] link_status;

  for (genvar link = 0; link < Cfg.NumLinks; link++) begin : gen_link
    dtau_csr_link_count #(
        .Cfg(Cfg)
    ) u_count (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .status_i(lane_status_i[link]),
        .clear_i (clear_taken && write_decode_q.sel == SelLinkStatus && write_decode_q.index == 6'(link)),
        .value_o(link_status[link])
    );
  end

  // ---------------------------------------------------------------------------
  // EXCHANGE REGISTERS AND LANE STATUS
  // ---------------------------------------------------------------------------

  logic [NumExchLanes-1:0][31:0] exch_status;
  logic [NumExchLanes-1:0][31:0] exch_count;

  dtau_csr_exch #(
      .Cfg(Cfg)
  ) u_exch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .write_data_i     (write_data_q),
      .region_id_write_i(write_accepted && write_decode_q.sel == SelRegionId),
      .exch_id_write_i  (write_accepted && write_decode_q.sel == SelExchId),
      .exch_mask_write_i(write_accepted && write_decode_q.sel == SelExchMask),
      .status_clear_i   (clear_taken && write_decode_q.sel == SelExchStatus),
      .count_clear_i    (clear_taken && write_decode_q.sel == SelExchCount),
      .clear_lane_i     (write_decode_q.index[$clog2(NumExchLanes)-1:0]),
      .exch_status_i    (exch_status_i),
      .region_id_o      (region_id_o),
      .exch_id_o        (exch_id_o),
      .exch_mask_o      (exch_mask_o),
      .status_o         (exch_status),
      .count_o          (exch_count)
  );

  // ---------------------------------------------------------------------------
  // READOUT REGISTERS
  // ---------------------------------------------------------------------------

  logic [31:0] readout_value;

  dtau_csr_readout #(
      .Cfg(Cfg)
  ) u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (clear_taken && write_decode_q.sel == SelReadout),
      .write_word_i (write_decode_q.index[2:0]),
      .write_data_i (write_data_q),
      .read_word_i  (read_decode_q.index[2:0]),
      .status_i     (readout_status_i),
      .write_error_o(readout_write_error),
      .read_value_o (readout_value),
      .ctrl_o       (readout_ctrl_o),
      .marks_clear_o(readout_marks_clear_o)
  );

  // ---------------------------------------------------------------------------
  // LINK TEST REGISTERS AND PRBS STATUS
  // ---------------------------------------------------------------------------

  // The status clears are formed from flops alone, without the AXI valids,
  // to keep the path from the port to the lanes short. A master holds its
  // valids until ready, so WriteAccept is the handshake cycle.
  logic        test_clear;
  logic        exch_test_clear;
  logic [31:0] test_value;

  assign test_clear = write_state_q == WriteAccept && write_strobe_ok_q &&
      write_decode_q.sel == SelPrbsStatus;
  assign exch_test_clear = write_state_q == WriteAccept && write_strobe_ok_q &&
      write_decode_q.sel == SelExchPrbsStatus;

  dtau_csr_test #(
      .Cfg(Cfg)
  ) u_test (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (write_accepted && write_decode_q.sel == SelLinkTest),
      .write_word_i      (write_decode_q.index[2:0]),
      .write_data_i      (write_data_q),
      .clear_i           (test_clear),
      .exch_clear_i      (exch_test_clear),
      .clear_lane_i      (write_decode_q.index),
      .read_i            (read_taken),
      .read_sel_i        (read_decode_q.sel),
      .read_index_i      (read_decode_q.index),
      .read_word_i       (read_decode_q.word[1:0]),
      .prbs_status_i     (prbs_status_i),
      .exch_prbs_status_i(exch_prbs_status_i),
      .read_value_o      (test_value),
      .link_test_o       (link_test_o),
      .exch_test_o       (exch_test_o),
      .out_test_o        (out_test_o),
      .out_inject_o      (out_inject_o),
      .prbs_clear_o      (prbs_clear_o),
      .exch_prbs_clear_o (exch_prbs_clear_o)
  );

  // ---------------------------------------------------------------------------
  // READ MUX
  // ---------------------------------------------------------------------------

  localparam logic [31:0] CapsValue = {
    2'b0,
    6'(Cfg.GridCols),
    3'b0,
    5'(Cfg.GridRows),
    2'b0,
    6'(Cfg.NumLinks),
    1'b1,  // link test
    1'b1,  // readout
    1'b1,  // di-tau exchange
    1'b1,  // energy sums
    1'b1,  // jets
    1'b1,  // e/gamma
    Cfg.HasPileup,
    Cfg.HasSpy
  };

  always_comb begin
    read_value = '0;
    unique case (read_decode_q.sel)
      SelId: read_value = IdValue;
      SelCaps: read_value = CapsValue;
      SelStatus: read_value = {30'b0, timing_status_i.running, timing_status_i.locked};
      SelOrbitLen: read_value = 32'(orbit_len_o);
      SelReleaseLat: read_value = 32'(release_lat_o);
      SelSeedThr: read_value = 32'(seed_thr_o[shadow]);
      SelNttThr: read_value = 32'(ntt_thr_o[shadow]);
      SelEgThr: read_value = 32'(eg_thr_o[shadow]);
      SelJetThr: read_value = 32'(jet_thr_o[shadow]);
      SelLinkMask0: read_value = link_mask_o[shadow][31:0];
      SelLinkMask1: read_value = 32'(link_mask_o[shadow][MaxLinks-1:32]);
      SelOrbitCount: read_value = timing_status_i.orbit;
      SelErrSticky: read_value = 32'(sticky);
      SelIrqEnable: read_value = 32'(irq_enable);
      SelLutStatus: begin
        read_value = {29'b0, timing_status_i.active_bank, commit_busy, lut_status_i.init_done};
      end
      SelLutCommit: read_value = commit_orbit_o;
      SelLutErrCount: read_value = lut_err_count;
      SelLutErrCapture: read_value = lut_err_capture;
      SelDropCount: read_value = drop_count;
      SelEgDropCount: read_value = eg_drop_count;
      SelJetDropCount: read_value = jet_drop_count;
      SelSumThr: read_value = 32'(sum_thr_o[shadow]);
      SelHtThr: read_value = 32'(ht_thr_o[shadow]);
      SelRegionId: read_value = 32'(region_id_o);
      SelExchId: read_value = {18'b0, exch_id_o[1], 2'b0, exch_id_o[0]};
      SelExchMask: read_value = 32'(exch_mask_o);
      SelDitauThr: read_value = 32'(ditau_rule_o[shadow].thr);
      SelDitauWp: read_value = {28'b0, ditau_rule_o[shadow].wp_sub, ditau_rule_o[shadow].wp_lead};
      SelDitauDr2: begin
        read_value = {6'b0, ditau_rule_o[shadow].dr2_max, 6'b0, ditau_rule_o[shadow].dr2_min};
      end
      SelSumCoef: read_value = sum_coef_o[shadow][read_decode_q.index[$clog2(MaxCoreRows)-1:0]];
      SelLinkStatus: begin
        // The decode takes no index past the links, but the read stays
        // defined for any register state.
        if (32'(read_decode_q.index) < Cfg.NumLinks) begin
          read_value = link_status[read_decode_q.index[$clog2(Cfg.NumLinks)-1:0]];
        end
      end
      SelExchStatus: read_value = exch_status[read_decode_q.index[$clog2(NumExchLanes)-1:0]];
      SelExchCount: read_value = exch_count[read_decode_q.index[$clog2(NumExchLanes)-1:0]];
      SelReadout: read_value = readout_value;
      SelLinkTest, SelPrbsStatus, SelExchPrbsStatus: read_value = test_value;
      default: read_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  aw_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_req_i.awvalid && !axil_rsp_o.awready |=>
      axil_req_i.awvalid && $stable(
      axil_req_i.awaddr
  ));

  w_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_req_i.wvalid && !axil_rsp_o.wready |=>
      axil_req_i.wvalid && $stable(
      axil_req_i.wdata
  ) && $stable(
      axil_req_i.wstrb
  ));

  ar_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_req_i.arvalid && !axil_rsp_o.arready |=>
      axil_req_i.arvalid && $stable(
      axil_req_i.araddr
  ));

  aw_and_w_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axil_rsp_o.awready == axil_rsp_o.wready);

  b_stable_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_rsp_o.bvalid && !axil_req_i.bready |=> axil_rsp_o.bvalid && $stable(
      axil_rsp_o.bresp
  ));

  r_stable_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_rsp_o.rvalid && !axil_req_i.rready |=>
      axil_rsp_o.rvalid && $stable(
      axil_rsp_o.rdata
  ) && $stable(
      axil_rsp_o.rresp
  ));

  one_write_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_rsp_o.awready |-> !axil_rsp_o.bvalid && !write_pending);

  one_read_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axil_rsp_o.arready |-> !axil_rsp_o.rvalid && !read_pending);

  sum_coef_select_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_coef_sel_q == (write_decode_q.sel == SelSumCoef));

  status_clear_in_write_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    test_clear || exch_test_clear |-> write_taken);

  one_commit_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_o |=> !commit_valid_o);

  // verilator lint_on SYNCASYNCNET

endmodule

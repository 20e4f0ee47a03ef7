module tb_csr;
  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam longint WatchdogCycles = 200_000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned NumWindows = 7;

  // Window indices of the responders
  localparam int unsigned CalWin = 0;
  localparam int unsigned IsoWin = 1;
  localparam int unsigned PileupWin = 2;
  localparam int unsigned SpyWin = 3;
  localparam int unsigned EgShapeWin = 4;
  localparam int unsigned EgHoeWin = 5;
  localparam int unsigned JetWin = 6;

  // LUT sizes, coefficient rows, CAPS values and readout figures (D, Fp and
  // K) of the Interface specification
`ifdef DTAU_BUILD_REDUCED
  localparam int unsigned EgShapeWords = 512;
  localparam int unsigned EgHoeWords = 64;
  localparam int unsigned JetWords = 64;
  localparam int unsigned SumCoefRows = 4;
  localparam logic [31:0] CapsExpected = 32'h0806_04FF;
  localparam int unsigned BufferXings = 16;
  localparam int unsigned PayloadFragments = 4;
  localparam int unsigned BusyReaction = 2;
`elsif DTAU_BUILD_MIN
  localparam int unsigned EgShapeWords = 2048;
  localparam int unsigned EgHoeWords = 256;
  localparam int unsigned JetWords = 256;
  localparam int unsigned SumCoefRows = 8;
  localparam logic [31:0] CapsExpected = 32'h2410_24FC;
  localparam int unsigned BufferXings = 512;
  localparam int unsigned PayloadFragments = 16;
  localparam int unsigned BusyReaction = 8;
`else
  localparam int unsigned EgShapeWords = 2048;
  localparam int unsigned EgHoeWords = 256;
  localparam int unsigned JetWords = 256;
  localparam int unsigned SumCoefRows = 8;
  localparam logic [31:0] CapsExpected = 32'h2410_24FF;
  localparam int unsigned BufferXings = 512;
  localparam int unsigned PayloadFragments = 16;
  localparam int unsigned BusyReaction = 8;
`endif

  // Link test register and PRBS window addresses, and the LINK_TEST bits of
  // the lanes that are built
  localparam logic [31:0] LinkTest0 = 32'h000C0;
  localparam logic [31:0] LinkTest1 = 32'h000C4;
  localparam logic [31:0] ExchTest = 32'h000C8;
  localparam logic [31:0] OutTest = 32'h000CC;
  localparam logic [31:0] OutTestInject = 32'h000D0;
  localparam logic [31:0] PrbsStatus = 32'h00400;
  localparam logic [31:0] ExchPrbsStatus = 32'h00800;
  localparam logic [63:0] LinkTestBits = (64'd1 << NumLinks) - 64'd1;

  // READOUT_CTRL limits and reset value
  localparam int unsigned L1aLatMin = 6;
  localparam int unsigned L1aLatMax = BufferXings + 107;
  localparam int unsigned BusyOnMax = PayloadFragments - BusyReaction;
  localparam int unsigned BusyOffReset = PayloadFragments / 4;
  localparam int unsigned L1aLatReset = 20;

  logic                                                        clk;
  logic                                                        rst_n;
  dtau_axil_req_t                                              axil_req;
  dtau_axil_rsp_t                                              axil_rsp;
  logic                 [  OrbitLenBits-1:0]                   orbit_len;
  logic                 [ReleaseLatBits-1:0]                   release_lat;
  logic                                                        relock;
  logic                                                        commit_valid;
  logic                 [     OrbitBits-1:0]                   commit_orbit;
  dtau_timing_status_t                                         timing_status;
  logic                 [               1:0][     ThrBits-1:0] seed_thr;
  logic                 [               1:0][     ThrBits-1:0] ntt_thr;
  logic                 [               1:0][     ThrBits-1:0] eg_thr;
  logic                 [               1:0][     ThrBits-1:0] jet_thr;
  logic                 [               1:0][     ThrBits-1:0] sum_thr;
  logic                 [               1:0][   HtThrBits-1:0] ht_thr;
  dtau_coef_t           [               1:0][ MaxCoreRows-1:0] sum_coef;
  logic                 [               1:0][    MaxLinks-1:0] link_mask;
  logic                 [  RegionIdBits-1:0]                   region_id;
  logic                 [               1:0][RegionIdBits-1:0] exch_id;
  logic                 [  NumExchLanes-1:0]                   exch_mask;
  dtau_pair_rule_t      [               1:0]                   ditau_rule;
  dtau_lane_status_t    [      NumLinks-1:0]                   lane_status;
  dtau_exch_status_t    [  NumExchLanes-1:0]                   exch_status;
  dtau_win_req_t                                               win_req             [NumWindows];
  dtau_win_rsp_t                                               win_rsp             [NumWindows];
  dtau_lut_status_t                                            lut_status;
  dtau_drop_t                                                  drop;
  dtau_drop_t                                                  eg_drop;
  dtau_drop_t                                                  jet_drop;
  dtau_readout_ctrl_t                                          readout_ctrl;
  logic                                                        readout_marks_clear;
  dtau_readout_status_t                                        readout_status;
  logic                                                        irq;
  logic                 [      NumLinks-1:0]                   link_test;
  logic                 [  NumExchLanes-1:0]                   exch_test;
  logic                 [    NumTxLinks-1:0]                   out_test;
  logic                 [    NumTxLinks-1:0]                   out_inject;
  logic                 [      NumLinks-1:0]                   prbs_clear;
  logic                 [  NumExchLanes-1:0]                   exch_prbs_clear;
  dtau_prbs_status_t    [      NumLinks-1:0]                   prbs_status;
  dtau_prbs_status_t    [  NumExchLanes-1:0]                   exch_prbs_status;

  dtau_csr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .axil_req_i           (axil_req),
      .axil_rsp_o           (axil_rsp),
      .orbit_len_o          (orbit_len),
      .release_lat_o        (release_lat),
      .relock_o             (relock),
      .commit_valid_o       (commit_valid),
      .commit_orbit_o       (commit_orbit),
      .timing_status_i      (timing_status),
      .seed_thr_o           (seed_thr),
      .ntt_thr_o            (ntt_thr),
      .eg_thr_o             (eg_thr),
      .jet_thr_o            (jet_thr),
      .sum_thr_o            (sum_thr),
      .ht_thr_o             (ht_thr),
      .sum_coef_o           (sum_coef),
      .link_mask_o          (link_mask),
      .region_id_o          (region_id),
      .exch_id_o            (exch_id),
      .exch_mask_o          (exch_mask),
      .ditau_rule_o         (ditau_rule),
      .lane_status_i        (lane_status),
      .exch_status_i        (exch_status),
      .cal_win_req_o        (win_req[CalWin]),
      .cal_win_rsp_i        (win_rsp[CalWin]),
      .iso_win_req_o        (win_req[IsoWin]),
      .iso_win_rsp_i        (win_rsp[IsoWin]),
      .pu_win_req_o         (win_req[PileupWin]),
      .pu_win_rsp_i         (win_rsp[PileupWin]),
      .spy_win_req_o        (win_req[SpyWin]),
      .spy_win_rsp_i        (win_rsp[SpyWin]),
      .eg_shape_win_req_o   (win_req[EgShapeWin]),
      .eg_shape_win_rsp_i   (win_rsp[EgShapeWin]),
      .eg_hoe_win_req_o     (win_req[EgHoeWin]),
      .eg_hoe_win_rsp_i     (win_rsp[EgHoeWin]),
      .jet_win_req_o        (win_req[JetWin]),
      .jet_win_rsp_i        (win_rsp[JetWin]),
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
      .prbs_clear_o         (prbs_clear),
      .exch_prbs_clear_o    (exch_prbs_clear),
      .prbs_status_i        (prbs_status),
      .exch_prbs_status_i   (exch_prbs_status),
      .irq_o                (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  int     errors = 0;
  int     checks = 0;

  always @(posedge clk) cycle++;

  always @(negedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("MISMATCH cycle %0d watchdog expired", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(string what);
    errors++;
    $display("MISMATCH cycle %0d %s", cycle, what);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED");
      $fatal(1, "too many mismatches");
    end
  endtask

  // ---------------------------------------------------------------------------
  // WINDOW RESPONDERS
  // ---------------------------------------------------------------------------

  // One memory per window and bank, answered after 0 to max_wait cycles.
  // Word error_word of every window answers with an error, and so does word
  // jet_error_word of the jet window, which is smaller than error_word in the
  // reduced build.
  logic [31:0] shadow_mem                [NumWindows] [int];
  logic [31:0] active_mem                [NumWindows] [int];
  int          max_wait = 4;
  int          error_word = 16'h0077;
  int          jet_error_word = 16'h0021;
  int          win_count                 [NumWindows];
  int          overlap_count = 0;

  for (genvar w = 0; w < NumWindows; w++) begin : gen_responder
    int wait_left = -1;

    always @(negedge clk) begin
      win_rsp[w].done  <= 1'b0;
      win_rsp[w].error <= 1'b0;
      win_rsp[w].rdata <= '0;
      if (!rst_n) begin
        wait_left = -1;
      end else if (win_req[w].valid && !win_rsp[w].done) begin
        if (wait_left < 0) wait_left = $urandom_range(max_wait, 0);
        if (wait_left == 0) begin
          win_count[w]++;
          win_rsp[w].done <= 1'b1;
          if (int'(win_req[w].addr) == error_word ||
              w == JetWin && int'(win_req[w].addr) == jet_error_word) begin
            win_rsp[w].error <= 1'b1;
            win_rsp[w].rdata <= 32'hDEAD_BEEF;
          end else if (win_req[w].write) begin
            shadow_mem[w][win_req[w].addr] = win_req[w].wdata;
          end else if (win_req[w].active) begin
            win_rsp[w].rdata <= active_mem[w].exists(win_req[w].addr) ?
                active_mem[w][win_req[w].addr] : 32'h0;
          end else begin
            win_rsp[w].rdata <= shadow_mem[w].exists(win_req[w].addr) ?
                shadow_mem[w][win_req[w].addr] : 32'h0;
          end
          wait_left = -1;
        end else begin
          wait_left--;
        end
      end
    end
  end

  // Only one window is asked at a time
  always @(negedge clk) begin
    int asked;
    asked = 0;
    for (int w = 0; w < NumWindows; w++) asked += int'(win_req[w].valid);
    if (asked > 1) overlap_count++;
  end

  // ---------------------------------------------------------------------------
  // AXI MASTER
  // ---------------------------------------------------------------------------

  int max_backpressure = 3;

  task automatic axi_write(logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp);
    logic [1:0] held;
    @(negedge clk);
    axil_req.awvalid = 1'b1;
    axil_req.awaddr  = addr;
    axil_req.awprot  = 3'b000;
    axil_req.wvalid  = 1'b1;
    axil_req.wdata   = data;
    axil_req.wstrb   = strb;
    @(negedge clk);
    while (!axil_rsp.awready) @(negedge clk);
    if (!axil_rsp.wready) fail("awready without wready");
    @(negedge clk);
    axil_req.awvalid = 1'b0;
    axil_req.wvalid  = 1'b0;
    while (!axil_rsp.bvalid) @(negedge clk);
    held = axil_rsp.bresp;
    repeat ($urandom_range(
        max_backpressure, 0
    )) begin
      @(negedge clk);
      if (!axil_rsp.bvalid || axil_rsp.bresp !== held) fail("B changed under backpressure");
    end
    axil_req.bready = 1'b1;
    resp = axil_rsp.bresp;
    @(negedge clk);
    axil_req.bready = 1'b0;
  endtask

  task automatic axi_read(logic [31:0] addr, output logic [31:0] data, output logic [1:0] resp);
    logic [31:0] held;
    @(negedge clk);
    axil_req.arvalid = 1'b1;
    axil_req.araddr  = addr;
    axil_req.arprot  = 3'b000;
    @(negedge clk);
    while (!axil_rsp.arready) @(negedge clk);
    @(negedge clk);
    axil_req.arvalid = 1'b0;
    while (!axil_rsp.rvalid) @(negedge clk);
    held = axil_rsp.rdata;
    repeat ($urandom_range(
        max_backpressure, 0
    )) begin
      @(negedge clk);
      if (!axil_rsp.rvalid || axil_rsp.rdata !== held) fail("R changed under backpressure");
    end
    axil_req.rready = 1'b1;
    data = axil_rsp.rdata;
    resp = axil_rsp.rresp;
    @(negedge clk);
    axil_req.rready = 1'b0;
  endtask

  task automatic write_expect(logic [31:0] addr, logic [31:0] data, logic [1:0] expected,
                              logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    checks++;
    if (resp !== expected) begin
      fail($sformatf("write %05h: bresp expected %0d seen %0d", addr, expected, resp));
    end
  endtask

  task automatic read_expect(logic [31:0] addr, logic [31:0] expected,
                             logic [1:0] expected_resp = AxiOkay);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    checks++;
    if (resp !== expected_resp || data !== expected) begin
      fail($sformatf(
           "read %05h: expected %08h/%0d seen %08h/%0d", addr, expected, expected_resp, data, resp
           ));
    end
  endtask

  // Returns in the cycle of the next write handshake
  task automatic wait_write_handshake();
    @(negedge clk);
    while (!(axil_rsp.awready && axil_req.awvalid)) @(negedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER TABLE
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0] addr;
    logic [31:0] reset;
    logic [31:0] writable;   // bits that keep a written value, zero for RO
    bit          read_only;
  } reg_t;

  reg_t regs[$];

  initial begin
    regs.push_back('{32'h00000, 32'h4454_4155, 32'h0, 1});
    regs.push_back('{32'h00004, CapsExpected, 32'h0, 1});
    regs.push_back('{32'h00008, 32'h0, 32'h0, 0});
    regs.push_back('{32'h0000C, 32'h0, 32'h0, 1});
    regs.push_back('{32'h00010, 32'd3564, 32'h0000_0FFF, 0});
    regs.push_back('{32'h00014, 32'd64, 32'h0000_03FF, 0});
    regs.push_back('{32'h00018, 32'h0, 32'h0000_01FF, 0});
    regs.push_back('{32'h0001C, 32'h0, 32'h0000_01FF, 0});
    regs.push_back('{32'h00020, 32'h0, 32'hFFFF_FFFF, 0});
    regs.push_back('{32'h00024, 32'h0, 32'h0000_000F, 0});
    regs.push_back('{32'h00028, 32'h0, 32'h0, 1});
    regs.push_back('{32'h00034, 32'h0, 32'h0007_FFFF, 0});
    regs.push_back('{32'h00038, 32'h0, 32'h0, 1});
    regs.push_back('{32'h0003C, 32'h0, 32'hFFFF_FFFF, 0});
    regs.push_back('{32'h00050, 32'h0, 32'h0000_01FF, 0});
    regs.push_back('{32'h00058, 32'h0, 32'h0000_01FF, 0});
    regs.push_back('{32'h00060, 32'h0, 32'h0000_01FF, 0});
    regs.push_back('{32'h00064, 32'h0, 32'h0000_1FFF, 0});
    regs.push_back('{32'h00068, 32'h0, 32'h0000_003F, 0});
    regs.push_back('{32'h0006C, 32'h0, 32'h0000_3F3F, 0});
    regs.push_back('{32'h00070, 32'h0, 32'h0000_000F, 0});
    regs.push_back('{32'h00074, 32'h0, 32'h0000_0FFF, 0});
    regs.push_back('{32'h00078, 32'h0, 32'h0000_000F, 0});
    regs.push_back('{32'h0007C, 32'h03FF_0000, 32'h03FF_03FF, 0});
    for (int row = 0; row < SumCoefRows; row++) begin
      regs.push_back('{32'h00080 + 4 * row, 32'h0, 32'hFFFF_FFFF, 0});
    end
    regs.push_back('{LinkTest0, 32'h0, LinkTestBits[31:0], 0});
    regs.push_back('{LinkTest1, 32'h0, LinkTestBits[63:32], 0});
    regs.push_back('{ExchTest, 32'h0, 32'h0000_000F, 0});
    regs.push_back('{OutTest, 32'h0, 32'h0000_00FF, 0});
  end

  // ---------------------------------------------------------------------------
  // EXCHANGE REGISTER GROUPS
  // ---------------------------------------------------------------------------

  typedef logic [31:0] group_t[3];

  localparam group_t ExchIdGroup = '{
      32'h00068,
      32'h0006C,
      32'h00070
  };  // REGION_ID, EXCH_ID, EXCH_MASK
  localparam group_t DitauGroup = '{
      32'h00074,
      32'h00078,
      32'h0007C
  };  // DITAU_THR, DITAU_WP, DITAU_DR2
  localparam group_t DitauReset = '{32'h0, 32'h0, 32'h03FF_0000};
  localparam group_t DitauBank1 = '{32'h0000_0ABC, 32'h0000_0009, 32'h0155_02AA};
  localparam group_t GroupZero = '{32'h0, 32'h0, 32'h0};
  localparam dtau_pair_rule_t RuleReset = '{
      thr: 12'h0,
      wp_lead: 2'h0,
      wp_sub: 2'h0,
      dr2_min: 10'h0,
      dr2_max: 10'h3FF
  };

  task automatic write_group(group_t regs, group_t data, logic [1:0] expected);
    foreach (regs[i]) write_expect(regs[i], data[i], expected);
  endtask

  task automatic read_group(group_t regs, group_t expected);
    foreach (regs[i]) read_expect(regs[i], expected[i]);
  endtask

  // EXCH_STATUS and EXCH_COUNT of one lane
  task automatic clear_lane(int lane);
    write_expect(32'h00200 + 8 * lane, 32'h0, AxiOkay);
    write_expect(32'h00204 + 8 * lane, 32'h0, AxiOkay);
  endtask

  task automatic read_lane(int lane, logic [31:0] status, logic [31:0] count);
    read_expect(32'h00200 + 8 * lane, status);
    read_expect(32'h00204 + 8 * lane, count);
  endtask

  task automatic check_exch_outputs(logic [RegionIdBits-1:0] region, logic [RegionIdBits-1:0] below,
                                    logic [RegionIdBits-1:0] above, logic [NumExchLanes-1:0] mask,
                                    string what);
    checks++;
    if (region_id !== region || exch_id[0] !== below || exch_id[1] !== above ||
        exch_mask !== mask) begin
      fail($sformatf(
           "exchange outputs %s: %h %h %h %h", what, region_id, exch_id[0], exch_id[1], exch_mask));
    end
  endtask

  // ---------------------------------------------------------------------------
  // READOUT REGISTERS
  // ---------------------------------------------------------------------------

  localparam logic [31:0] ReadoutCtrl = 32'h000A0;
  localparam logic [31:0] ReadoutStatus = 32'h000A4;
  localparam logic [31:0] ReadoutEvent = 32'h000A8;
  localparam logic [31:0] ReadoutCount[4] = '{32'h000AC, 32'h000B0, 32'h000B4, 32'h000B8};
  localparam dtau_readout_ctrl_t ReadoutCtrlFields = '{
      busy_off: 6'(BusyOffReset),
      busy_on: 6'(BusyOnMax),
      l1a_lat: 10'(L1aLatReset),
      enable: 1'b0
  };
  localparam logic [31:0] ReadoutCtrlReset = {
    2'b0, 6'(BusyOffReset), 2'b0, 6'(BusyOnMax), 2'b0, 10'(L1aLatReset), 4'b0
  };

  // Readout events: the counted ones in the order of their register halves
  // (event e in half e % 2 of count register e / 2), then the strobe event
  localparam int unsigned CountedEvents = 8;
  localparam int unsigned ReadoutEvents = 9;
  localparam int unsigned StrobeEvent = 8;

  typedef int event_counts_t[ReadoutEvents];

  int marks_clear_count = 0;

  always @(posedge clk) begin
    if ($isunknown(readout_marks_clear)) fail("readout_marks_clear_o unknown");
    else if (readout_marks_clear) marks_clear_count++;
  end

  function automatic logic [31:0] ctrl_word(logic enable, int unsigned lat, int unsigned busy_on,
                                            int unsigned busy_off);
    return {2'b0, 6'(busy_off), 2'b0, 6'(busy_on), 2'b0, 10'(lat), 3'b0, enable};
  endfunction

  task automatic set_event(int which, logic value);
    case (which)
      0: readout_status.ev_l1a = value;
      1: readout_status.ev_sent = value;
      2: readout_status.ev_truncated = value;
      3: readout_status.ev_lost = value;
      4: readout_status.ev_no_data = value;
      5: readout_status.ev_skipped = value;
      6: readout_status.ev_sec = value;
      7: readout_status.ev_ded = value;
      default: readout_status.ev_strobe = value;
    endcase
  endtask

  // Event e is high in the first counts[e] cycles
  task automatic pulse_events(event_counts_t counts);
    int longest;
    longest = 0;
    foreach (counts[e]) longest = counts[e] > longest ? counts[e] : longest;
    @(negedge clk);
    for (int i = 0; i < longest; i++) begin
      foreach (counts[e]) set_event(e, i < counts[e]);
      @(negedge clk);
    end
    for (int e = 0; e < ReadoutEvents; e++) set_event(e, 1'b0);
  endtask

  task automatic read_counts(event_counts_t counts);
    for (int r = 0; r < 4; r++) begin
      read_expect(ReadoutCount[r], {16'(counts[2*r+1]), 16'(counts[2*r])});
    end
  endtask

  // Writes READOUT_CTRL and checks the response, the value read back and the
  // output against the value the register must hold afterwards
  task automatic ctrl_expect(logic [31:0] data, logic [1:0] resp, logic [31:0] held);
    dtau_readout_ctrl_t fields;
    fields = '{
        busy_off: held[29:24],
        busy_on: held[21:16],
        l1a_lat: held[13:4],
        enable: held[0]
    };
    write_expect(ReadoutCtrl, data, resp);
    read_expect(ReadoutCtrl, held);
    checks++;
    if (readout_ctrl !== fields) begin
      fail($sformatf("readout_ctrl_o after a write of %08h: %h", data, readout_ctrl));
    end
  endtask

  task automatic test_readout_ctrl();
    logic [31:0] held;
    int marks_before;
    marks_before = marks_clear_count;
    held = ReadoutCtrlReset;
    ctrl_expect(ctrl_word(1'b0, L1aLatReset, BusyOnMax, BusyOffReset), AxiOkay, held);

    // L1A_LAT at and one step beyond each bound
    held = ctrl_word(1'b1, L1aLatMin, 1, 1);
    ctrl_expect(held, AxiOkay, held);
    ctrl_expect(ctrl_word(1'b1, L1aLatMin - 1, 1, 1), AxiSlvErr, held);
    ctrl_expect(ctrl_word(1'b0, 0, 1, 1), AxiSlvErr, held);
    held = ctrl_word(1'b0, L1aLatMax, BusyOnMax, BusyOnMax);
    ctrl_expect(held, AxiOkay, held);
    ctrl_expect(ctrl_word(1'b1, L1aLatMax + 1, BusyOnMax, BusyOnMax), AxiSlvErr, held);
    ctrl_expect(ctrl_word(1'b1, 1023, BusyOnMax, 1), AxiSlvErr, held);

    // BUSY_ON from 1 to Fp - K
    ctrl_expect(ctrl_word(1'b1, 40, 0, 0), AxiSlvErr, held);
    ctrl_expect(ctrl_word(1'b1, 40, 0, 1), AxiSlvErr, held);
    held = ctrl_word(1'b1, 40, 1, 1);
    ctrl_expect(held, AxiOkay, held);
    held = ctrl_word(1'b0, 41, BusyOnMax, 1);
    ctrl_expect(held, AxiOkay, held);
    ctrl_expect(ctrl_word(1'b1, 42, BusyOnMax + 1, 1), AxiSlvErr, held);
    ctrl_expect(ctrl_word(1'b1, 42, 63, 1), AxiSlvErr, held);

    // BUSY_OFF from 1 to BUSY_ON
    ctrl_expect(ctrl_word(1'b1, 43, BusyOnMax, 0), AxiSlvErr, held);
    held = ctrl_word(1'b1, 43, BusyOnMax, BusyOnMax);
    ctrl_expect(held, AxiOkay, held);
    ctrl_expect(ctrl_word(1'b0, 44, BusyOnMax, BusyOnMax + 1), AxiSlvErr, held);
    ctrl_expect(ctrl_word(1'b0, 44, 1, 2), AxiSlvErr, held);
    held = ctrl_word(1'b0, 44, 1, 1);
    ctrl_expect(held, AxiOkay, held);

    // Reserved bits are dropped, a partial strobe changes nothing
    held = ctrl_word(1'b1, 100, BusyOnMax, 1);
    ctrl_expect(held | 32'hC0C0_C00E, AxiOkay, held);
    write_expect(ReadoutCtrl, ReadoutCtrlReset, AxiSlvErr, 4'h7);
    write_expect(ReadoutCtrl, ReadoutCtrlReset, AxiSlvErr, 4'h0);
    read_expect(ReadoutCtrl, held);

    // Not shadowed: written during a pending commit and read the same in both banks
    @(negedge clk);
    timing_status.commit_pending = 1'b1;
    held = ctrl_word(1'b1, 7, 1, 1);
    ctrl_expect(held, AxiOkay, held);
    @(negedge clk);
    timing_status.commit_pending = 1'b0;
    timing_status.active_bank = 1'b1;
    read_expect(ReadoutCtrl, held);
    @(negedge clk);
    timing_status.active_bank = 1'b0;

    // A read taken with a write returns the old value
    begin
      logic [31:0] data;
      logic [ 1:0] rresp;
      logic [ 1:0] bresp;
      fork
        axi_write(ReadoutCtrl, ReadoutCtrlReset, 4'hF, bresp);
        axi_read(ReadoutCtrl, data, rresp);
      join
      checks++;
      if (data !== held || rresp !== AxiOkay || bresp !== AxiOkay) begin
        fail($sformatf("READOUT_CTRL read with its write %08h", data));
      end
    end
    ctrl_expect(ReadoutCtrlReset, AxiOkay, ReadoutCtrlReset);
    if (marks_clear_count != marks_before) fail("READOUT_CTRL writes cleared the marks");
  endtask

  task automatic test_readout_status();
    int marks_before;

    // Occupancies, marks, busy and not synchronised at their bits
    @(negedge clk);
    readout_status.payload_occ = 6'd16;
    readout_status.desc_occ = 6'd32;
    readout_status.payload_high = 6'd5;
    readout_status.desc_high = 6'd63;
    readout_status.busy = 1'b1;
    readout_status.not_sync = 1'b0;
    read_expect(ReadoutStatus, 32'h7F05_2010);
    readout_status.payload_occ = 6'd1;
    readout_status.desc_occ = 6'd2;
    readout_status.payload_high = 6'd42;
    readout_status.desc_high = 6'd0;
    readout_status.busy = 1'b0;
    readout_status.not_sync = 1'b1;
    read_expect(ReadoutStatus, 32'h802A_0201);

    // Event number and pending gap bit
    readout_status.next_event  = 24'hABCDEF;
    readout_status.gap_pending = 1'b1;
    read_expect(ReadoutEvent, 32'h80AB_CDEF);
    readout_status.next_event  = 24'hFFFFFF;
    readout_status.gap_pending = 1'b0;
    read_expect(ReadoutEvent, 32'h00FF_FFFF);
    readout_status.next_event = 24'h000001;
    read_expect(ReadoutEvent, 32'h0000_0001);

    // READOUT_EVENT is read only and clears nothing
    marks_before = marks_clear_count;
    write_expect(ReadoutEvent, 32'hFFFF_FFFF, AxiSlvErr);
    write_expect(ReadoutEvent, 32'h0, AxiSlvErr);
    read_expect(ReadoutEvent, 32'h0000_0001);
    if (marks_clear_count != marks_before) fail("READOUT_EVENT write cleared the marks");

    // A write clears the marks once, in the cycle after its handshake
    fork
      write_expect(ReadoutStatus, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        checks++;
        if (readout_marks_clear !== 1'b0) fail("marks clear in the write handshake cycle");
        @(negedge clk);
        checks++;
        if (readout_marks_clear !== 1'b1) fail("marks clear not in the cycle after the handshake");
      end
    join
    checks++;
    if (marks_clear_count != marks_before + 1) begin
      fail($sformatf("READOUT_STATUS write gave %0d marks clears", marks_clear_count - marks_before
           ));
    end
    write_expect(ReadoutStatus, 32'hFFFF_FFFF, AxiOkay);
    if (marks_clear_count != marks_before + 2) fail("second READOUT_STATUS write");

    // A partial strobe is refused and clears nothing
    write_expect(ReadoutStatus, 32'h0, AxiSlvErr, 4'hE);
    if (marks_clear_count != marks_before + 2)
      fail("READOUT_STATUS refused write cleared the marks");
    read_expect(ReadoutStatus, 32'h802A_0201);
    read_expect(ReadoutCtrl, ReadoutCtrlReset);
    readout_status = '0;
    read_expect(ReadoutStatus, 32'h0);
    read_expect(ReadoutEvent, 32'h0);
  endtask

  task automatic test_readout_counts();
    event_counts_t counts;
    event_counts_t zero;
    int marks_before;
    marks_before = marks_clear_count;
    zero = '{default: 0};

    // Each event counts in its own half
    counts = '{3, 5, 7, 9, 11, 13, 15, 17, 19};
    pulse_events(counts);
    read_counts(counts);
    read_expect(32'h00030, 32'h0007_0000);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);

    // A write clears its own register only
    for (int r = 0; r < 4; r++) begin
      write_expect(ReadoutCount[r], 32'hFFFF_FFFF, AxiOkay);
      counts[2*r]   = 0;
      counts[2*r+1] = 0;
      read_counts(counts);
    end

    // An increment in the cycle of the clear wins and reads 1, the other half reads 0
    for (int e = 0; e < CountedEvents; e++) begin
      event_counts_t primed;
      primed = zero;
      primed[e] = 4;
      primed[e^1] = 6;
      pulse_events(primed);
      read_counts(primed);
      fork
        write_expect(ReadoutCount[e/2], 32'h0, AxiOkay);
        begin
          wait_write_handshake();
          set_event(e, 1'b1);
          @(negedge clk);
          set_event(e, 1'b0);
        end
      join
      counts = zero;
      counts[e] = 1;
      read_counts(counts);
      write_expect(ReadoutCount[e/2], 32'h0, AxiOkay);
    end

    // An increment in the cycle after the clear adds to 0
    counts = zero;
    counts[2] = 2;
    pulse_events(counts);
    fork
      write_expect(ReadoutCount[1], 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        @(negedge clk);
        readout_status.ev_truncated = 1'b1;
        @(negedge clk);
        readout_status.ev_truncated = 1'b0;
      end
    join
    counts[2] = 1;
    read_counts(counts);
    write_expect(ReadoutCount[1], 32'h0, AxiOkay);

    // A read taken with the clear returns the old count
    counts = zero;
    counts[6] = 12;
    counts[7] = 1;
    pulse_events(counts);
    begin
      logic [31:0] data;
      logic [ 1:0] rresp;
      logic [ 1:0] bresp;
      fork
        axi_write(ReadoutCount[3], 32'h0, 4'hF, bresp);
        axi_read(ReadoutCount[3], data, rresp);
      join
      checks++;
      if (data !== {16'd1, 16'd12} || rresp !== AxiOkay || bresp !== AxiOkay) begin
        fail($sformatf("READOUT_ECC_COUNT read with its clear %08h", data));
      end
    end
    read_counts(zero);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);

    // A partial strobe clears nothing
    counts = '{1, 1, 1, 0, 1, 1, 1, 0, 0};
    pulse_events(counts);
    for (int r = 0; r < 4; r++) write_expect(ReadoutCount[r], 32'h0, AxiSlvErr, 4'h3);
    read_counts(counts);
    for (int r = 0; r < 4; r++) write_expect(ReadoutCount[r], 32'h0, AxiOkay);

    // Every count saturates at 65,535
    counts = '{default: 65_534};
    counts[StrobeEvent] = 0;
    pulse_events(counts);
    read_counts(counts);
    counts = '{default: 3};
    counts[StrobeEvent] = 0;
    pulse_events(counts);
    counts = '{default: 65_535};
    read_counts(counts);

    // A saturated count cleared with an increment reads 1
    fork
      write_expect(ReadoutCount[0], 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        readout_status.ev_sent = 1'b1;
        @(negedge clk);
        readout_status.ev_sent = 1'b0;
      end
    join
    read_expect(ReadoutCount[0], 32'h0001_0000);
    for (int r = 0; r < 4; r++) write_expect(ReadoutCount[r], 32'h0, AxiOkay);
    read_counts(zero);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
    read_expect(32'h00030, 32'h0);
    if (marks_clear_count != marks_before) fail("count clears cleared the marks");
  endtask

  task automatic test_readout_sticky();
    event_counts_t counts;
    event_counts_t zero;
    zero = '{default: 0};
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);

    // Lost L1A, strobe out of phase and uncorrectable pair set bits 16 to 18
    counts = zero;
    counts[3] = 1;
    pulse_events(counts);
    read_expect(32'h00030, 32'h0001_0000);
    counts = zero;
    counts[StrobeEvent] = 1;
    pulse_events(counts);
    read_expect(32'h00030, 32'h0003_0000);
    counts = zero;
    counts[7] = 1;
    pulse_events(counts);
    read_expect(32'h00030, 32'h0007_0000);

    // Write 1 clears, write 0 keeps
    write_expect(32'h00030, 32'h0, AxiOkay);
    read_expect(32'h00030, 32'h0007_0000);
    write_expect(32'h00030, 32'h0002_0000, AxiOkay);
    read_expect(32'h00030, 32'h0005_0000);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
    read_expect(32'h00030, 32'h0);

    // The other readout events set no bit
    counts = '{1, 1, 1, 0, 1, 1, 1, 0, 0};
    pulse_events(counts);
    read_expect(32'h00030, 32'h0);
    for (int r = 0; r < 4; r++) write_expect(ReadoutCount[r], 32'h0, AxiOkay);

    // A set in the cycle of its clear wins
    for (int i = 0; i < 3; i++) begin
      int          e;
      logic [31:0] bit_value;
      e = i == 0 ? 3 : i == 1 ? StrobeEvent : 7;
      bit_value = 32'h1 << (16 + i);
      counts = zero;
      counts[e] = 1;
      pulse_events(counts);
      fork
        write_expect(32'h00030, bit_value, AxiOkay);
        begin
          wait_write_handshake();
          set_event(e, 1'b1);
          @(negedge clk);
          set_event(e, 1'b0);
        end
      join
      read_expect(32'h00030, bit_value);
      write_expect(32'h00030, bit_value, AxiOkay);
      read_expect(32'h00030, 32'h0);
    end
    for (int r = 0; r < 4; r++) write_expect(ReadoutCount[r], 32'h0, AxiOkay);

    // Each bit raises the interrupt through its own enable only
    for (int i = 0; i < 3; i++) begin
      int e;
      e = i == 0 ? 3 : i == 1 ? StrobeEvent : 7;
      write_expect(32'h00034, 32'h1 << (16 + (i + 1) % 3), AxiOkay);
      counts = zero;
      counts[e] = 1;
      pulse_events(counts);
      wait_cycles(2);
      if (irq !== 1'b0) fail($sformatf("irq from readout bit %0d with its enable off", 16 + i));
      write_expect(32'h00034, 32'h1 << (16 + i), AxiOkay);
      wait_cycles(2);
      if (irq !== 1'b1) fail($sformatf("irq not raised by readout bit %0d", 16 + i));
      write_expect(32'h00030, 32'h1 << (16 + i), AxiOkay);
      wait_cycles(2);
      if (irq !== 1'b0) fail($sformatf("irq after clearing readout bit %0d", 16 + i));
      write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
    end
    write_expect(32'h00034, 32'h0, AxiOkay);
    for (int r = 0; r < 4; r++) write_expect(ReadoutCount[r], 32'h0, AxiOkay);
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------

  task automatic clear_inputs();
    axil_req = '0;
    timing_status = '0;
    lane_status = '0;
    exch_status = '0;
    lut_status = '0;
    drop = '0;
    eg_drop = '0;
    jet_drop = '0;
    readout_status = '0;
    prbs_status = '0;
    exch_prbs_status = '0;
  endtask

  task automatic clear_counts();
    for (int link = 0; link < NumLinks; link++) write_expect(32'h00100 + 4 * link, 32'h0, AxiOkay);
    write_expect(32'h00040, 32'h0, AxiOkay);
    write_expect(32'h00044, 32'h0, AxiOkay);
    write_expect(32'h00048, 32'h0, AxiOkay);
    write_expect(32'h00054, 32'h0, AxiOkay);
    write_expect(32'h0005C, 32'h0, AxiOkay);
    for (int lane = 0; lane < NumExchLanes; lane++) clear_lane(lane);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) read_expect(regs[i].addr, regs[i].reset);
    read_expect(32'h00030, 32'h0);
    read_expect(32'h00040, 32'h0);
    read_expect(32'h00044, 32'h0);
    read_expect(32'h00048, 32'h0);
    read_expect(32'h00054, 32'h0);
    read_expect(32'h0005C, 32'h0);
    for (int link = 0; link < NumLinks; link++) read_expect(32'h00100 + 4 * link, 32'h0);
    for (int lane = 0; lane < NumExchLanes; lane++) read_lane(lane, 32'h0, 32'h0);
    read_expect(ReadoutCtrl, ReadoutCtrlReset);
    read_expect(ReadoutStatus, 32'h0);
    read_expect(ReadoutEvent, 32'h0);
    for (int r = 0; r < 4; r++) read_expect(ReadoutCount[r], 32'h0);
    checks++;
    if (readout_ctrl !== ReadoutCtrlFields) begin
      fail($sformatf("readout_ctrl_o after reset: %h", readout_ctrl));
    end
    for (int bank = 0; bank < 2; bank++) check_rule(bank, RuleReset, "after reset");
    read_expect(OutTestInject, 32'h0);
    for (int word = 0; word < 4; word++) begin
      for (int lane = 0; lane < NumLinks; lane++) read_expect(prbs_addr(0, lane, word), 32'h0);
      for (int lane = 0; lane < NumExchLanes; lane++) read_expect(prbs_addr(1, lane, word), 32'h0);
    end
    checks++;
    if (link_test !== '0 || exch_test !== '0 || out_test !== '0 || out_inject !== '0 ||
        prbs_clear !== '0 || exch_prbs_clear !== '0) begin
      fail("link test outputs after reset");
    end
    if (eg_thr !== '0) fail("eg_thr_o after reset");
    if (jet_thr !== '0) fail("jet_thr_o after reset");
    if (sum_thr !== '0 || ht_thr !== '0 || sum_coef !== '0) fail("sums outputs after reset");
    if (orbit_len !== 12'd3564 || release_lat !== 10'd64) fail("timing outputs after reset");
    if (irq !== 1'b0 || relock !== 1'b0 || commit_valid !== 1'b0) fail("pulses after reset");
  endtask

  task automatic test_access_types();
    logic [31:0] value;
    foreach (regs[i]) begin
      if (regs[i].addr == 32'h00010) continue;
      if (regs[i].addr == 32'h0003C) continue;
      if (regs[i].read_only) begin
        write_expect(regs[i].addr, 32'hFFFF_FFFF, AxiSlvErr);
        read_expect(regs[i].addr, regs[i].reset);
      end else begin
        write_expect(regs[i].addr, 32'hFFFF_FFFF, AxiOkay);
        read_expect(regs[i].addr, regs[i].writable);
        write_expect(regs[i].addr, 32'h0, AxiOkay);
        read_expect(regs[i].addr, 32'h0);
        if (regs[i].reset != 32'h0) write_expect(regs[i].addr, regs[i].reset, AxiOkay);
      end
    end

    // Orbit length range
    write_expect(32'h00010, 32'd16, AxiOkay);
    read_expect(32'h00010, 32'd16);
    write_expect(32'h00010, 32'd4095, AxiOkay);
    read_expect(32'h00010, 32'd4095);
    write_expect(32'h00010, 32'd15, AxiSlvErr);
    write_expect(32'h00010, 32'd4096, AxiSlvErr);
    write_expect(32'h00010, 32'hFFFF_FFFF, AxiSlvErr);
    read_expect(32'h00010, 32'd4095);
    if (orbit_len !== 12'd4095) fail("orbit_len_o");
    write_expect(32'h00010, 32'd3564, AxiOkay);
    write_expect(32'h00014, 32'd100, AxiOkay);
    if (release_lat !== 10'd100) fail("release_lat_o");

    // Relock pulse, one cycle
    fork
      write_expect(32'h00008, 32'h1, AxiOkay);
      begin
        int seen = 0;
        repeat (30) begin
          @(negedge clk);
          seen += relock;
        end
        if (seen != 1) fail($sformatf("relock pulse %0d cycles", seen));
      end
    join
    read_expect(32'h00008, 32'h0);

    // LUT_COMMIT pulse and value
    fork
      write_expect(32'h0003C, 32'h1234_5678, AxiOkay);
      begin
        int seen = 0;
        repeat (30) begin
          @(negedge clk);
          if (commit_valid) begin
            seen++;
            if (commit_orbit !== 32'h1234_5678) fail("commit_orbit_o");
          end
        end
        if (seen != 1) fail($sformatf("commit pulse %0d cycles", seen));
      end
    join
    read_expect(32'h0003C, 32'h1234_5678);

    // Write-clears registers accept a write
    write_expect(32'h00040, 32'h0, AxiOkay);
    write_expect(32'h00044, 32'h0, AxiOkay);
    write_expect(32'h00048, 32'h0, AxiOkay);
    write_expect(32'h00054, 32'h0, AxiOkay);
    write_expect(32'h0005C, 32'h0, AxiOkay);
    write_expect(32'h00100, 32'h0, AxiOkay);
  endtask

  task automatic test_slverr();
    logic [31:0] unmapped[$] = '{
        32'h0000_002C,
        32'h0000_0069,
        32'h0000_006E,
        32'h0000_007F,
        32'h0000_00A2,
        32'h0000_00BC,
        32'h0000_00D4,
        32'h0000_00D8,
        32'h0000_00C2,
        32'h0000_0401,
        32'h0000_040E,
        32'h0000_0400 + 16 * NumLinks,
        32'h0000_040C + 16 * NumLinks,
        32'h0000_07FC,
        32'h0000_0840,
        32'h0000_084C,
        32'h0000_0BFC,
        32'h0000_0C00,
        32'h0000_00FC,
        32'h0000_0100 + 4 * NumLinks,
        32'h0000_01FC,
        32'h0000_0201,
        32'h0000_0206,
        32'h0000_021B,
        32'h0000_0220,
        32'h0000_0224,
        32'h0000_0228,
        32'h0000_02FC,
        32'h0000_0300,
        32'h0000_0FFC,
        32'h0000_9000,
        32'h0001_2000,
        32'h0001_8000,
        32'h0001_FFFC
    };
    foreach (unmapped[i]) begin
      write_expect(unmapped[i], 32'h1, AxiSlvErr);
      read_expect(unmapped[i], 32'h0, AxiSlvErr);
    end

    // LUT addresses past the build's LUT size
    read_expect(32'h0000_1000 + 4 * (1 << cal_addr_bits(Cfg)), 32'h0, cal_addr_bits(Cfg
                ) < 10 ? AxiSlvErr : AxiOkay);
    if (iso_addr_bits(Cfg) < 11)
      read_expect(32'h0000_2000 + 4 * (1 << iso_addr_bits(Cfg)), 32'h0, AxiSlvErr);

    // Strobes other than 0xF change nothing
    write_expect(32'h00018, 32'h55, AxiSlvErr, 4'h7);
    write_expect(32'h00018, 32'h55, AxiSlvErr, 4'h0);
    read_expect(32'h00018, 32'h0);

    // Options that are not built
    if (!Cfg.HasPileup) begin
      write_expect(32'h0000_4000, 32'h1, AxiSlvErr);
      read_expect(32'h0000_4000, 32'h0, AxiSlvErr);
      read_expect(32'h0000_8000, 32'h0, AxiSlvErr);
    end else begin
      // |ieta| bin past the grid is unmapped
      read_expect(32'h0000_4000 + 4 * (Cfg.GridCols / 2), 32'h0, AxiSlvErr);
      read_expect(32'h0000_4000 + 4 * 32 * 8, 32'h0, AxiSlvErr);
    end
    if (!Cfg.HasSpy) begin
      write_expect(32'h0000_004C, 32'h1, AxiSlvErr);
      read_expect(32'h0000_004C, 32'h0, AxiSlvErr);
      read_expect(32'h0002_0000, 32'h0, AxiSlvErr);
    end else begin
      read_expect(32'h0002_0000 + 4 * 290, 32'h0, AxiSlvErr);
      read_expect(32'h0002_0000 + 4 * (8 * NumLinks), 32'h0,
                  8 * NumLinks < 288 ? AxiSlvErr : AxiOkay);
    end
    if (win_count[PileupWin] != 0 && !Cfg.HasPileup) fail("pile-up window forwarded");
    if (win_count[SpyWin] != 0 && !Cfg.HasSpy) fail("spy window forwarded");

    // E/gamma windows past the build's LUT sizes and the gaps behind them
    begin
      int shape_before;
      int hoe_before;
      shape_before = win_count[EgShapeWin];
      hoe_before   = win_count[EgHoeWin];
      if (EgShapeWords < 2048) begin
        write_expect(32'h0000_A000 + 4 * EgShapeWords, 32'h1, AxiSlvErr);
        read_expect(32'h0000_A000 + 4 * EgShapeWords, 32'h0, AxiSlvErr);
        read_expect(32'h0000_BFFC, 32'h0, AxiSlvErr);
        read_expect(32'h0000_C000 + 4 * EgShapeWords, 32'h0, AxiSlvErr);
        read_expect(32'h0000_DFFC, 32'h0, AxiSlvErr);
      end
      write_expect(32'h0000_E000 + 4 * EgHoeWords, 32'h1, AxiSlvErr);
      read_expect(32'h0000_E000 + 4 * EgHoeWords, 32'h0, AxiSlvErr);
      read_expect(32'h0000_EFFC, 32'h0, AxiSlvErr);
      write_expect(32'h0000_F000 + 4 * EgHoeWords, 32'h1, AxiSlvErr);
      read_expect(32'h0000_F000 + 4 * EgHoeWords, 32'h0, AxiSlvErr);
      read_expect(32'h0000_FFFC, 32'h0, AxiSlvErr);
      if (win_count[EgShapeWin] != shape_before || win_count[EgHoeWin] != hoe_before) begin
        fail("unmapped e/gamma address forwarded");
      end

      // The last word of each is mapped
      read_expect(32'h0000_A000 + 4 * (EgShapeWords - 1), 32'h0);
      read_expect(32'h0000_C000 + 4 * (EgShapeWords - 1), 32'h0);
      read_expect(32'h0000_E000 + 4 * (EgHoeWords - 1), 32'h0);
      read_expect(32'h0000_F000 + 4 * (EgHoeWords - 1), 32'h0);
      if (win_count[EgShapeWin] != shape_before + 2 || win_count[EgHoeWin] != hoe_before + 2) begin
        fail("e/gamma window read not forwarded");
      end
    end

    // Jet windows past the build's LUT size and the gaps behind them
    begin
      int jet_before;
      jet_before = win_count[JetWin];
      write_expect(32'h0001_0000 + 4 * JetWords, 32'h1, AxiSlvErr);
      read_expect(32'h0001_0000 + 4 * JetWords, 32'h0, AxiSlvErr);
      read_expect(32'h0001_0FFC, 32'h0, AxiSlvErr);
      write_expect(32'h0001_1000 + 4 * JetWords, 32'h1, AxiSlvErr);
      read_expect(32'h0001_1000 + 4 * JetWords, 32'h0, AxiSlvErr);
      read_expect(32'h0001_1FFC, 32'h0, AxiSlvErr);
      if (win_count[JetWin] != jet_before) fail("unmapped jet address forwarded");

      // First and last words are mapped, also above the decoded address bits
      read_expect(32'h0001_0000, 32'h0);
      read_expect(32'h0001_0000 + 4 * (JetWords - 1), 32'h0);
      read_expect(32'h0001_1000 + 4 * (JetWords - 1), 32'h0);
      read_expect(32'hFFFC_0000 + 32'h0001_1000, 32'h0);
      if (win_count[JetWin] != jet_before + 4) fail("jet window read not forwarded");
    end

    // Commit pending refuses shadowed writes and LUT_COMMIT
    @(negedge clk);
    timing_status.commit_pending = 1'b1;
    write_expect(32'h00018, 32'h11, AxiSlvErr);
    write_expect(32'h0001C, 32'h11, AxiSlvErr);
    write_expect(32'h00020, 32'h11, AxiSlvErr);
    write_expect(32'h00024, 32'h1, AxiSlvErr);
    write_expect(32'h0003C, 32'h9, AxiSlvErr);
    write_expect(32'h0000_1004, 32'h11, AxiSlvErr);
    write_expect(32'h0000_2004, 32'h11, AxiSlvErr);
    write_expect(32'h00050, 32'h11, AxiSlvErr);
    write_expect(32'h0000_A004, 32'h11, AxiSlvErr);
    write_expect(32'h0000_E004, 32'h11, AxiSlvErr);
    write_expect(32'h00058, 32'h11, AxiSlvErr);
    write_expect(32'h0001_0004, 32'h11, AxiSlvErr);
    write_group(DitauGroup, '{32'h11, 32'h5, 32'h0010_0002}, AxiSlvErr);
    if (shadow_mem[EgShapeWin].exists(1) || shadow_mem[EgHoeWin].exists(1)) begin
      fail("e/gamma shadow write during a pending commit");
    end
    if (shadow_mem[JetWin].exists(1)) fail("jet shadow write during a pending commit");
    if (jet_thr !== '0) fail("jet_thr_o written during a pending commit");
    read_expect(32'h00038, 32'h2);
    read_expect(32'h0000_1004, 32'h0);
    read_expect(32'h0000_A004, 32'h0);
    read_expect(32'h0000_E004, 32'h0);
    read_expect(32'h0001_0004, 32'h0);
    read_expect(32'h0001_1004, 32'h0);
    write_expect(32'h00034, 32'h1, AxiOkay);
    write_expect(32'h00034, 32'h0, AxiOkay);
    @(negedge clk);
    timing_status.commit_pending = 1'b0;
    read_expect(32'h00018, 32'h0);
    read_expect(32'h00050, 32'h0);
    read_expect(32'h00058, 32'h0);
    read_group(DitauGroup, DitauReset);
    read_expect(32'h0003C, 32'h1234_5678);

    // Pending raised by the timing unit after a commit refuses the next one
    write_expect(32'h0003C, 32'h20, AxiOkay);
    fork
      write_expect(32'h0003C, 32'h21, AxiSlvErr);
      begin
        @(negedge clk);
        timing_status.commit_pending = 1'b1;
      end
    join
    timing_status.commit_pending = 1'b0;
    read_expect(32'h0003C, 32'h20);

    // Active windows are read only, window errors read 0
    write_expect(32'h0000_5000, 32'h1, AxiSlvErr);
    write_expect(32'h0000_6000, 32'h1, AxiSlvErr);
    read_expect(32'h0000_1000 + 4 * error_word, 32'h0, AxiSlvErr);
    write_expect(32'h0000_2000 + 4 * error_word, 32'h1, AxiSlvErr);
    write_expect(32'h0000_C000, 32'h1, AxiSlvErr);
    write_expect(32'h0000_F000, 32'h1, AxiSlvErr);
    if (shadow_mem[EgShapeWin].exists(0) || shadow_mem[EgHoeWin].exists(0)) begin
      fail("e/gamma active window written");
    end
    read_expect(32'h0000_A000 + 4 * error_word, 32'h0, AxiSlvErr);
    write_expect(32'h0000_A000 + 4 * error_word, 32'h1, AxiSlvErr);
    if (error_word < EgHoeWords) begin
      read_expect(32'h0000_F000 + 4 * error_word, 32'h0, AxiSlvErr);
      write_expect(32'h0000_E000 + 4 * error_word, 32'h1, AxiSlvErr);
    end

    // Jet active window is read only, and an uncorrectable word reads 0
    write_expect(32'h0001_1000, 32'h1, AxiSlvErr);
    write_expect(32'h0001_1000 + 4 * (JetWords - 1), 32'h1, AxiSlvErr);
    if (shadow_mem[JetWin].exists(0) || shadow_mem[JetWin].exists(JetWords - 1)) begin
      fail("jet active window written");
    end
    read_expect(32'h0001_0000 + 4 * jet_error_word, 32'h0, AxiSlvErr);
    read_expect(32'h0001_1000 + 4 * jet_error_word, 32'h0, AxiSlvErr);
    write_expect(32'h0001_0000 + 4 * jet_error_word, 32'h1, AxiSlvErr);
  endtask

  task automatic test_sticky();
    logic [31:0] all_set;
    all_set = 32'h1FF;

    // Every source sets its bit
    @(negedge clk);
    timing_status.ev_bc0_error = 1'b1;
    lane_status[NumLinks-1].ev_crc = 1'b1;
    lane_status[0].ev_framing = 1'b1;
    lane_status[1].ev_id = 1'b1;
    lane_status[2].ev_bx = 1'b1;
    lane_status[3].ev_window = 1'b1;
    lane_status[0].ev_down = 1'b1;
    lut_status.ev_ded = 1'b1;
    drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd2};
    @(negedge clk);
    clear_inputs();
    read_expect(32'h00030, all_set);

    // Write 1 clears, write 0 keeps
    write_expect(32'h00030, 32'h0, AxiOkay);
    read_expect(32'h00030, all_set);
    write_expect(32'h00030, 32'h0F0, AxiOkay);
    read_expect(32'h00030, 32'h10F);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
    read_expect(32'h00030, 32'h0);

    // A masked lane counts but sets no sticky bit
    write_expect(32'h00104, 32'h0, AxiOkay);
    @(negedge clk);
    lane_status[1].masked = 1'b1;
    lane_status[1].ev_crc = 1'b1;
    @(negedge clk);
    lane_status[1] = '0;
    read_expect(32'h00030, 32'h0);
    read_expect(32'h00104, 32'h10);
    write_expect(32'h00104, 32'h0, AxiOkay);

    // Overflow needs a non-zero count
    @(negedge clk);
    drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd0};
    @(negedge clk);
    drop = '0;
    read_expect(32'h00030, 32'h0);

    // E/gamma sort overflow sets the overflow bit, its pre-sort count does not
    @(negedge clk);
    eg_drop = '{valid: 1'b1, presort: 7'd9, sort: 5'd0};
    @(negedge clk);
    eg_drop = '{valid: 1'b0, presort: 7'd0, sort: 5'd3};
    @(negedge clk);
    eg_drop = '0;
    read_expect(32'h00030, 32'h0);
    @(negedge clk);
    eg_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd1};
    @(negedge clk);
    eg_drop = '0;
    read_expect(32'h00030, 32'h100);
    write_expect(32'h00030, 32'h100, AxiOkay);
    read_expect(32'h00030, 32'h0);

    // So does a jet sort overflow, but not a zero count or a count without valid
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd0};
    @(negedge clk);
    jet_drop = '{valid: 1'b0, presort: 7'd0, sort: 5'd4};
    @(negedge clk);
    jet_drop = '0;
    read_expect(32'h00030, 32'h0);
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd1};
    @(negedge clk);
    jet_drop = '0;
    read_expect(32'h00030, 32'h100);

    // A jet overflow in the cycle of the clear keeps the bit
    fork
      write_expect(32'h00030, 32'h100, AxiOkay);
      begin
        wait_write_handshake();
        jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd2};
        @(negedge clk);
        jet_drop = '0;
      end
    join
    read_expect(32'h00030, 32'h100);
    write_expect(32'h00030, 32'h100, AxiOkay);
    read_expect(32'h00030, 32'h0);

    // Hardware set in the cycle of the clear wins
    @(negedge clk);
    timing_status.ev_bc0_error = 1'b1;
    @(negedge clk);
    timing_status.ev_bc0_error = 1'b0;
    fork
      write_expect(32'h00030, 32'h1, AxiOkay);
      begin
        wait_write_handshake();
        timing_status.ev_bc0_error = 1'b1;
        @(negedge clk);
        timing_status.ev_bc0_error = 1'b0;
      end
    join
    read_expect(32'h00030, 32'h1);
    write_expect(32'h00030, 32'h1, AxiOkay);
    read_expect(32'h00030, 32'h0);

    // Interrupt follows enabled sticky bits
    write_expect(32'h00034, 32'h080, AxiOkay);
    @(negedge clk);
    lut_status.ev_ded = 1'b1;
    @(negedge clk);
    lut_status.ev_ded = 1'b0;
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq not raised");
    write_expect(32'h00034, 32'h000, AxiOkay);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq with enable off");
    write_expect(32'h00034, 32'h080, AxiOkay);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq not raised again");
    write_expect(32'h00030, 32'h080, AxiOkay);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq after clear");
    write_expect(32'h00034, 32'h000, AxiOkay);
  endtask

  task automatic test_counters();
    int link;
    link = NumLinks > 5 ? 5 : NumLinks - 1;
    clear_counts();

    // Counts per class, state and window flag pass through
    @(negedge clk);
    for (int i = 0; i < 300; i++) begin
      lane_status[link].ev_crc = 1'b1;
      lane_status[link].ev_bx = i < 7;
      lane_status[link].ev_framing = i < 255;
      lane_status[link].ev_id = i < 20;
      @(negedge clk);
    end
    lane_status[link] = '0;
    lane_status[link].state = LinkUp;
    lane_status[link].out_of_window = 1'b1;
    read_expect(32'h00100 + 4 * link, {4'hF, 8'hFF, 8'd7, 8'hFF, 4'b0110});

    // Clear with an increment in the same cycle reads 1
    fork
      write_expect(32'h00100 + 4 * link, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        lane_status[link].ev_crc = 1'b1;
        @(negedge clk);
        lane_status[link].ev_crc = 1'b0;
      end
    join
    read_expect(32'h00100 + 4 * link, {4'h0, 8'h0, 8'd0, 8'h01, 4'b0110});
    write_expect(32'h00100 + 4 * link, 32'h0, AxiOkay);
    read_expect(32'h00100 + 4 * link, {28'h0, 4'b0110});
    lane_status[link] = '0;

    // Other links untouched
    read_expect(32'h00100, 32'h0);

    // LUT error counts
    @(negedge clk);
    repeat (3) begin
      lut_status.ev_sec = 1'b1;
      @(negedge clk);
    end
    lut_status.ev_sec = 1'b0;
    lut_status.ev_ded = 1'b1;
    @(negedge clk);
    lut_status.ev_ded = 1'b0;
    read_expect(32'h00040, {16'd1, 16'd3});
    fork
      write_expect(32'h00040, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        lut_status.ev_sec = 1'b1;
        @(negedge clk);
        lut_status.ev_sec = 1'b0;
      end
    join
    read_expect(32'h00040, {16'd0, 16'd1});
    write_expect(32'h00040, 32'h0, AxiOkay);
    read_expect(32'h00040, 32'h0);

    // Drop sums
    @(negedge clk);
    drop = '{valid: 1'b1, presort: 7'd100, sort: 5'd31};
    @(negedge clk);
    drop = '{valid: 1'b0, presort: 7'd100, sort: 5'd31};
    @(negedge clk);
    drop = '{valid: 1'b1, presort: 7'd5, sort: 5'd1};
    @(negedge clk);
    drop = '0;
    read_expect(32'h00048, {16'd32, 16'd105});
    fork
      write_expect(32'h00048, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        drop = '{valid: 1'b1, presort: 7'd3, sort: 5'd4};
        @(negedge clk);
        drop = '0;
      end
    join
    read_expect(32'h00048, {16'd4, 16'd3});

    // Saturation of the drop sums
    @(negedge clk);
    drop = '{valid: 1'b1, presort: 7'd127, sort: 5'd31};
    repeat (600) @(negedge clk);
    drop = '0;
    read_expect(32'h00048, {16'd18600 + 16'd4, 16'hFFFF});
    write_expect(32'h00048, 32'h0, AxiOkay);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
    read_expect(32'h00054, 32'h0);

    // E/gamma drop sum, apart from the tau sums and without pre-sort counts
    @(negedge clk);
    eg_drop = '{valid: 1'b1, presort: 7'd50, sort: 5'd31};
    drop = '{valid: 1'b1, presort: 7'd1, sort: 5'd7};
    @(negedge clk);
    eg_drop = '{valid: 1'b0, presort: 7'd0, sort: 5'd31};
    drop = '0;
    @(negedge clk);
    eg_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd2};
    @(negedge clk);
    eg_drop = '0;
    read_expect(32'h00054, 32'd33);
    read_expect(32'h00048, {16'd7, 16'd1});
    write_expect(32'h00048, 32'h0, AxiOkay);
    read_expect(32'h00054, 32'd33);

    // Clear with an e/gamma increment in the same cycle reads the increment
    fork
      write_expect(32'h00054, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        eg_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd6};
        @(negedge clk);
        eg_drop = '0;
      end
    join
    read_expect(32'h00054, 32'd6);
    write_expect(32'h00054, 32'h0, AxiOkay);
    read_expect(32'h00054, 32'h0);

    // Saturation of the e/gamma sum
    @(negedge clk);
    eg_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd31};
    repeat (2200) @(negedge clk);
    eg_drop = '0;
    read_expect(32'h00054, 32'h0000_FFFF);
    read_expect(32'h00048, 32'h0);
    write_expect(32'h00054, 32'h0, AxiOkay);
    read_expect(32'h00054, 32'h0);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);

    // Jet drop sum, apart from the tau and e/gamma sums
    read_expect(32'h0005C, 32'h0);
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd9};
    drop = '{valid: 1'b1, presort: 7'd2, sort: 5'd1};
    eg_drop = '{valid: 1'b1, presort: 7'd2, sort: 5'd3};
    @(negedge clk);
    jet_drop = '{valid: 1'b0, presort: 7'd0, sort: 5'd31};
    drop = '0;
    eg_drop = '0;
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd31};
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd0};
    @(negedge clk);
    jet_drop = '0;
    read_expect(32'h0005C, 32'd40);
    read_expect(32'h00048, {16'd1, 16'd2});
    read_expect(32'h00054, 32'd3);
    write_expect(32'h00048, 32'h0, AxiOkay);
    write_expect(32'h00054, 32'h0, AxiOkay);
    read_expect(32'h0005C, 32'd40);

    // A read taken with the clear returns the old sum, then the sum is 0
    begin
      logic [31:0] data;
      logic [ 1:0] rresp;
      logic [ 1:0] bresp;
      fork
        axi_write(32'h0005C, 32'hFFFF_FFFF, 4'hF, bresp);
        axi_read(32'h0005C, data, rresp);
      join
      checks++;
      if (data !== 32'd40 || rresp !== AxiOkay || bresp !== AxiOkay) begin
        fail($sformatf("JET_DROP_COUNT read with its clear %0d", data));
      end
    end
    read_expect(32'h0005C, 32'h0);

    // Clear with a jet increment in the same cycle reads the increment
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd17};
    @(negedge clk);
    jet_drop = '0;
    read_expect(32'h0005C, 32'd17);
    fork
      write_expect(32'h0005C, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd5};
        @(negedge clk);
        jet_drop = '0;
      end
    join
    read_expect(32'h0005C, 32'd5);

    // An increment in the cycle after the clear adds to 0
    fork
      write_expect(32'h0005C, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        @(negedge clk);
        jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd6};
        @(negedge clk);
        jet_drop = '0;
      end
    join
    read_expect(32'h0005C, 32'd6);
    write_expect(32'h0005C, 32'h0, AxiOkay);
    read_expect(32'h0005C, 32'h0);

    // Saturation of the jet sum at 65,535, with 31 a crossing in every cycle
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd31};
    repeat (2113) @(negedge clk);
    jet_drop = '0;
    read_expect(32'h0005C, 32'd65503);
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd31};
    repeat (2) @(negedge clk);
    jet_drop = '0;
    read_expect(32'h0005C, 32'h0000_FFFF);
    @(negedge clk);
    jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd1};
    @(negedge clk);
    jet_drop = '0;
    read_expect(32'h0005C, 32'h0000_FFFF);
    read_expect(32'h00048, 32'h0);
    read_expect(32'h00054, 32'h0);

    // A saturated sum cleared with an increment in the same cycle reads the increment
    fork
      write_expect(32'h0005C, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        jet_drop = '{valid: 1'b1, presort: 7'd0, sort: 5'd31};
        @(negedge clk);
        jet_drop = '0;
      end
    join
    read_expect(32'h0005C, 32'd31);
    write_expect(32'h0005C, 32'h0, AxiOkay);
    read_expect(32'h0005C, 32'h0);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);

    // Capture keeps the first error until cleared
    @(negedge clk);
    lut_status.cap_valid = 1'b1;
    lut_status.cap_lut = 2'd1;
    lut_status.cap_bank = 1'b1;
    lut_status.cap_replica = 2'd1;
    lut_status.cap_addr = 11'h5A5;
    @(negedge clk);
    lut_status.cap_lut  = 2'd0;
    lut_status.cap_addr = 11'h123;
    @(negedge clk);
    lut_status = '0;
    read_expect(32'h00044, 32'hB400_05A5);
    write_expect(32'h00044, 32'h0, AxiOkay);
    read_expect(32'h00044, 32'h0);

    // LUT codes 3 and 4 keep their low bits at [30:29] and the high bit at [25]
    @(negedge clk);
    lut_status.cap_valid = 1'b1;
    lut_status.cap_lut = 3'd4;
    lut_status.cap_bank = 1'b0;
    lut_status.cap_replica = 2'd1;
    lut_status.cap_addr = 11'h7FF;
    @(negedge clk);
    lut_status = '0;
    read_expect(32'h00044, 32'h8600_07FF);

    // A capture in the cycle of the clear is kept
    fork
      write_expect(32'h00044, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        lut_status.cap_valid = 1'b1;
        lut_status.cap_lut = 3'd3;
        lut_status.cap_bank = 1'b1;
        lut_status.cap_replica = 2'd2;
        lut_status.cap_addr = 11'h001;
        @(negedge clk);
        lut_status = '0;
      end
    join
    read_expect(32'h00044, 32'hF800_0001);
    write_expect(32'h00044, 32'h0, AxiOkay);
    read_expect(32'h00044, 32'h0);

    // Jet code 5: low bits 01 at [30:29], high bit at [25]
    @(negedge clk);
    lut_status.cap_valid = 1'b1;
    lut_status.cap_lut = 3'd5;
    lut_status.cap_bank = 1'b1;
    lut_status.cap_replica = 2'd0;
    lut_status.cap_addr = 11'h0FF;
    @(negedge clk);
    lut_status.cap_lut  = 3'd0;
    lut_status.cap_addr = 11'h001;
    @(negedge clk);
    lut_status = '0;
    read_expect(32'h00044, 32'hB200_00FF);
    write_expect(32'h00044, 32'h0, AxiOkay);
    @(negedge clk);
    lut_status.cap_valid = 1'b1;
    lut_status.cap_lut = 3'd5;
    lut_status.cap_bank = 1'b0;
    lut_status.cap_replica = 2'd1;
    lut_status.cap_addr = 11'h03E;
    @(negedge clk);
    lut_status = '0;
    read_expect(32'h00044, 32'hA600_003E);
    write_expect(32'h00044, 32'h0, AxiOkay);
    read_expect(32'h00044, 32'h0);
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
  endtask

  task automatic test_shadow_banks();
    // Bank 0 active: software sees bank 1
    write_expect(32'h00018, 32'h0AB, AxiOkay);
    write_expect(32'h0001C, 32'h0CD, AxiOkay);
    write_expect(32'h00020, 32'hA5A5_0001, AxiOkay);
    write_expect(32'h00024, 32'h9, AxiOkay);
    if (seed_thr[1] !== 9'h0AB || seed_thr[0] !== 9'h0) fail("seed_thr_o banks");
    if (ntt_thr[1] !== 9'h0CD || ntt_thr[0] !== 9'h0) fail("ntt_thr_o banks");
    if (link_mask[1] !== 36'h9_A5A5_0001 || link_mask[0] !== 36'h0) fail("link_mask_o banks");
    write_expect(32'h00050, 32'h0EF, AxiOkay);
    if (eg_thr[1] !== 9'h0EF || eg_thr[0] !== 9'h0) fail("eg_thr_o banks");
    write_expect(32'h00058, 32'hFFFF_FF5A, AxiOkay);
    if (jet_thr[1] !== 9'h15A || jet_thr[0] !== 9'h0) fail("jet_thr_o banks");
    read_expect(32'h00058, 32'h15A);
    if (seed_thr[1] !== 9'h0AB || eg_thr[1] !== 9'h0EF)
      fail("JET_THR write reached another register");

    // After the swap the shadow is the retired bank 0
    @(negedge clk);
    timing_status.active_bank = 1'b1;
    read_expect(32'h00018, 32'h0);
    read_expect(32'h00038, 32'h4);
    write_expect(32'h00018, 32'h011, AxiOkay);
    if (seed_thr[0] !== 9'h011 || seed_thr[1] !== 9'h0AB) fail("seed_thr_o after swap");
    read_expect(32'h00050, 32'h0);
    write_expect(32'h00050, 32'h022, AxiOkay);
    if (eg_thr[0] !== 9'h022 || eg_thr[1] !== 9'h0EF) fail("eg_thr_o after swap");
    read_expect(32'h00058, 32'h0);
    write_expect(32'h00058, 32'h033, AxiOkay);
    if (jet_thr[0] !== 9'h033 || jet_thr[1] !== 9'h15A) fail("jet_thr_o after swap");
    read_expect(32'h00058, 32'h033);
    @(negedge clk);
    timing_status.active_bank = 1'b0;
    read_expect(32'h00018, 32'h0AB);
    read_expect(32'h00050, 32'h0EF);
    read_expect(32'h00058, 32'h15A);
    if (jet_thr[0] !== 9'h033 || jet_thr[1] !== 9'h15A) fail("jet_thr_o after swap back");
    write_expect(32'h00058, 32'h0, AxiOkay);
    if (jet_thr[0] !== 9'h033 || jet_thr[1] !== 9'h0) fail("jet_thr_o after clearing bank 1");
    @(negedge clk);
    timing_status.active_bank = 1'b1;
    write_expect(32'h00058, 32'h0, AxiOkay);
    @(negedge clk);
    timing_status.active_bank = 1'b0;
    if (jet_thr !== '0) fail("jet_thr_o after clearing both banks");
    write_expect(32'h00050, 32'h0, AxiOkay);
    write_expect(32'h00018, 32'h0, AxiOkay);
    write_expect(32'h0001C, 32'h0, AxiOkay);
    write_expect(32'h00020, 32'h0, AxiOkay);
    write_expect(32'h00024, 32'h0, AxiOkay);

    // Status inputs
    @(negedge clk);
    timing_status.locked  = 1'b1;
    timing_status.running = 1'b1;
    timing_status.orbit   = 32'hCAFE_0042;
    lut_status.init_done  = 1'b1;
    read_expect(32'h0000C, 32'h3);
    read_expect(32'h00028, 32'hCAFE_0042);
    read_expect(32'h00038, 32'h1);
    clear_inputs();
  endtask

  task automatic check_sums_bank(int bank, logic [8:0] thr, logic [12:0] ht,
                                 logic [31:0] coef[MaxCoreRows], string what);
    checks++;
    if (sum_thr[bank] !== thr) fail($sformatf("sum_thr_o[%0d] %s", bank, what));
    if (ht_thr[bank] !== ht) fail($sformatf("ht_thr_o[%0d] %s", bank, what));
    for (int row = 0; row < MaxCoreRows; row++) begin
      logic [31:0] expected;
      expected = row < SumCoefRows ? coef[row] : 32'h0;
      if (sum_coef[bank][row] !== expected) begin
        fail($sformatf(
             "sum_coef_o[%0d][%0d] %s: expected %08h seen %08h",
             bank,
             row,
             what,
             expected,
             sum_coef[bank][row]
             ));
      end
    end
  endtask

  task automatic test_energy_sums();
    logic [31:0] zero_coef [MaxCoreRows];
    logic [31:0] bank1_coef[MaxCoreRows];
    logic [31:0] bank0_coef[MaxCoreRows];
    logic [31:0] data;
    logic [ 1:0] rresp;
    logic [ 1:0] bresp;

    foreach (zero_coef[row]) begin
      zero_coef[row]  = 32'h0;
      bank1_coef[row] = {16'hC000 + 16'(row), 16'h4000 - 16'(row)};
      bank0_coef[row] = {16'h8000 | 16'(row << 8), 16'h7FFF - 16'(row)};
    end
    bank1_coef[0] = 32'h8000_8000;
    check_sums_bank(0, 9'h0, 13'h0, zero_coef, "after reset");
    check_sums_bank(1, 9'h0, 13'h0, zero_coef, "after reset");

    // Bank 0 active: writes fill bank 1, and unused bits read as zero
    write_expect(32'h00060, 32'hFFFF_FE5A, AxiOkay);
    write_expect(32'h00064, 32'hFFFF_F123, AxiOkay);
    for (int row = 0; row < SumCoefRows; row++) begin
      write_expect(32'h00080 + 4 * row, bank1_coef[row], AxiOkay);
    end
    read_expect(32'h00060, 32'h05A);
    read_expect(32'h00064, 32'h1123);
    for (int row = 0; row < SumCoefRows; row++) read_expect(32'h00080 + 4 * row, bank1_coef[row]);
    check_sums_bank(1, 9'h05A, 13'h1123, bank1_coef, "written");
    check_sums_bank(0, 9'h0, 13'h0, zero_coef, "not written");
    if (jet_thr[1] !== '0 || eg_thr[1] !== '0 || seed_thr[1] !== '0 || ntt_thr[1] !== '0) begin
      fail("sums write reached another threshold");
    end

    // Rows past the build's core rows and the gaps around the coefficients
    for (int row = SumCoefRows; row < MaxCoreRows; row++) begin
      write_expect(32'h00080 + 4 * row, 32'h1234_5678, AxiSlvErr);
      read_expect(32'h00080 + 4 * row, 32'h0, AxiSlvErr);
    end
    check_sums_bank(1, 9'h05A, 13'h1123, bank1_coef, "after unmapped rows");

    // Strobes other than 0xF change nothing
    write_expect(32'h00080, 32'h0, AxiSlvErr, 4'h3);
    write_expect(32'h00064, 32'h0, AxiSlvErr, 4'hE);
    read_expect(32'h00080, bank1_coef[0]);
    read_expect(32'h00064, 32'h1123);

    // A pending commit refuses all three and leaves both banks
    @(negedge clk);
    timing_status.commit_pending = 1'b1;
    write_expect(32'h00060, 32'h1, AxiSlvErr);
    write_expect(32'h00064, 32'h1, AxiSlvErr);
    write_expect(32'h00080, 32'h1, AxiSlvErr);
    write_expect(32'h00080 + 4 * (SumCoefRows - 1), 32'h1, AxiSlvErr);
    read_expect(32'h00060, 32'h05A);
    read_expect(32'h00064, 32'h1123);
    read_expect(32'h00080 + 4 * (SumCoefRows - 1), bank1_coef[SumCoefRows-1]);
    check_sums_bank(1, 9'h05A, 13'h1123, bank1_coef, "during a pending commit");
    check_sums_bank(0, 9'h0, 13'h0, zero_coef, "during a pending commit");
    @(negedge clk);
    timing_status.commit_pending = 1'b0;

    // And once more right after a commit write
    write_expect(32'h0003C, 32'h40, AxiOkay);
    fork
      write_expect(32'h00080 + 4, 32'h1, AxiSlvErr);
      begin
        @(negedge clk);
        timing_status.commit_pending = 1'b1;
      end
    join
    @(negedge clk);
    timing_status.commit_pending = 1'b0;
    read_expect(32'h00080 + 4, bank1_coef[1]);

    // After the swap the shadow is bank 0, and the active bank 1 stays on its outputs
    @(negedge clk);
    timing_status.active_bank = 1'b1;
    read_expect(32'h00060, 32'h0);
    read_expect(32'h00064, 32'h0);
    for (int row = 0; row < SumCoefRows; row++) read_expect(32'h00080 + 4 * row, 32'h0);
    write_expect(32'h00060, 32'h1FF, AxiOkay);
    write_expect(32'h00064, 32'h0001, AxiOkay);
    for (int row = 0; row < SumCoefRows; row++) begin
      write_expect(32'h00080 + 4 * row, bank0_coef[row], AxiOkay);
    end
    check_sums_bank(0, 9'h1FF, 13'h0001, bank0_coef, "after swap");
    check_sums_bank(1, 9'h05A, 13'h1123, bank1_coef, "active after swap");
    read_expect(32'h00080 + 4 * (SumCoefRows - 1), bank0_coef[SumCoefRows-1]);

    // A read taken with a write returns the old value
    fork
      axi_write(32'h00080 + 4 * (SumCoefRows - 2), 32'h0BAD_F00D, 4'hF, bresp);
      axi_read(32'h00080 + 4 * (SumCoefRows - 2), data, rresp);
    join
    checks++;
    if (data !== bank0_coef[SumCoefRows-2] || rresp !== AxiOkay || bresp !== AxiOkay) begin
      fail($sformatf("same-cycle SUM_COEF read %08h", data));
    end
    bank0_coef[SumCoefRows-2] = 32'h0BAD_F00D;
    read_expect(32'h00080 + 4 * (SumCoefRows - 2), 32'h0BAD_F00D);
    check_sums_bank(0, 9'h1FF, 13'h0001, bank0_coef, "after same-cycle write");

    // Swap back: software sees bank 1 again
    @(negedge clk);
    timing_status.active_bank = 1'b0;
    read_expect(32'h00060, 32'h05A);
    read_expect(32'h00064, 32'h1123);
    for (int row = 0; row < SumCoefRows; row++) read_expect(32'h00080 + 4 * row, bank1_coef[row]);
    check_sums_bank(0, 9'h1FF, 13'h0001, bank0_coef, "after swap back");

    // Clear both banks
    for (int bank = 0; bank < 2; bank++) begin
      @(negedge clk);
      timing_status.active_bank = bank == 0 ? 1'b0 : 1'b1;
      write_expect(32'h00060, 32'h0, AxiOkay);
      write_expect(32'h00064, 32'h0, AxiOkay);
      for (int row = 0; row < SumCoefRows; row++) write_expect(32'h00080 + 4 * row, 32'h0, AxiOkay);
    end
    @(negedge clk);
    timing_status.active_bank = 1'b0;
    check_sums_bank(0, 9'h0, 13'h0, zero_coef, "cleared");
    check_sums_bank(1, 9'h0, 13'h0, zero_coef, "cleared");
  endtask

  // Returns in the cycle of the next read handshake
  task automatic wait_read_handshake();
    @(negedge clk);
    while (!(axil_rsp.arready && axil_req.arvalid)) @(negedge clk);
  endtask

  task automatic check_rule(int bank, dtau_pair_rule_t expected, string what);
    checks++;
    if (ditau_rule[bank] !== expected) begin
      fail($sformatf(
           "ditau_rule_o[%0d] %s: expected %09h seen %09h", bank, what, expected, ditau_rule[bank]
           ));
    end
  endtask

  task automatic test_exchange_registers();
    logic            [31:0]               data;
    logic            [ 1:0]               rresp;
    logic            [ 1:0]               bresp;
    logic            [ 1:0][ ThrBits-1:0] seed_before;
    logic            [ 1:0][ ThrBits-1:0] sum_before;
    logic            [ 1:0][MaxLinks-1:0] mask_before;
    dtau_pair_rule_t [ 1:0]               rule_before;
    seed_before = seed_thr;
    sum_before  = sum_thr;
    mask_before = link_mask;
    rule_before = ditau_rule;

    // Reserved bits drop, EXCH_ID splits into below and above
    write_group(ExchIdGroup, '{32'hFFFF_FFEA, 32'hA5A5_DB25, 32'hFFFF_FFF6}, AxiOkay);
    read_group(ExchIdGroup, '{32'h0000_002A, 32'h0000_1B25, 32'h0000_0006});
    check_exch_outputs(6'h2A, 6'h25, 6'h1B, 4'h6, "written");
    if (seed_thr !== seed_before || sum_thr !== sum_before || link_mask !== mask_before ||
        ditau_rule !== rule_before) begin
      fail("exchange write reached another register");
    end

    // Not shadowed: written during a pending commit and the same in both banks
    @(negedge clk);
    timing_status.commit_pending = 1'b1;
    write_group(ExchIdGroup, '{32'h15, 32'h0C00, 32'h9}, AxiOkay);
    @(negedge clk);
    timing_status.commit_pending = 1'b0;
    timing_status.active_bank = 1'b1;
    read_group(ExchIdGroup, '{32'h15, 32'h0C00, 32'h9});
    check_exch_outputs(6'h15, 6'h00, 6'h0C, 4'h9, "after a commit and a swap");
    @(negedge clk);
    timing_status.active_bank = 1'b0;
    read_expect(32'h00068, 32'h15);

    // A read taken with a write returns the old value
    fork
      axi_write(32'h0006C, 32'h3F3F, 4'hF, bresp);
      axi_read(32'h0006C, data, rresp);
    join
    checks++;
    if (data !== 32'h0C00 || rresp !== AxiOkay || bresp !== AxiOkay) begin
      fail($sformatf("same-cycle EXCH_ID read %08h", data));
    end
    read_expect(32'h0006C, 32'h3F3F);

    // Strobes other than 0xF change nothing
    write_expect(32'h00068, 32'h3F, AxiSlvErr, 4'h1);
    write_expect(32'h00070, 32'hF, AxiSlvErr, 4'hE);
    read_expect(32'h00068, 32'h15);
    read_expect(32'h00070, 32'h9);

    write_group(ExchIdGroup, GroupZero, AxiOkay);
    check_exch_outputs('0, '0, '0, '0, "cleared");
  endtask

  task automatic test_ditau_banks();
    dtau_pair_rule_t bank1_rule;
    dtau_pair_rule_t bank0_rule;
    logic [1:0][ThrBits-1:0] sum_before;
    logic [1:0][HtThrBits-1:0] ht_before;
    logic [1:0][ThrBits-1:0] seed_before;
    sum_before  = sum_thr;
    ht_before   = ht_thr;
    seed_before = seed_thr;
    bank1_rule  = '{thr: 12'hABC, wp_lead: 2'h1, wp_sub: 2'h2, dr2_min: 10'h2AA, dr2_max: 10'h155};
    bank0_rule  = '{thr: 12'h001, wp_lead: 2'h2, wp_sub: 2'h1, dr2_min: 10'h000, dr2_max: 10'h001};

    // Bank 0 active: writes fill bank 1, reserved bits read zero
    check_rule(0, RuleReset, "before writes");
    check_rule(1, RuleReset, "before writes");
    write_group(DitauGroup, '{32'hFFFF_FABC, 32'hFFFF_FFF9, 32'hFD55_FEAA}, AxiOkay);
    read_group(DitauGroup, DitauBank1);
    check_rule(1, bank1_rule, "written");
    check_rule(0, RuleReset, "not written");
    if (sum_thr !== sum_before || ht_thr !== ht_before || seed_thr !== seed_before) begin
      fail("DITAU write reached another register");
    end

    // A pending commit refuses all three and leaves both banks
    @(negedge clk);
    timing_status.commit_pending = 1'b1;
    write_group(DitauGroup, GroupZero, AxiSlvErr);
    read_expect(32'h00074, 32'h0000_0ABC);
    read_expect(32'h0007C, 32'h0155_02AA);
    check_rule(1, bank1_rule, "during a pending commit");
    check_rule(0, RuleReset, "during a pending commit");
    @(negedge clk);
    timing_status.commit_pending = 1'b0;

    // And right after a commit write, before the timing unit raises pending
    write_expect(32'h0003C, 32'h80, AxiOkay);
    fork
      write_expect(32'h00078, 32'h0, AxiSlvErr);
      begin
        @(negedge clk);
        timing_status.commit_pending = 1'b1;
      end
    join
    @(negedge clk);
    timing_status.commit_pending = 1'b0;
    read_expect(32'h00078, 32'h0000_0009);

    // After the swap software sees bank 0 at its reset values
    @(negedge clk);
    timing_status.active_bank = 1'b1;
    read_group(DitauGroup, DitauReset);
    write_group(DitauGroup, '{32'h001, 32'h6, 32'h0001_0000}, AxiOkay);
    read_expect(32'h0007C, 32'h0001_0000);
    check_rule(0, bank0_rule, "after swap");
    check_rule(1, bank1_rule, "active after swap");

    // Swap back
    @(negedge clk);
    timing_status.active_bank = 1'b0;
    read_group(DitauGroup, DitauBank1);
    check_rule(0, bank0_rule, "after swap back");

    // Both banks back to the reset values
    for (int bank = 0; bank < 2; bank++) begin
      @(negedge clk);
      timing_status.active_bank = bank == 0 ? 1'b0 : 1'b1;
      write_group(DitauGroup, DitauReset, AxiOkay);
    end
    @(negedge clk);
    timing_status.active_bank = 1'b0;
    check_rule(0, RuleReset, "restored");
    check_rule(1, RuleReset, "restored");
  endtask

  task automatic test_exch_counters();
    logic [31:0] data;
    logic [ 1:0] rresp;
    clear_counts();

    // Every count of one lane, with saturation at 255
    @(negedge clk);
    for (int i = 0; i < 300; i++) begin
      exch_status[1].ev_crc = 1'b1;
      exch_status[1].ev_framing = i < 7;
      exch_status[1].ev_window = i < 254;
      exch_status[1].ev_id = i < 256;
      exch_status[1].ev_bx = i < 3;
      exch_status[1].ev_playback = i < 100;
      exch_status[1].ev_bank = i < 255;
      @(negedge clk);
    end
    exch_status[1] = '0;
    exch_status[1].state = LinkAligning;
    exch_status[1].last_cls = ExchBank;
    read_lane(1, {8'd254, 8'd7, 8'd255, 8'h71}, {8'd255, 8'd100, 8'd3, 8'd255});
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      if (lane != 1) read_lane(lane, 32'h0, 32'h0);
    end

    // The state follows the lane, a clear leaves state and class
    exch_status[1].state = LinkUp;
    read_expect(32'h00208, {8'd254, 8'd7, 8'd255, 8'h72});
    write_expect(32'h00208, 32'h0, AxiOkay);
    read_lane(1, 32'h72, {8'd255, 8'd100, 8'd3, 8'd255});

    // Increments in the cycle of a clear win and read 1, the other register counts on
    fork
      write_expect(32'h0020C, 32'hFFFF_FFFF, AxiOkay);
      begin
        wait_write_handshake();
        exch_status[1].ev_id   = 1'b1;
        exch_status[1].ev_bank = 1'b1;
        exch_status[1].ev_crc  = 1'b1;
        @(negedge clk);
        exch_status[1].ev_id   = 1'b0;
        exch_status[1].ev_bank = 1'b0;
        exch_status[1].ev_crc  = 1'b0;
      end
    join
    read_expect(32'h0020C, {8'd1, 8'd0, 8'd0, 8'd1});
    read_expect(32'h00208, {8'd0, 8'd0, 8'd1, 8'h72});
    fork
      write_expect(32'h00208, 32'h0, AxiOkay);
      begin
        wait_write_handshake();
        exch_status[1].ev_window = 1'b1;
        @(negedge clk);
        exch_status[1].ev_window = 1'b0;
      end
    join
    read_expect(32'h00208, {8'd1, 8'd0, 8'd0, 8'h72});

    // A strobe other than 0xF clears nothing
    write_expect(32'h00208, 32'h0, AxiSlvErr, 4'h7);
    write_expect(32'h0020C, 32'h0, AxiSlvErr, 4'h0);
    read_lane(1, {8'd1, 8'd0, 8'd0, 8'h72}, {8'd1, 8'd0, 8'd0, 8'd1});
    clear_lane(1);

    // Count and class of a frame move together: a read taken in the cycle
    // that shows them returns the old ones, the next read the new ones
    fork
      axi_read(32'h00208, data, rresp);
      begin
        wait_read_handshake();
        exch_status[1].last_cls = ExchCrc;
        exch_status[1].ev_crc   = 1'b1;
        @(negedge clk);
        exch_status[1].ev_crc = 1'b0;
      end
    join
    checks++;
    if (data !== 32'h72 || rresp !== AxiOkay)
      fail($sformatf("EXCH_STATUS read with its event %08h", data));
    read_expect(32'h00208, {8'd0, 8'd0, 8'd1, 8'h32});
    exch_status[1] = '0;
    write_expect(32'h00208, 32'h0, AxiOkay);
    read_expect(32'h00208, 32'h0);

    // Each lane at its own pair of addresses
    @(negedge clk);
    for (int i = 0; i < 12; i++) begin
      for (int lane = 0; lane < NumExchLanes; lane++) begin
        exch_status[lane].ev_framing = i < lane + 1;
        exch_status[lane].ev_playback = i < lane + 5;
        exch_status[lane].state = dtau_link_state_e'(lane % 3);
        exch_status[lane].last_cls = dtau_exch_class_e'(lane + 2);
      end
      @(negedge clk);
    end
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      exch_status[lane].ev_framing  = 1'b0;
      exch_status[lane].ev_playback = 1'b0;
    end
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      read_lane(lane, {8'd0, 8'(lane + 1), 8'd0, 1'b0, 3'(lane + 2), 2'b0, 2'(lane % 3)}, {
                8'd0, 8'(lane + 5), 16'd0});
    end

    // A clear of one lane leaves the others
    write_expect(32'h00200 + 8 * 2, 32'h0, AxiOkay);
    write_expect(32'h00204 + 8 * 3, 32'h0, AxiOkay);
    read_lane(2, {24'h0, 1'b0, 3'd4, 2'b0, 2'd2}, {8'd0, 8'd7, 16'd0});
    read_lane(3, {8'd0, 8'd4, 8'd0, 1'b0, 3'd5, 2'b0, 2'd0}, 32'h0);
    read_expect(32'h00200, {8'd0, 8'd1, 8'd0, 1'b0, 3'd2, 2'b0, 2'd0});
    read_expect(32'h00204 + 8 * 1, {8'd0, 8'd6, 16'd0});

    // Exchange events leave the input link counts alone
    for (int link = 0; link < NumLinks; link++) read_expect(32'h00100 + 4 * link, 32'h0);

    exch_status = '0;
    clear_counts();
    for (int lane = 0; lane < NumExchLanes; lane++) read_lane(lane, 32'h0, 32'h0);
  endtask

  task automatic test_exch_sticky();
    // Every exchange event of an unmasked lane sets its own bit
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
    @(negedge clk);
    exch_status[0].ev_crc = 1'b1;
    exch_status[1].ev_framing = 1'b1;
    exch_status[2].ev_id = 1'b1;
    exch_status[3].ev_bx = 1'b1;
    exch_status[0].ev_window = 1'b1;
    exch_status[1].ev_down = 1'b1;
    @(negedge clk);
    exch_status = '0;
    read_expect(32'h00030, 32'h0000_7E00);
    write_expect(32'h00030, 32'h0000_7E00, AxiOkay);
    read_expect(32'h00030, 32'h0);
    @(negedge clk);
    exch_status[2].ev_playback = 1'b1;
    @(negedge clk);
    exch_status = '0;
    read_expect(32'h00030, 32'h0000_8000);
    write_expect(32'h00030, 32'h0000_8000, AxiOkay);
    @(negedge clk);
    exch_status[3].ev_bank = 1'b1;
    @(negedge clk);
    exch_status = '0;
    read_expect(32'h00030, 32'h0000_8000);
    write_expect(32'h00030, 32'h0000_8000, AxiOkay);
    read_expect(32'h00030, 32'h0);

    // Masked lanes count but set nothing, an unmasked one beside them does
    clear_counts();
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      @(negedge clk);
      exch_status[lane].masked = 1'b1;
      exch_status[lane].ev_crc = 1'b1;
      exch_status[lane].ev_framing = 1'b1;
      exch_status[lane].ev_id = 1'b1;
      exch_status[lane].ev_bx = 1'b1;
      exch_status[lane].ev_window = 1'b1;
      exch_status[lane].ev_playback = 1'b1;
      exch_status[lane].ev_bank = 1'b1;
      exch_status[lane].ev_down = 1'b1;
      @(negedge clk);
      exch_status = '0;
      read_expect(32'h00030, 32'h0);
      read_lane(lane, {8'd1, 8'd1, 8'd1, 8'h00}, {8'd1, 8'd1, 8'd1, 8'd1});
    end
    @(negedge clk);
    exch_status[0].masked = 1'b1;
    exch_status[0].ev_bx  = 1'b1;
    exch_status[3].ev_bx  = 1'b1;
    @(negedge clk);
    exch_status = '0;
    read_expect(32'h00030, 32'h0000_1000);
    write_expect(32'h00030, 32'h0000_1000, AxiOkay);

    // A set in the cycle of its clear wins
    fork
      write_expect(32'h00030, 32'h0000_2000, AxiOkay);
      begin
        wait_write_handshake();
        exch_status[2].ev_window = 1'b1;
        @(negedge clk);
        exch_status[2].ev_window = 1'b0;
      end
    join
    read_expect(32'h00030, 32'h0000_2000);
    write_expect(32'h00030, 32'h0000_2000, AxiOkay);
    read_expect(32'h00030, 32'h0);

    // Interrupt from an enabled exchange bit only
    write_expect(32'h00034, 32'h0000_4000, AxiOkay);
    read_expect(32'h00034, 32'h0000_4000);
    @(negedge clk);
    exch_status[1].masked  = 1'b1;
    exch_status[1].ev_down = 1'b1;
    exch_status[2].ev_crc  = 1'b1;
    @(negedge clk);
    exch_status = '0;
    wait_cycles(3);
    if (irq !== 1'b0) fail("irq from a masked lane or a disabled bit");
    read_expect(32'h00030, 32'h0000_0200);
    @(negedge clk);
    exch_status[3].ev_down = 1'b1;
    @(negedge clk);
    exch_status = '0;
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq not raised by an exchange lane going down");
    write_expect(32'h00034, 32'h0000_8000, AxiOkay);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq with the exchange down enable off");
    @(negedge clk);
    exch_status[0].ev_bank = 1'b1;
    @(negedge clk);
    exch_status = '0;
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq not raised by a bank frame");
    write_expect(32'h00030, 32'hFFFF_FFFF, AxiOkay);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq after clearing the exchange bits");
    write_expect(32'h00034, 32'h0, AxiOkay);
    clear_counts();
  endtask

  task automatic test_same_cycle();
    logic [31:0] data;
    logic [ 1:0] rresp;
    logic [ 1:0] bresp;

    // Read and write taken together return the old value
    write_expect(32'h00014, 32'd10, AxiOkay);
    fork
      axi_write(32'h00014, 32'd20, 4'hF, bresp);
      axi_read(32'h00014, data, rresp);
    join
    checks++;
    if (data !== 32'd10 || rresp !== AxiOkay || bresp !== AxiOkay) begin
      fail($sformatf("same-cycle register read %0d", data));
    end
    read_expect(32'h00014, 32'd20);

    // The same holds for a window word
    write_expect(32'h0000_1000 + 4 * 9, 32'h111, AxiOkay);
    fork
      axi_write(32'h0000_1000 + 4 * 9, 32'h222, 4'hF, bresp);
      axi_read(32'h0000_1000 + 4 * 9, data, rresp);
    join
    checks++;
    if (data !== 32'h111 || rresp !== AxiOkay || bresp !== AxiOkay) begin
      fail($sformatf("same-cycle window read %0h", data));
    end
    read_expect(32'h0000_1000 + 4 * 9, 32'h222);

    // And for an e/gamma window word
    write_expect(32'h0000_E000 + 4 * 5, 32'h0333, AxiOkay);
    fork
      axi_write(32'h0000_E000 + 4 * 5, 32'h0444, 4'hF, bresp);
      axi_read(32'h0000_E000 + 4 * 5, data, rresp);
    join
    checks++;
    if (data !== 32'h0333 || rresp !== AxiOkay || bresp !== AxiOkay) begin
      fail($sformatf("same-cycle H/E window read %0h", data));
    end
    read_expect(32'h0000_E000 + 4 * 5, 32'h0444);

    // And for a jet window word
    write_expect(32'h0001_0000 + 4 * 7, 32'h4_0100, AxiOkay);
    fork
      axi_write(32'h0001_0000 + 4 * 7, 32'h8_0200, 4'hF, bresp);
      axi_read(32'h0001_0000 + 4 * 7, data, rresp);
    join
    checks++;
    if (data !== 32'h4_0100 || rresp !== AxiOkay || bresp !== AxiOkay) begin
      fail($sformatf("same-cycle jet window read %0h", data));
    end
    read_expect(32'h0001_0000 + 4 * 7, 32'h8_0200);

    // And for JET_THR
    write_expect(32'h00058, 32'h7, AxiOkay);
    fork
      axi_write(32'h00058, 32'h8, 4'hF, bresp);
      axi_read(32'h00058, data, rresp);
    join
    checks++;
    if (data !== 32'h7 || rresp !== AxiOkay || bresp !== AxiOkay) begin
      fail($sformatf("same-cycle JET_THR read %0h", data));
    end
    read_expect(32'h00058, 32'h8);
    write_expect(32'h00058, 32'h0, AxiOkay);
  endtask

  task automatic test_windows();
    // Writes land in the shadow memory of the right window with the word address
    max_wait = 6;
    for (int i = 0; i < 8; i++) begin
      int word;
      word = $urandom_range((1 << cal_addr_bits(Cfg)) - 1, 0);
      if (word == error_word) continue;
      write_expect(32'h0000_1000 + 4 * word, 32'h100 + i, AxiOkay);
      if (shadow_mem[0][word] !== 32'h100 + i) fail("calibration window write");
      read_expect(32'h0000_1000 + 4 * word, 32'h100 + i);
    end
    for (int i = 0; i < 8; i++) begin
      int word;
      word = $urandom_range((1 << iso_addr_bits(Cfg)) - 1, 0);
      if (word == error_word) continue;
      write_expect(32'h0000_2000 + 4 * word, 32'h3_0000 + i, AxiOkay);
      if (shadow_mem[1][word] !== 32'h3_0000 + i) fail("isolation window write");
      read_expect(32'h0000_2000 + 4 * word, 32'h3_0000 + i);
    end

    // Active windows read the other bank
    active_mem[0][3] = 32'h0000_0155;
    active_mem[1][(1<<iso_addr_bits(Cfg))-1] = 32'h0002_0304;
    read_expect(32'h0000_5000 + 4 * 3, 32'h155);
    read_expect(32'h0000_6000 + 4 * ((1 << iso_addr_bits(Cfg)) - 1), 32'h0002_0304);

    // E/gamma windows, full data words forwarded
    for (int i = 0; i < 8; i++) begin
      int word;
      word = $urandom_range(EgShapeWords - 1, 0);
      if (word == error_word) continue;
      write_expect(32'h0000_A000 + 4 * word, 32'hA5A5_0000 + i, AxiOkay);
      if (shadow_mem[EgShapeWin][word] !== 32'hA5A5_0000 + i) fail("shape window write");
      read_expect(32'h0000_A000 + 4 * word, 32'hA5A5_0000 + i);
    end
    for (int i = 0; i < 8; i++) begin
      int word;
      word = $urandom_range(EgHoeWords - 1, 0);
      if (word == error_word) continue;
      write_expect(32'h0000_E000 + 4 * word, 32'h0000_C300 + i, AxiOkay);
      if (shadow_mem[EgHoeWin][word] !== 32'h0000_C300 + i) fail("H/E window write");
      read_expect(32'h0000_E000 + 4 * word, 32'h0000_C300 + i);
    end
    active_mem[EgShapeWin][EgShapeWords-1] = 32'hFFFF_FFFE;
    active_mem[EgHoeWin][EgHoeWords-1] = 32'h0000_BEEF;
    read_expect(32'h0000_C000 + 4 * (EgShapeWords - 1), 32'hFFFF_FFFE);
    read_expect(32'h0000_F000 + 4 * (EgHoeWords - 1), 32'h0000_BEEF);

    // Jet windows, word address a of byte address 0x10000 + 4a
    for (int i = 0; i < 12; i++) begin
      int word;
      // Word 0 is checked after the active reads, so the random words miss it
      word = i == 0 ? 0 : i == 1 ? JetWords - 1 : $urandom_range(JetWords - 1, 1);
      if (word == jet_error_word || word == error_word) continue;
      write_expect(32'h0001_0000 + 4 * word, 32'h0_0100 + 32'h400 * i, AxiOkay);
      if (shadow_mem[JetWin][word] !== 32'h0_0100 + 32'h400 * i) fail("jet window write");
      read_expect(32'h0001_0000 + 4 * word, 32'h0_0100 + 32'h400 * i);
    end
    active_mem[JetWin][0] = 32'h000F_FC01;
    active_mem[JetWin][JetWords-1] = 32'h0004_0100;
    read_expect(32'h0001_1000, 32'h000F_FC01);
    read_expect(32'h0001_1000 + 4 * (JetWords - 1), 32'h0004_0100);
    if (shadow_mem[JetWin][0] !== 32'h0_0100) fail("jet active read touched the shadow bank");

    // Pile-up and spy when built
    if (Cfg.HasPileup) begin
      write_expect(32'h0000_4000 + 4 * (32 * 7 + 3), 32'h42, AxiOkay);
      if (shadow_mem[2][32*7+3] !== 32'h42) fail("pile-up window write");
      active_mem[2][32*2+1] = 32'h17;
      read_expect(32'h0000_8000 + 4 * (32 * 2 + 1), 32'h17);
    end
    if (Cfg.HasSpy) begin
      write_expect(32'h0002_0000 + 4 * (512 * 63 + 289), 32'hF, AxiOkay);
      if (shadow_mem[3][512*63+289] !== 32'hF) fail("spy window write");
      write_expect(32'h0000_004C, 32'h1, AxiOkay);
      if (shadow_mem[3][16'h8000] !== 32'h1) fail("SPY_CTRL forwarding");
      read_expect(32'h0000_004C, 32'h1);
    end

    // Long waits and a register read while a window write waits
    max_wait = 40;
    fork
      write_expect(32'h0000_1000 + 4 * 1, 32'h3FF, AxiOkay);
      begin
        wait_cycles(3);
        read_expect(32'h00010, 32'd3564);
      end
    join
    read_expect(32'h0000_1000 + 4 * 1, 32'h3FF);

    // Jet window accesses wait for the RAM port as long as it is busy
    for (int i = 0; i < 4; i++) begin
      int count;
      count = win_count[JetWin];
      write_expect(32'h0001_0000 + 4 * (3 + i), 32'h000A_BC00 + i, AxiOkay);
      read_expect(32'h0001_0000 + 4 * (3 + i), 32'h000A_BC00 + i);
      if (win_count[JetWin] != count + 2) fail("jet window access count");
    end
    max_wait = 4;
  endtask

  // ---------------------------------------------------------------------------
  // LINK TEST REGISTERS
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] test_outputs(logic [31:0] addr);
    logic [63:0] lanes;
    lanes = 64'(link_test);
    case (addr)
      LinkTest0: return lanes[31:0];
      LinkTest1: return lanes[63:32];
      ExchTest:  return 32'(exch_test);
      OutTest:   return 32'(out_test);
      default:   return 32'h0;
    endcase
  endfunction

  // The outputs keep the old value in the handshake cycle and show the new
  // one from the next cycle on.
  task automatic test_write_timing(logic [31:0] addr, logic [31:0] data, logic [31:0] bits);
    logic [31:0] old_outputs;
    old_outputs = test_outputs(addr);
    fork
      write_expect(addr, data, AxiOkay);
      begin
        wait_write_handshake();
        checks++;
        if (test_outputs(addr) !== old_outputs) fail($sformatf("%05h output moved early", addr));
        @(negedge clk);
        if (test_outputs(addr) !== (data & bits)) begin
          fail($sformatf("%05h output %08h, expected %08h", addr, test_outputs(addr), data & bits));
        end
      end
    join
    read_expect(addr, data & bits);
  endtask

  // Returns the number of cycles out_inject_o was not zero during the write,
  // and checks that it was so only in the cycle after the handshake, with the
  // written bits.
  task automatic inject_expect(logic [31:0] data, logic [1:0] resp, logic [3:0] strb,
                               output int pulses);
    bit done = 0;
    pulses = 0;
    fork
      begin
        write_expect(OutTestInject, data, resp, strb);
        done = 1;
      end
      begin
        longint handshake = -1;
        while (!done) begin
          @(negedge clk);
          if (axil_rsp.awready && axil_req.awvalid) handshake = cycle;
          if (out_inject !== '0) begin
            pulses++;
            if (handshake < 0 || cycle != handshake + 1) fail("inject pulse off its cycle");
            if (out_inject !== data[NumTxLinks-1:0]) begin
              fail($sformatf("inject bits %02h, written %08h", out_inject, data));
            end
          end
        end
      end
    join
  endtask

  task automatic test_link_test_regs();
    logic [31:0] data;
    logic [ 1:0] rresp;
    logic [ 1:0] bresp;
    int          pulses;

    // Each register drives its own outputs from the cycle after the write
    test_write_timing(LinkTest0, 32'hA5C3_96E1, LinkTestBits[31:0]);
    test_write_timing(LinkTest1, 32'hFFFF_FFF6, LinkTestBits[63:32]);
    test_write_timing(ExchTest, 32'h0000_0FF9, 32'hF);
    test_write_timing(OutTest, 32'h1234_5696, 32'hFF);
    checks++;
    if ((64'(link_test) & 64'hFFFF_FFFF) !== (64'hA5C3_96E1 & LinkTestBits)) begin
      fail("LINK_TEST1 write moved lanes 0 to 31");
    end
    if (exch_test !== 4'h9 || out_test !== 8'h96) fail("test bits of exchange lanes or links");
    for (int lane = 0; lane < NumLinks; lane++) begin
      test_write_timing(lane < 32 ? LinkTest0 : LinkTest1, 32'h1 << (lane % 32),
                        lane < 32 ? LinkTestBits[31:0] : LinkTestBits[63:32]);
      checks++;
      if (link_test[lane] !== 1'b1) fail($sformatf("LINK_TEST lane %0d", lane));
    end
    test_write_timing(LinkTest0, 32'h0, LinkTestBits[31:0]);
    test_write_timing(LinkTest1, 32'h0, LinkTestBits[63:32]);
    checks++;
    if (link_test !== '0) fail("LINK_TEST not cleared");

    // A partial strobe is refused and changes nothing
    write_expect(OutTest, 32'h0, AxiSlvErr, 4'h1);
    write_expect(ExchTest, 32'h0, AxiSlvErr, 4'hE);
    read_expect(OutTest, 32'h96);
    read_expect(ExchTest, 32'h9);

    // Not shadowed: a pending commit refuses nothing
    @(negedge clk);
    timing_status.commit_pending = 1'b1;
    write_expect(OutTest, 32'h3C, AxiOkay);
    write_expect(ExchTest, 32'h6, AxiOkay);
    write_expect(LinkTest0, 32'h8, AxiOkay);
    read_expect(OutTest, 32'h3C);
    read_expect(LinkTest0, 32'h8 & LinkTestBits[31:0]);
    @(negedge clk);
    timing_status.active_bank = 1'b1;
    read_expect(OutTest, 32'h3C);
    timing_status = '0;

    // A read taken with a write returns the old value
    fork
      axi_write(OutTest, 32'hC1, 4'hF, bresp);
      axi_read(OutTest, data, rresp);
    join
    checks++;
    if (data !== 32'h3C || rresp !== AxiOkay || bresp !== AxiOkay) begin
      fail($sformatf("same-cycle OUT_TEST read %08h", data));
    end
    read_expect(OutTest, 32'hC1);

    // OUT_TEST_INJECT pulses the written bits once and reads as zero
    inject_expect(32'hFFFF_FF5A, AxiOkay, 4'hF, pulses);
    checks++;
    if (pulses != 1) fail($sformatf("inject pulse %0d cycles", pulses));
    inject_expect(32'h0000_0081, AxiOkay, 4'hF, pulses);
    if (pulses != 1) fail($sformatf("inject pulse %0d cycles", pulses));
    inject_expect(32'h0000_00FF, AxiSlvErr, 4'h7, pulses);
    if (pulses != 0) fail("inject pulse of a refused write");
    inject_expect(32'hFFFF_FF00, AxiOkay, 4'hF, pulses);
    if (pulses != 0) fail("inject pulse without link bits");
    read_expect(OutTestInject, 32'h0);
    read_expect(OutTest, 32'hC1);
    if (out_test !== 8'hC1) fail("OUT_TEST moved by an inject");

    write_expect(OutTest, 32'h0, AxiOkay);
    write_expect(ExchTest, 32'h0, AxiOkay);
    write_expect(LinkTest0, 32'h0, AxiOkay);
    checks++;
    if (link_test !== '0 || exch_test !== '0 || out_test !== '0) fail("test bits not cleared");
  endtask

  // ---------------------------------------------------------------------------
  // PRBS STATUS WINDOWS
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] prbs_addr(bit exch, int lane, int word);
    return (exch ? ExchPrbsStatus : PrbsStatus) + 32'(16 * lane + 4 * word);
  endfunction

  function automatic dtau_prbs_status_t random_status();
    dtau_prbs_status_t value;
    value.state  = dtau_prbs_state_e'($urandom_range(2, 0));
    value.losses = 8'($urandom);
    value.errors = $urandom;
    value.words  = {16'($urandom), $urandom};
    return value;
  endfunction

  task automatic set_status(bit exch, int lane, dtau_prbs_status_t value);
    if (exch) exch_prbs_status[lane] = value;
    else prbs_status[lane] = value;
  endtask

  task automatic read_status(bit exch, int lane, dtau_prbs_status_t value, logic [15:0] held);
    read_expect(prbs_addr(exch, lane, 0), {16'h0, value.losses, 6'h0, value.state});
    read_expect(prbs_addr(exch, lane, 1), value.errors);
    read_expect(prbs_addr(exch, lane, 2), value.words[31:0]);
    read_expect(prbs_addr(exch, lane, 3), {16'h0, held});
  endtask

  // Writes to addr and checks that exactly the expected clear output was
  // high, in the handshake cycle only, or that none was when clears is 0.
  task automatic clear_expect(logic [31:0] addr, bit exch, int lane, logic [1:0] resp,
                              bit clears = 1, logic [3:0] strb = 4'hF);
    logic [NumLinks-1:0] lanes_expected;
    logic [NumExchLanes-1:0] exch_expected;
    bit done = 0;
    int pulses = 0;
    lanes_expected = exch ? '0 : NumLinks'(1) << lane;
    exch_expected  = exch ? NumExchLanes'(1) << lane : '0;
    fork
      begin
        write_expect(addr, $urandom, resp, strb);
        done = 1;
      end
      while (!done) begin
        @(negedge clk);
        if (prbs_clear !== '0 || exch_prbs_clear !== '0) begin
          pulses++;
          if (!(axil_rsp.awready && axil_req.awvalid)) fail("status clear outside the handshake");
          if (prbs_clear !== lanes_expected || exch_prbs_clear !== exch_expected) begin
            fail($sformatf(
                 "write %05h cleared lanes %h, exchange lanes %h", addr, prbs_clear, exch_prbs_clear
                 ));
          end
        end
      end
    join
    checks++;
    if (pulses != (clears ? 1 : 0)) begin
      fail($sformatf("write %05h gave %0d clear cycles", addr, pulses));
    end
  endtask

  task automatic test_prbs_status();
    dtau_prbs_status_t lanes[NumLinks];
    dtau_prbs_status_t exch_lanes[NumExchLanes];
    dtau_prbs_status_t first;
    dtau_prbs_status_t second;
    dtau_prbs_status_t seen;  // the value of the AR handshake cycle
    logic [15:0] held[NumLinks];
    logic [15:0] exch_held[NumExchLanes];
    int lane;
    int pulses;
    bit done;

    // Every word of every checker, WORDS_HI before and after a WORDS_LO read
    @(negedge clk);
    foreach (lanes[k]) begin
      lanes[k] = random_status();
      lanes[k].words[47] = k == 0;
      set_status(0, k, lanes[k]);
    end
    foreach (exch_lanes[l]) begin
      exch_lanes[l] = random_status();
      set_status(1, l, exch_lanes[l]);
    end
    foreach (lanes[k]) begin
      read_expect(prbs_addr(0, k, 3), 32'h0);
      read_status(0, k, lanes[k], lanes[k].words[47:32]);
      held[k] = lanes[k].words[47:32];
    end
    foreach (exch_lanes[l]) begin
      read_expect(prbs_addr(1, l, 3), 32'h0);
      read_status(1, l, exch_lanes[l], exch_lanes[l].words[47:32]);
      exch_held[l] = exch_lanes[l].words[47:32];
    end

    // Each checker keeps its own holding register
    @(negedge clk);
    foreach (lanes[k]) set_status(0, k, random_status());
    foreach (exch_lanes[l]) set_status(1, l, random_status());
    foreach (lanes[k]) read_expect(prbs_addr(0, k, 3), 32'(held[k]));
    foreach (exch_lanes[l]) read_expect(prbs_addr(1, l, 3), 32'(exch_held[l]));

    // A write to any word clears its own checker, in the handshake cycle
    for (int word = 0; word < 4; word++) begin
      clear_expect(prbs_addr(0, 0, word), 0, 0, AxiOkay);
      clear_expect(prbs_addr(0, NumLinks - 1, word), 0, NumLinks - 1, AxiOkay);
      clear_expect(prbs_addr(1, word, word), 1, word, AxiOkay);
    end
    for (int k = 0; k < NumLinks; k++) clear_expect(prbs_addr(0, k, k % 4), 0, k, AxiOkay);
    for (int l = 0; l < NumExchLanes; l++) clear_expect(prbs_addr(1, l, 0), 1, l, AxiOkay);

    // Refused, unmapped and other registers' writes clear nothing
    clear_expect(prbs_addr(0, 1, 0), 0, 1, AxiSlvErr, 0, 4'h3);
    clear_expect(prbs_addr(1, 2, 1), 1, 2, AxiSlvErr, 0, 4'h0);
    clear_expect(prbs_addr(0, NumLinks, 0), 0, 0, AxiSlvErr, 0);
    clear_expect(prbs_addr(0, NumLinks, 3), 0, 0, AxiSlvErr, 0);
    clear_expect(prbs_addr(0, 63, 3), 0, 0, AxiSlvErr, 0);
    clear_expect(prbs_addr(1, NumExchLanes, 0), 1, 0, AxiSlvErr, 0);
    clear_expect(prbs_addr(0, 0, 0) + 1, 0, 0, AxiSlvErr, 0);
    clear_expect(LinkTest0, 0, 0, AxiOkay, 0);
    clear_expect(32'h00100, 0, 0, AxiOkay, 0);
    clear_expect(32'h00200, 0, 0, AxiOkay, 0);
    read_expect(prbs_addr(0, NumLinks, 2), 32'h0, AxiSlvErr);
    read_expect(prbs_addr(1, NumExchLanes, 2), 32'h0, AxiSlvErr);

    // Reads clear nothing
    pulses = 0;
    done   = 0;
    fork
      begin
        read_expect(prbs_addr(0, 0, 1), prbs_status[0].errors);
        read_expect(prbs_addr(1, 3, 2), exch_prbs_status[3].words[31:0]);
        done = 1;
      end
      while (!done) begin
        @(negedge clk);
        if (prbs_clear !== '0 || exch_prbs_clear !== '0) pulses++;
      end
    join
    checks++;
    if (pulses != 0) fail("status read raised a clear");

    // A clear leaves the holding register
    lane = NumLinks - 1;
    held[lane] = prbs_status[lane].words[47:32];
    read_expect(prbs_addr(0, lane, 2), prbs_status[lane].words[31:0]);
    clear_expect(prbs_addr(0, lane, 3), 0, lane, AxiOkay);
    clear_expect(prbs_addr(0, lane, 2), 0, lane, AxiOkay);
    @(negedge clk);
    prbs_status[lane] = '0;
    read_expect(prbs_addr(0, lane, 3), 32'(held[lane]));

    // W carrying into bit 32 between the two reads: WORDS_HI keeps the high
    // half of the WORDS_LO read, and only a WORDS_LO read moves it
    lane = NumLinks > 2 ? 2 : 0;
    @(negedge clk);
    prbs_status[lane].words = 48'h0000_FFFF_FFFF;
    read_expect(prbs_addr(0, lane, 2), 32'hFFFF_FFFF);
    @(negedge clk);
    prbs_status[lane].words = 48'h0001_0000_0000;
    read_expect(prbs_addr(0, lane, 3), 32'h0);
    read_expect(prbs_addr(0, lane, 2), 32'h0);
    read_expect(prbs_addr(0, lane, 3), 32'h1);
    @(negedge clk);
    prbs_status[lane].words = 48'hFFFF_0000_0005;
    read_expect(prbs_addr(0, lane, 3), 32'h1);
    read_expect(prbs_addr(0, lane, 0), {
                16'h0, prbs_status[lane].losses, 6'h0, prbs_status[lane].state});
    read_expect(prbs_addr(0, lane, 1), prbs_status[lane].errors);
    read_expect(prbs_addr(0, lane, 3), 32'h1);
    read_expect(prbs_addr(0, lane, 2), 32'h5);
    read_expect(prbs_addr(0, lane, 3), 32'hFFFF);
    @(negedge clk);
    exch_prbs_status[1].words = 48'h7FFF_FFFF_FFFF;
    read_expect(prbs_addr(1, 1, 2), 32'hFFFF_FFFF);
    @(negedge clk);
    exch_prbs_status[1].words = 48'h8000_0000_0000;
    read_expect(prbs_addr(1, 1, 3), 32'h7FFF);
    read_expect(prbs_addr(1, 1, 2), 32'h0);
    read_expect(prbs_addr(1, 1, 3), 32'h8000);
    read_expect(prbs_addr(0, lane, 3), 32'hFFFF);

    // A read returns the status held in its AR handshake cycle: a change in
    // that cycle is seen, a change in the next cycle is not
    for (int word = 0; word < 4; word++) begin
      for (int late = 0; late < 2; late++) begin
        logic [31:0] expected;
        logic [15:0] hold_before;
        @(negedge clk);
        first = random_status();
        second = random_status();
        seen = late ? first : second;
        prbs_status[lane] = first;
        hold_before = prbs_status[lane].words[47:32];
        read_expect(prbs_addr(0, lane, 2), first.words[31:0]);
        case (word)
          0: expected = {16'h0, seen.losses, 6'h0, seen.state};
          1: expected = seen.errors;
          2: expected = seen.words[31:0];
          default: expected = 32'(hold_before);
        endcase
        fork
          read_expect(prbs_addr(0, lane, word), expected);
          begin
            wait_read_handshake();
            if (late) @(negedge clk);
            prbs_status[lane] = second;
          end
        join
        if (word == 2) begin
          read_expect(prbs_addr(0, lane, 3), 32'(seen.words[47:32]));
        end
      end
    end

    // The same for an exchange lane's WORDS_LO and its holding register
    for (int late = 0; late < 2; late++) begin
      @(negedge clk);
      first = random_status();
      second = random_status();
      seen = late ? first : second;
      exch_prbs_status[2] = first;
      fork
        read_expect(prbs_addr(1, 2, 2), seen.words[31:0]);
        begin
          wait_read_handshake();
          if (late) @(negedge clk);
          exch_prbs_status[2] = second;
        end
      join
      read_expect(prbs_addr(1, 2, 3), 32'(seen.words[47:32]));
    end

    // A nonzero holding register stays for the reset check at the end
    @(negedge clk);
    prbs_status = '0;
    exch_prbs_status = '0;
    read_expect(prbs_addr(0, 0, 3), 32'(held[0]));
    if (held[0] == 16'h0) fail("holding register left at zero before the reset");
  endtask

  task automatic test_reset_mid_transaction();
    // Write waiting in B, read waiting in R, then reset
    write_expect(32'h00018, 32'h33, AxiOkay);
    @(negedge clk);
    axil_req.awvalid = 1'b1;
    axil_req.awaddr  = 32'h00018;
    axil_req.wvalid  = 1'b1;
    axil_req.wdata   = 32'h44;
    axil_req.wstrb   = 4'hF;
    axil_req.arvalid = 1'b1;
    axil_req.araddr  = 32'h00010;
    while (!axil_rsp.awready) @(negedge clk);
    @(negedge clk);
    axil_req.awvalid = 1'b0;
    axil_req.wvalid  = 1'b0;
    axil_req.arvalid = 1'b0;
    wait_cycles(2);
    if (!axil_rsp.bvalid || !axil_rsp.rvalid) fail("responses not pending before reset");
    rst_n = 1'b0;
    #1;
    if (axil_rsp.bvalid || axil_rsp.rvalid || axil_rsp.awready || axil_rsp.arready) begin
      fail("AXI valid or ready during reset");
    end
    wait_cycles(3);
    if (axil_rsp.bvalid || axil_rsp.rvalid || axil_rsp.awready || axil_rsp.arready) begin
      fail("AXI valid or ready during reset");
    end

    // Access in the first cycle after reset
    axil_req = '0;
    axil_req.arvalid = 1'b1;
    axil_req.araddr = 32'h00018;
    rst_n = 1'b1;
    @(negedge clk);
    while (!axil_rsp.arready) @(negedge clk);
    @(negedge clk);
    axil_req.arvalid = 1'b0;
    while (!axil_rsp.rvalid) @(negedge clk);
    checks++;
    if (axil_rsp.rdata !== 32'h0 || axil_rsp.rresp !== AxiOkay) fail("first read after reset");
    axil_req.rready = 1'b1;
    @(negedge clk);
    axil_req.rready = 1'b0;
    read_expect(32'h00010, 32'd3564);
  endtask

  initial begin
    clear_inputs();
    rst_n = 1'b0;
    #1;
    wait_cycles(5);
    if (axil_rsp.awready || axil_rsp.arready || axil_rsp.bvalid || axil_rsp.rvalid) begin
      fail("AXI ready or valid in reset");
    end
    rst_n = 1'b1;

    test_reset_values();
    test_access_types();
    test_slverr();
    test_sticky();
    test_counters();
    test_shadow_banks();
    test_energy_sums();
    test_exchange_registers();
    test_ditau_banks();
    test_exch_counters();
    test_exch_sticky();
    test_readout_ctrl();
    test_readout_status();
    test_readout_counts();
    test_readout_sticky();
    test_same_cycle();
    test_windows();
    test_link_test_regs();
    test_prbs_status();
    test_reset_mid_transaction();

    // Everything back at reset values
    test_reset_values();

    if (overlap_count != 0)
      fail($sformatf("two windows asked at once in %0d cycles", overlap_count));

    $display("checks: %0d accesses", checks);
    if (errors == 0 && checks > 200) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", errors);
    end
    $finish;
  end

endmodule

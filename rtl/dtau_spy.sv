// Spy RAM of 64 released crossings with capture and playback.
module dtau_spy #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the start of a crossing is used, and the window bank bit is not.
    // The lane strobes are read by the checks alone.
    input  dtau_pkg::dtau_rel_t                          rel_i,
    input  logic                [Cfg.NumLinks-1:0][31:0] word_i,
    input  logic                                         word_valid_i,
    input  logic                [             2:0]       word_index_i,
    input  logic                [Cfg.NumLinks-1:0]       col_valid_i,
    input  logic                                         col_valid_strobe_i,
    output logic                [Cfg.NumLinks-1:0][31:0] word_o,
    output logic                [Cfg.NumLinks-1:0]       col_valid_o,
    output logic                                         playback_o,
    input  win_req_t                                     win_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output win_rsp_t                                     win_rsp_o
);

  import dtau_pkg::*;

  localparam int unsigned Links = Cfg.NumLinks;
  localparam int unsigned RowWidth = Links * WordBits;
  localparam int unsigned Crossings = 64;
  localparam int unsigned XingBits = 6;
  localparam int unsigned RowSelBits = 3;  // payload word within a crossing
  localparam int unsigned Rows = Crossings * PayloadWords;
  localparam int unsigned RowBits = XingBits + RowSelBits;
  localparam int unsigned CountBits = XingBits + 1;
  localparam int unsigned StepBits = 4;
  localparam int unsigned WordInXingBits = 9;
  localparam int unsigned LinkWords = PayloadWords * Links;
  localparam int unsigned ValidLowWord = 288;  // validity of links 31 to 0
  localparam int unsigned ValidHighWord = 289;  // validity of links 35 to 32
  localparam logic [15:0] CtrlWord = 16'h8000;  // SPY_CTRL, past the RAM words

  // Steps counted from the release cycle R of a crossing
  localparam logic [StepBits-1:0] FirstPlayStep = 4'd1;
  localparam logic [StepBits-1:0] LastPlayStep = StepBits'(PayloadWords);
  localparam logic [StepBits-1:0] ValidRead = StepBits'(PayloadWords);
  localparam logic [StepBits-1:0] ValidLoad = StepBits'(PayloadWords + 1);
  localparam logic [StepBits-1:0] LastStep = StepBits'(CyclesPerBx);
  localparam logic [StepBits-1:0] FirstWordStep = 4'd2;
  localparam logic [StepBits-1:0] LastWordStep = FirstWordStep + StepBits'(PayloadWords - 1);

  typedef enum logic [1:0] {
    ModePass,
    ModeCapture,
    ModePlay
  } mode_e;

  typedef enum logic [2:0] {
    WinIdle,
    WinFetch,
    WinRead,
    WinMerge,
    WinWrite
  } win_state_e;

  // RESET
  // The RAMs keep their contents across a reset, so their controls come only
  // from flops of this unit that a reset clears on a clock edge, two edges
  // after the rest of the block. The requests close by the edge after the
  // reset asserts, before anything sampled from units still clearing can
  // reach a RAM, and open again once the flops hold their reset values.
  logic rst_edge_n;
  logic ram_open;

  dtau_rst_edge u_rst_edge (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_edge_n),
      .open_o(ram_open)
  );

  // CONTROL REGISTER
  logic                  arm_q;
  logic                  playback_q;
  logic                  done_q;
  logic                  busy;
  logic  [CountBits-1:0] capture_count_q;  // crossings started by this capture
  logic  [ XingBits-1:0] play_count_q;  // crossings played since the write

  // CROSSING IN FLIGHT
  mode_e                 mode_q;
  logic  [ XingBits-1:0] xing_q;
  logic  [ StepBits-1:0] step_q;
  logic                  xing_start;
  logic                  start_capture;
  logic                  start_play;
  logic                  capture_end;

  assign busy = arm_q || playback_q || (mode_q != ModePass);
  assign xing_start = rel_i.active && rel_i.start;
  assign start_capture = xing_start && arm_q && !capture_count_q[XingBits];
  assign start_play = xing_start && playback_q;
  assign capture_end = mode_q == ModeCapture && step_q == LastStep && arm_q
      && capture_count_q[XingBits];

  always_ff @(posedge clk_i) begin
    if (!rst_edge_n) begin
      mode_q <= ModePass;
      xing_q <= '0;
      step_q <= 4'd0;
    end else begin
      if (xing_start) begin
        step_q <= 4'd1;
        if (start_capture) begin
          mode_q <= ModeCapture;
          xing_q <= capture_count_q[XingBits-1:0];
        end else if (start_play) begin
          mode_q <= ModePlay;
          xing_q <= play_count_q;
        end else begin
          mode_q <= ModePass;
        end
      end else if (step_q == LastStep) begin
        step_q <= '0;
        mode_q <= ModePass;
      end else if (step_q != '0) begin
        step_q <= step_q + 4'd1;
      end
    end
  end

  // WINDOW DECODE
  // SPY_CTRL and the refusal are decided from the request as it arrives. A
  // RAM access runs from a copy of the request taken then.
  logic win_ctrl;
  logic win_payload;
  logic win_valid_word;
  logic ctrl_write;
  logic ctrl_refused;
  logic write_arm;
  logic write_play;

  assign win_ctrl = win_req_i.addr == CtrlWord;
  assign win_payload = 32'(win_req_i.addr[WordInXingBits-1:0]) < LinkWords
      && win_req_i.addr[15] == 1'b0;
  assign win_valid_word = (32'(win_req_i.addr[WordInXingBits-1:0]) == ValidLowWord
      || 32'(win_req_i.addr[WordInXingBits-1:0]) == ValidHighWord) && win_req_i.addr[15] == 1'b0;

  assign write_arm = win_req_i.wdata[0];
  assign write_play = win_req_i.wdata[1];
  assign ctrl_refused = (write_arm && (write_play || playback_q)) || (write_play && arm_q);

  // WINDOW ACCESS
  win_state_e                      win_state_q;
  win_rsp_t                        win_rsp_q;
  logic                            win_first;  // new request seen in idle
  logic                            win_ram;  // request reaches a RAM
  logic                            win_write_q;
  logic                            win_payload_q;
  logic                            win_high_q;  // validity word 289
  logic       [      XingBits-1:0] win_xing_q;
  logic       [WordInXingBits-1:0] win_word_q;
  logic       [      WordBits-1:0] win_wdata_q;
  logic       [    RowSelBits-1:0] win_row_sel;
  logic       [      XingBits-1:0] win_link;
  logic                            win_valid_low;
  logic                            win_valid_high;
  logic                            win_read_payload;
  logic                            win_write_payload;
  logic                            win_read_valid;
  logic                            win_write_valid;

  assign win_first = win_req_i.valid && win_state_q == WinIdle && !win_rsp_q.done;
  assign win_ram = win_first && !win_ctrl && !busy && (win_payload || win_valid_word);
  assign ctrl_write = win_first && win_ctrl && win_req_i.write && !ctrl_refused;

  assign win_row_sel = win_word_q[RowSelBits-1:0];
  assign win_link = win_word_q[RowSelBits+:XingBits];
  assign win_valid_low = !win_payload_q && !win_high_q;
  assign win_valid_high = !win_payload_q && win_high_q;

  // A write reads the row in the fetch cycle and writes the merged row two
  // cycles later
  assign win_read_payload = win_state_q == WinFetch && win_payload_q;
  assign win_read_valid = win_state_q == WinFetch && !win_payload_q;
  assign win_write_payload = win_state_q == WinWrite && win_payload_q;
  assign win_write_valid = win_state_q == WinWrite && !win_payload_q;

  always_ff @(posedge clk_i) begin
    if (!rst_edge_n) begin
      win_state_q   <= WinIdle;
      win_write_q   <= 1'b0;
      win_payload_q <= 1'b0;
      win_high_q    <= 1'b0;
    end else begin
      unique case (win_state_q)
        WinIdle: begin
          if (win_ram) begin
            win_state_q   <= WinFetch;
            win_write_q   <= win_req_i.write;
            win_payload_q <= win_payload;
            win_high_q    <= 32'(win_req_i.addr[WordInXingBits-1:0]) == ValidHighWord;
          end
        end
        WinFetch: win_state_q <= win_write_q ? WinMerge : WinRead;
        WinMerge: win_state_q <= WinWrite;
        default:  win_state_q <= WinIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_ram) begin
      win_xing_q  <= win_req_i.addr[WordInXingBits+:XingBits];
      win_word_q  <= win_req_i.addr[WordInXingBits-1:0];
      win_wdata_q <= win_req_i.wdata;
    end
  end

  // CONTROL UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_edge_n) begin
      arm_q           <= 1'b0;
      playback_q      <= 1'b0;
      done_q          <= 1'b0;
      capture_count_q <= '0;
      play_count_q    <= '0;
    end else begin
      if (start_capture) begin
        capture_count_q <= capture_count_q + CountBits'(1);
      end
      if (start_play) begin
        play_count_q <= play_count_q + XingBits'(1);
      end
      if (capture_end) begin
        arm_q  <= 1'b0;
        done_q <= 1'b1;
      end

      // A crossing start in the same cycle saw the old value, so the write
      // never meets an increment of the count it restarts.
      if (ctrl_write) begin
        if (write_arm && !arm_q) begin
          arm_q           <= 1'b1;
          done_q          <= 1'b0;
          capture_count_q <= '0;
        end else if (!write_arm) begin
          arm_q <= 1'b0;
        end
        if (write_play && !playback_q) begin
          playback_q   <= 1'b1;
          play_count_q <= '0;
        end else if (!write_play) begin
          playback_q <= 1'b0;
        end
      end
    end
  end

  // PAYLOAD RAM
  logic                      play_read;
  logic                      capture_write;
  logic                      payload_req;
  logic                      payload_we;
  logic [ RowBits-1:0]       payload_addr;
  logic [RowWidth-1:0]       payload_wdata;
  logic [RowWidth-1:0]       payload_rdata;
  logic [   Links-1:0][31:0] merge_row_q;  // row of a window write

  assign play_read = mode_q == ModePlay && step_q >= FirstPlayStep && step_q <= LastPlayStep;
  assign capture_write = mode_q == ModeCapture && step_q >= FirstWordStep && step_q <= LastWordStep;
  assign payload_req = ram_open
      && (play_read || capture_write || win_read_payload || win_write_payload);
  assign payload_we = ram_open && (capture_write || win_write_payload);

  always_comb begin
    if (play_read) begin
      payload_addr = {xing_q, RowSelBits'(step_q - FirstPlayStep)};
    end else if (capture_write) begin
      payload_addr = {xing_q, RowSelBits'(step_q - FirstWordStep)};
    end else begin
      payload_addr = {win_xing_q, win_row_sel};
    end
  end

  // The lane word register has no reset, so word_i moves on clock edges only
  assign payload_wdata = capture_write ? word_i : merge_row_q;

  dtau_ram_1p #(
      .Words   (Rows),
      .Width   (RowWidth),
      .Retained(1'b1)
  ) u_payload_ram (
      .clk_i  (clk_i),
      .req_i  (payload_req),
      .we_i   (payload_we),
      .addr_i (payload_addr),
      .wdata_i(payload_wdata),
      .rdata_o(payload_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (win_state_q == WinMerge && win_payload_q) begin
      for (int link = 0; link < Links; link++) begin
        merge_row_q[link] <= (win_link == XingBits'(link)) ? win_wdata_q
            : payload_rdata[link*WordBits+:WordBits];
      end
    end
  end

  // Link select of a window read, kept inside the row
  logic [WordBits-1:0] payload_word;

  always_comb begin
    payload_word = '0;
    for (int link = 0; link < Links; link++) begin
      if (win_link == XingBits'(link)) begin
        payload_word = payload_rdata[link*WordBits+:WordBits];
      end
    end
  end

  // VALIDITY RAM
  // The validity of a captured crossing is written in the cycle after its
  // last step, from registers. That cycle is step 1 of the next crossing,
  // which reads no validity, and a window access that arrives in it reaches
  // the RAM a cycle later.
  logic                valid_req;
  logic                valid_we;
  logic [XingBits-1:0] valid_addr;
  logic [   Links-1:0] valid_rdata;
  logic [   Links-1:0] valid_word_q;  // replayed, captured or merged validity
  logic [XingBits-1:0] valid_xing_q;  // crossing of the captured validity
  logic                valid_write_q;  // captured validity waits for the RAM
  logic [   Links-1:0] valid_merged;
  logic                play_valid_read;
  logic                capture_valid;

  assign play_valid_read = mode_q == ModePlay && step_q == ValidRead;
  assign capture_valid = mode_q == ModeCapture && step_q == LastStep;
  assign valid_req = ram_open
      && (play_valid_read || valid_write_q || win_read_valid || win_write_valid);
  assign valid_we = ram_open && (valid_write_q || win_write_valid);

  always_comb begin
    if (play_valid_read) begin
      valid_addr = xing_q;
    end else if (valid_write_q) begin
      valid_addr = valid_xing_q;
    end else begin
      valid_addr = win_xing_q;
    end
  end

  always_comb begin
    valid_merged = valid_rdata;
    for (int link = 0; link < Links; link++) begin
      if (link < WordBits && win_valid_low) begin
        valid_merged[link] = win_wdata_q[link%WordBits];
      end else if (link >= WordBits && win_valid_high) begin
        valid_merged[link] = win_wdata_q[link%WordBits];
      end
    end
  end

  dtau_ram_1p #(
      .Words   (Crossings),
      .Width   (Links),
      .Retained(1'b1)
  ) u_valid_ram (
      .clk_i  (clk_i),
      .req_i  (valid_req),
      .we_i   (valid_we),
      .addr_i (valid_addr),
      .wdata_i(valid_word_q),
      .rdata_o(valid_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_edge_n) begin
      valid_write_q <= 1'b0;
    end else begin
      valid_write_q <= capture_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid) begin
      valid_word_q <= col_valid_i;
      valid_xing_q <= xing_q;
    end else if (mode_q == ModePlay && step_q == ValidLoad) begin
      valid_word_q <= valid_rdata;
    end else if (win_state_q == WinMerge && !win_payload_q) begin
      valid_word_q <= valid_merged;
    end
  end

  // GRID SIDE
  // A replayed row is read at R + 1 + w and held by the RAM, so the grid
  // takes word w at R + 2 + w as it takes a released word.
  assign word_o      = (mode_q == ModePlay) ? payload_rdata : word_i;
  assign col_valid_o = (mode_q == ModePlay) ? valid_word_q : col_valid_i;

  // Decided in the release cycle, so the grid takes it with the tag
  assign playback_o  = start_play;

  // WINDOW RESPONSE
  logic [        63:0] valid_word_pair;  // validity words 288 and 289
  logic [WordBits-1:0] ctrl_value;

  assign valid_word_pair = 64'(valid_rdata);
  assign ctrl_value = {28'b0, busy, done_q, playback_q, arm_q};

  // The register block passes the response through its target select, so it
  // leaves a flop here. A SPY_CTRL access or a refused one is answered from
  // the arrival cycle, a RAM read from the cycle after the fetch, and a write
  // from its merge cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_edge_n) begin
      win_rsp_q <= '0;
    end else begin
      win_rsp_q <= '0;
      if (win_first && (win_ctrl || !win_ram)) begin
        win_rsp_q.done  <= 1'b1;
        win_rsp_q.error <= win_ctrl ? (win_req_i.write && ctrl_refused) : 1'b1;
        win_rsp_q.rdata <= (win_ctrl && !win_req_i.write) ? ctrl_value : '0;
      end else if (win_state_q == WinRead) begin
        win_rsp_q.done <= 1'b1;
        if (win_payload_q) begin
          win_rsp_q.rdata <= payload_word;
        end else begin
          win_rsp_q.rdata <= win_valid_high ? valid_word_pair[63:32] : valid_word_pair[31:0];
        end
      end else if (win_state_q == WinMerge) begin
        win_rsp_q.done <= 1'b1;
      end
    end
  end

  assign win_rsp_o = win_rsp_q;

  // ASSERTIONS
  // The resets only disable the checks below, they are not sampled as data.
  // The checks wait for the retimed reset too, since the step counter runs
  // on for up to two edges after rst_ni falls.
  // verilator lint_off SYNCASYNCNET
  logic checks_off;

  assign checks_off = !rst_ni || !rst_edge_n;

  a_one_payload_user :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      {play_read, capture_write, win_read_payload, win_write_payload}
  ));

  a_one_valid_user :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      {play_valid_read, valid_write_q, win_read_valid, win_write_valid}
  ));

  a_modes_exclusive :
  assert property (@(posedge clk_i) disable iff (checks_off) !(arm_q && playback_q));

  a_capture_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) capture_count_q <= CountBits'(Crossings));

  a_step_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) step_q <= LastStep);

  a_word_on_schedule :
  assert property (@(posedge clk_i) disable iff (checks_off)
      word_valid_i |-> step_q == FirstWordStep + StepBits'(word_index_i));

  a_schedule_has_word :
  assert property (@(posedge clk_i) disable iff (checks_off)
      step_q >= FirstWordStep && step_q <= LastWordStep
      |-> word_valid_i && step_q == FirstWordStep + StepBits'(word_index_i));

  a_playback_at_release :
  assert property (@(posedge clk_i) disable iff (checks_off) playback_o |=> mode_q == ModePlay);

  a_strobe_on_schedule :
  assert property (@(posedge clk_i) disable iff (checks_off)
      col_valid_strobe_i |-> step_q == LastStep);

  a_schedule_has_strobe :
  assert property (@(posedge clk_i) disable iff (checks_off)
      step_q == LastStep |-> col_valid_strobe_i);

  a_ram_only_idle :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_state_q != WinIdle |-> win_req_i.valid && !busy);

  a_done_one_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off) win_rsp_q.done |=> !win_rsp_q.done);

  a_done_only_on_request :
  assert property (@(posedge clk_i) disable iff (checks_off) win_rsp_o.done |-> win_req_i.valid);

  a_request_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_req_i.valid && !win_rsp_o.done |=> win_req_i.valid && $stable(
      win_req_i.addr
  ) && $stable(
      win_req_i.write
  ) && $stable(
      win_req_i.wdata
  ));
  // verilator lint_on SYNCASYNCNET

endmodule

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
  localparam logic [StepBits-1:0] LastPayloadRead = StepBits'(PayloadWords - 1);
  localparam logic [StepBits-1:0] ValidRead = StepBits'(PayloadWords);
  localparam logic [StepBits-1:0] ValidLoad = StepBits'(PayloadWords + 1);
  localparam logic [StepBits-1:0] LastStep = StepBits'(CyclesPerBx);
  localparam logic [StepBits-1:0] FirstWordStep = 4'd2;

  typedef enum logic [1:0] {
    ModePass,
    ModeCapture,
    ModePlay
  } mode_e;

  typedef enum logic [1:0] {
    WinIdle,
    WinRead,
    WinMerge,
    WinWrite
  } win_state_e;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModePass;
      xing_q <= '0;
      step_q <= '0;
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
  logic                      win_ctrl;
  logic                      win_payload;
  logic                      win_valid_low;
  logic                      win_valid_high;
  logic [      XingBits-1:0] win_xing;
  logic [WordInXingBits-1:0] win_word;
  logic [    RowSelBits-1:0] win_row_sel;
  logic [      XingBits-1:0] win_link;
  logic                      ctrl_write;
  logic                      ctrl_refused;
  logic                      write_arm;
  logic                      write_play;

  assign win_xing       = win_req_i.addr[WordInXingBits+:XingBits];
  assign win_word       = win_req_i.addr[WordInXingBits-1:0];
  assign win_row_sel    = win_word[RowSelBits-1:0];
  assign win_link       = win_word[RowSelBits+:XingBits];
  assign win_ctrl       = win_req_i.addr == CtrlWord;
  assign win_payload    = 32'(win_word) < LinkWords && win_req_i.addr[15] == 1'b0;
  assign win_valid_low  = 32'(win_word) == ValidLowWord && win_req_i.addr[15] == 1'b0;
  assign win_valid_high = 32'(win_word) == ValidHighWord && win_req_i.addr[15] == 1'b0;

  assign write_arm      = win_req_i.wdata[0];
  assign write_play     = win_req_i.wdata[1];
  assign ctrl_refused   = (write_arm && (write_play || playback_q)) || (write_play && arm_q);

  // WINDOW ACCESS
  win_state_e win_state_q;
  win_rsp_t   win_rsp_q;
  logic       win_first;  // new request seen in idle
  logic       win_ram;  // request reaches a RAM
  logic       win_read_payload;
  logic       win_write_payload;
  logic       win_read_valid;
  logic       win_write_valid;

  assign win_first = win_req_i.valid && win_state_q == WinIdle && !win_rsp_q.done;
  assign win_ram = win_first && !win_ctrl && !busy && (win_payload || win_valid_low
      || win_valid_high);
  assign ctrl_write = win_first && win_ctrl && win_req_i.write && !ctrl_refused;

  // A write reads the row first and writes the merged row two cycles later
  assign win_read_payload = win_ram && win_payload;
  assign win_read_valid = win_ram && !win_payload;
  assign win_write_payload = win_state_q == WinWrite && win_payload;
  assign win_write_valid = win_state_q == WinWrite && !win_payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q <= WinIdle;
    end else begin
      unique case (win_state_q)
        WinIdle: begin
          if (win_ram) begin
            win_state_q <= win_req_i.write ? WinMerge : WinRead;
          end
        end
        WinMerge: win_state_q <= WinWrite;
        default:  win_state_q <= WinIdle;
      endcase
    end
  end

  // CONTROL UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
  logic [   Links-1:0][31:0] play_word_q;  // replayed word, or the merged row of a write

  assign play_read = start_play || (mode_q == ModePlay && step_q != '0
      && step_q <= LastPayloadRead);
  assign capture_write = mode_q == ModeCapture && word_valid_i;
  assign payload_req = play_read || capture_write || win_read_payload || win_write_payload;
  assign payload_we = capture_write || win_write_payload;

  always_comb begin
    if (start_play) begin
      payload_addr = {play_count_q, RowSelBits'(0)};
    end else if (play_read) begin
      payload_addr = {xing_q, step_q[RowSelBits-1:0]};
    end else if (capture_write) begin
      payload_addr = {xing_q, word_index_i};
    end else begin
      payload_addr = {win_xing, win_row_sel};
    end
  end

  assign payload_wdata = capture_write ? word_i : play_word_q;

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
    if (mode_q == ModePlay && step_q != '0 && step_q <= ValidRead) begin
      play_word_q <= payload_rdata;
    end else if (win_state_q == WinMerge && win_payload) begin
      for (int link = 0; link < Links; link++) begin
        play_word_q[link] <= (win_link == XingBits'(link)) ? win_req_i.wdata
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
  logic                valid_req;
  logic                valid_we;
  logic [XingBits-1:0] valid_addr;
  logic [   Links-1:0] valid_rdata;
  logic [   Links-1:0] play_valid_q;  // replayed validity, or the merged word of a write
  logic [   Links-1:0] valid_merged;
  logic                play_valid_read;
  logic                capture_valid_write;

  assign play_valid_read = mode_q == ModePlay && step_q == ValidRead;
  assign capture_valid_write = mode_q == ModeCapture && col_valid_strobe_i;
  assign valid_req = play_valid_read || capture_valid_write || win_read_valid || win_write_valid;
  assign valid_we = capture_valid_write || win_write_valid;
  assign valid_addr = (play_valid_read || capture_valid_write) ? xing_q : win_xing;

  always_comb begin
    valid_merged = valid_rdata;
    for (int link = 0; link < Links; link++) begin
      if (link < WordBits && win_valid_low) begin
        valid_merged[link] = win_req_i.wdata[link%WordBits];
      end else if (link >= WordBits && win_valid_high) begin
        valid_merged[link] = win_req_i.wdata[link%WordBits];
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
      .wdata_i(capture_valid_write ? col_valid_i : play_valid_q),
      .rdata_o(valid_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (mode_q == ModePlay && step_q == ValidLoad) begin
      play_valid_q <= valid_rdata;
    end else if (win_state_q == WinMerge && !win_payload) begin
      play_valid_q <= valid_merged;
    end
  end

  // GRID SIDE
  assign word_o      = (mode_q == ModePlay) ? play_word_q : word_i;
  assign col_valid_o = (mode_q == ModePlay) ? play_valid_q : col_valid_i;

  // Decided in the release cycle, so the grid takes it with the tag
  assign playback_o = start_play;

  // WINDOW RESPONSE
  logic [        63:0] valid_word_pair;  // validity words 288 and 289
  logic [WordBits-1:0] ctrl_value;

  assign valid_word_pair = 64'(valid_rdata);
  assign ctrl_value = {28'b0, busy, done_q, playback_q, arm_q};

  // The register block passes the response through its target select, so it
  // leaves a flop here. A write is answered from its merge cycle and keeps its
  // latency, while reads and refused accesses take one cycle more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_rsp_q <= '0;
    end else begin
      win_rsp_q <= '0;
      if (win_first && (win_ctrl || !win_ram)) begin
        win_rsp_q.done  <= 1'b1;
        win_rsp_q.error <= win_ctrl ? (win_req_i.write && ctrl_refused) : 1'b1;
        win_rsp_q.rdata <= (win_ctrl && !win_req_i.write) ? ctrl_value : '0;
      end else if (win_state_q == WinRead) begin
        win_rsp_q.done <= 1'b1;
        if (win_payload) begin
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
  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  a_one_payload_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {play_read, capture_write, win_read_payload, win_write_payload}
  ));

  a_one_valid_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {play_valid_read, capture_valid_write, win_read_valid, win_write_valid}
  ));

  a_modes_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(arm_q && playback_q));

  a_capture_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_count_q <= CountBits'(Crossings));

  a_word_on_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i |-> step_q == FirstWordStep + StepBits'(word_index_i));

  a_playback_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) playback_o |=> mode_q == ModePlay);

  a_strobe_on_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_valid_strobe_i |-> step_q == LastStep);

  a_ram_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_state_q != WinIdle |-> win_req_i.valid && !busy);

  a_done_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_rsp_q.done |=> !win_rsp_q.done);

  a_done_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_rsp_o.done |-> win_req_i.valid);

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_req_i.valid && !win_rsp_o.done |=> win_req_i.valid && $stable(
      win_req_i.addr
  ) && $stable(
      win_req_i.write
  ) && $stable(
      win_req_i.wdata
  ));
  // verilator lint_on SYNCASYNCNET

endmodule

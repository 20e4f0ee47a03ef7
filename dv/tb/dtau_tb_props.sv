module dtau_tb_props
  import dtau_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           armed_i,      // low until the first edge has set the DUT state
  input  int             cycle_i,
  input  dtau_link_t     link_tx_i[NumTxLinks],
  input  dtau_axil_req_t axil_req_i,
  input  dtau_axil_rsp_t axil_rsp_i,
  input  logic           irq_i,
  output int unsigned    failures_o
);

  // ---------------------------------------------------------------------------
  // PORT STATE
  // ---------------------------------------------------------------------------

  logic quiet;
  logic aw_taken;
  logic b_taken;
  logic ar_taken;
  logic r_taken;
  logic relock_taken;
  int unsigned writes_open;
  int unsigned reads_open;
  logic relock_seen;
  logic tx_idle;
  logic [3:0] tx_word[NumTxLinks];  // index of the word at the previous edge, NoWord when idle

  localparam logic [3:0] NoWord = 4'hF;
  localparam logic [17:0] OutTestAddr = 18'h000CC;
  localparam int TestSettle = 2 * FrameWords + 8;  // cycles after a pattern word before link 7 checks

  // OUT_TEST as written, and the links that carry pattern words (from the second cycle after
  // the write), for which the frame rules do not hold
  logic [NumTxLinks-1:0] out_test;
  logic [NumTxLinks-1:0] pattern;
  logic [NumTxLinks-1:0] pattern_before;
  logic [NumTxLinks-1:0] framing_off;  // either side of the edge, for disable iff
  int unsigned           since_test[NumTxLinks];
  localparam logic [3:0] LastWord = 4'(FrameWords - 1);

  initial failures_o = 0;

  assign quiet = !axil_rsp_i.awready && !axil_rsp_i.wready && !axil_rsp_i.arready &&
      !axil_rsp_i.bvalid && !axil_rsp_i.rvalid && tx_idle && !irq_i;

  always_comb begin
    tx_idle = 1'b1;
    for (int j = 0; j < NumTxLinks; j++) tx_idle &= !link_tx_i[j].valid;
  end

  assign aw_taken = axil_req_i.awvalid && axil_rsp_i.awready;
  assign b_taken = axil_rsp_i.bvalid && axil_req_i.bready;
  assign ar_taken = axil_req_i.arvalid && axil_rsp_i.arready;
  assign r_taken = axil_rsp_i.rvalid && axil_req_i.rready;
  assign relock_taken = aw_taken && axil_req_i.awaddr[AddrBits-1:0] == RegCtrl &&
      axil_req_i.wdata[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open <= 0;
      reads_open  <= 0;
      relock_seen <= 1'b0;
    end else begin
      writes_open <= writes_open + 32'(aw_taken) - 32'(b_taken);
      reads_open  <= reads_open + 32'(ar_taken) - 32'(r_taken);
      if (relock_taken) relock_seen <= 1'b1;
      else if (link_tx_i[0].valid && !tx_word_valid(tx_word[0])) relock_seen <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_test <= '0;
      pattern  <= '0;
    end else begin
      if (aw_taken && axil_req_i.awaddr[17:0] == OutTestAddr && axil_req_i.wvalid &&
          axil_req_i.wstrb == 4'hF) begin
        out_test <= axil_req_i.wdata[NumTxLinks-1:0];
      end
      pattern <= out_test;
    end
  end

  always_ff @(posedge clk_i) pattern_before <= pattern;

  assign framing_off = pattern | pattern_before;

  for (genvar j = 0; j < NumTxLinks; j++) begin : g_word
    always_ff @(posedge clk_i) begin
      if (rst_ni !== 1'b1 || pattern[j]) since_test[j] <= 0;
      else if (since_test[j] < TestSettle) since_test[j] <= since_test[j] + 1;
    end

    always_ff @(posedge clk_i) begin
      if (link_tx_i[j].valid !== 1'b1 || pattern[j]) tx_word[j] <= NoWord;
      else if (link_tx_i[j].sof) tx_word[j] <= '0;
      else if (tx_word[j] != NoWord) tx_word[j] <= tx_word[j] + 4'd1;
    end
  end

  function automatic logic tx_word_valid(logic [3:0] word);
    return word != NoWord;
  endfunction

  function automatic void fail(string name);
    failures_o++;
    $display("ASSERTION %s failed at cycle %0d", name, $sampled(cycle_i));
  endfunction

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------

  a_reset_quiet :
  assert property (@(posedge clk_i) disable iff (!armed_i) !rst_ni |-> quiet)
  else fail("reset_quiet");

  // Internal reset is released on the second edge after rst_ni rises.
  a_release_quiet :
  assert property (@(posedge clk_i) disable iff (!armed_i) $rose(rst_ni) |-> quiet ##1 quiet)
  else fail("release_quiet");

  // ---------------------------------------------------------------------------
  // AXI4-LITE SLAVE
  // ---------------------------------------------------------------------------

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_rsp_i.bvalid && !axil_req_i.bready |=> axil_rsp_i.bvalid && $stable(axil_rsp_i.bresp))
  else fail("b_stable");

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_rsp_i.rvalid && !axil_req_i.rready |=>
      axil_rsp_i.rvalid && $stable(axil_rsp_i.rdata) && $stable(axil_rsp_i.rresp))
  else fail("r_stable");

  a_b_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_rsp_i.bvalid |-> axil_rsp_i.bresp inside {AxiOkay, AxiSlvErr})
  else fail("b_legal");

  a_r_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_rsp_i.rvalid |-> axil_rsp_i.rresp inside {AxiOkay, AxiSlvErr})
  else fail("r_legal");

  a_b_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_rsp_i.bvalid |-> writes_open != 0)
  else fail("b_requested");

  a_r_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_rsp_i.rvalid |-> reads_open != 0)
  else fail("r_requested");

  a_aw_with_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_req_i.awvalid && axil_req_i.wvalid |-> axil_rsp_i.awready == axil_rsp_i.wready)
  else fail("aw_with_w");

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      aw_taken |-> writes_open == 0)
  else fail("one_write");

  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      ar_taken |-> reads_open == 0)
  else fail("one_read");

  // ---------------------------------------------------------------------------
  // AXI4-LITE MASTER
  // ---------------------------------------------------------------------------

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_req_i.awvalid && !axil_rsp_i.awready |=>
      axil_req_i.awvalid && $stable(axil_req_i.awaddr))
  else fail("aw_held");

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_req_i.wvalid && !axil_rsp_i.wready |=> axil_req_i.wvalid && $stable(axil_req_i.wdata))
  else fail("w_held");

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      axil_req_i.arvalid && !axil_rsp_i.arready |=>
      axil_req_i.arvalid && $stable(axil_req_i.araddr))
  else fail("ar_held");

  // ---------------------------------------------------------------------------
  // OUTPUT FRAMES
  // ---------------------------------------------------------------------------

  for (genvar j = 0; j < NumTxLinks; j++) begin : g_tx
    a_sof_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i || framing_off[j])
        link_tx_i[j].sof |-> link_tx_i[j].valid)
    else fail($sformatf("tx%0d_sof_valid", j));

    a_start_sof :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i || framing_off[j])
        link_tx_i[j].valid && !tx_word_valid(tx_word[j]) |-> link_tx_i[j].sof)
    else fail($sformatf("tx%0d_start_sof", j));

    a_frame_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i || framing_off[j])
        link_tx_i[j].valid && tx_word_valid(tx_word[j]) |->
        (link_tx_i[j].sof == (tx_word[j] == LastWord)))
    else fail($sformatf("tx%0d_frame_length", j));

    a_frame_complete :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i || framing_off[j])
        !link_tx_i[j].valid && tx_word_valid(tx_word[j]) |-> tx_word[j] == LastWord)
    else fail($sformatf("tx%0d_frame_complete", j));

    // Frames may only stop after a relock request, since the block stays locked otherwise.
    a_continuous :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i || framing_off[j])
        !link_tx_i[j].valid && tx_word_valid(tx_word[j]) |-> relock_seen)
    else fail($sformatf("tx%0d_continuous", j));
  end

  // The di-tau frame of a crossing leaves a fixed time after its tau frame, whatever the
  // exchange lanes carry. Verilator takes $past only of a plain signal here.
  localparam int DitauDelay = int'(DitauOffset) - int'(OutputOffset);

  logic tau_start;
  logic ditau_start;

  logic ditau_settled;

  assign tau_start   = link_tx_i[0].valid && link_tx_i[0].sof;
  assign ditau_start = link_tx_i[DitauLink].valid && link_tx_i[DitauLink].sof;
  // The simulators differ in whether disable iff sees the values before or after the edge,
  // so the written register, a cycle ahead of the pattern, counts too.
  assign ditau_settled = since_test[0] >= TestSettle && since_test[DitauLink] >= TestSettle &&
      !out_test[0] && !out_test[DitauLink] && !pattern[0] && !pattern[DitauLink];

  a_ditau_after_tau :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i || !ditau_settled)
      tau_start |-> ##DitauDelay ditau_start)
  else fail("ditau_after_tau");

  a_ditau_from_tau :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i || !ditau_settled)
      ditau_start |-> $past(tau_start, DitauDelay))
  else fail("ditau_from_tau");

endmodule

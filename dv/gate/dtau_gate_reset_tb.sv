// Reset test of the netlist from an unknown start.
module dtau_gate_reset_tb;
  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int NumLinks = int'(Cfg.NumLinks);
  localparam int ResetCycles = 8;
  localparam int ReleaseCycles = 2;  // the synchronizer releases on the second edge
  localparam int IdleCycles = 64;
  localparam int AxiControls = 5;
  localparam int Controls = NumTxLinks + AxiControls + 2;  // with DAQ valid and interrupt

  logic           clk;
  logic           rst_ni;
  logic           bc0;
  dtau_link_t     link_rx  [    NumLinks];
  dtau_link_t     exch_rx  [NumExchLanes];
  dtau_link_t     link_tx  [  NumTxLinks];
  dtau_axil_req_t axil_req;
  dtau_axil_rsp_t axil_rsp;
  logic           irq;
  dtau_daq_t      daq_tx;
  logic           busy;
  int             errors;

  dtau_top #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .bc0_i      (bc0),
      .link_rx_i  (link_rx),
      .exch_rx_i  (exch_rx),
      .link_tx_o  (link_tx),
      .axil_req_i (axil_req),
      .axil_rsp_o (axil_rsp),
      .irq_o      (irq),
      .l1a_i      (1'b0),
      .ecr_i      (1'b0),
      .daq_tx_o   (daq_tx),
      .daq_ready_i(1'b1),
      .busy_o     (busy)
  );

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  // CONTROL OUTPUTS
  function automatic logic [Controls-1:0] controls();
    logic [NumTxLinks-1:0] tx_valid;
    for (int link = 0; link < NumTxLinks; link++) begin
      tx_valid[NumTxLinks-1-link] = link_tx[link].valid;
    end
    return {
      tx_valid,
      axil_rsp.awready,
      axil_rsp.wready,
      axil_rsp.bvalid,
      axil_rsp.arready,
      axil_rsp.rvalid,
      daq_tx.valid,
      irq
    };
  endfunction

  task automatic check(string phase, int cycle, bit in_reset);
    logic [Controls-1:0] value = controls();
    if ($isunknown(value)) begin
      errors++;
      $error("%s cycle %0d: control outputs unknown (%b)", phase, cycle, value);
    end else if (in_reset && value != '0) begin
      errors++;
      $error("%s cycle %0d: control outputs %b asserted in reset", phase, cycle, value);
    end

    // Busy is held high through reset and stays high while unlocked
    if (busy !== 1'b1) begin
      errors++;
      $error("%s cycle %0d: busy_o is %b", phase, cycle, busy);
    end
  endtask

  // SEQUENCE
  // Every flop of the netlist starts unknown. Only reset is driven at first,
  // so nothing but the reset can make the outputs known.
  initial begin
    errors = 0;
    rst_ni = 1'b0;
    bc0 = 1'b0;
    axil_req = '0;
    for (int link = 0; link < NumLinks; link++) begin
      link_rx[link] = '0;
    end
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      exch_rx[lane] = '0;
    end

    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        check("reset", cycle, 1'b1);
      end
    end

    rst_ni = 1'b1;
    for (int cycle = 0; cycle < ReleaseCycles; cycle++) begin
      @(negedge clk);
      check("release", cycle, 1'b1);
    end

    for (int cycle = 0; cycle < IdleCycles; cycle++) begin
      @(negedge clk);
      check("idle", cycle, 1'b0);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

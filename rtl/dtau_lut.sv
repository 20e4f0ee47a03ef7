// Configuration LUT with one RAM replica per lookup port and a register window.
// The sizes come from the instance, Cfg is kept for the common interface.
/* verilator lint_off UNUSEDPARAM */
module dtau_lut #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 10,
    parameter int unsigned Ports = 1,
    parameter logic [Width-1:0] Default = '0,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic     [Ports-1:0]               lookup_valid_i,
    input  logic     [Ports-1:0]               lookup_bank_i,
    input  logic     [Ports-1:0][AddrBits-1:0] lookup_addr_i,
    output logic     [Ports-1:0]               lookup_valid_o,  // two cycles after the request
    output logic     [Ports-1:0][   Width-1:0] lookup_data_o,
    output logic     [Ports-1:0]               lookup_sec_o,
    output logic     [Ports-1:0]               lookup_ded_o,
    input  win_req_t                           win_req_i,
    output win_rsp_t                           win_rsp_o,
    output logic                               init_done_o
);

  localparam int unsigned WinAddrBits = $bits(win_req_i.addr);

  typedef enum logic [1:0] {
    WinIdle,
    WinRead,
    WinAck
  } win_state_e;

  // The one bank of this landing serves every lookup, so the bank bit is
  // only carried for now.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Ports-1:0] lookup_bank_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign lookup_bank_unused = lookup_bank_i;

  // INIT PASS
  logic                init_active_q;
  logic                init_done_q;
  logic [AddrBits-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
      init_addr_q   <= '0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == Words - 1) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // WINDOW REQUEST DECODE
  win_state_e win_state_q;
  logic       slot_free;
  logic       win_bad;
  logic       win_take;
  logic       win_issue;

  assign slot_free = ~|lookup_valid_i;
  assign win_bad   = (32'(win_req_i.addr) >= Words) || (win_req_i.write && win_req_i.active);
  assign win_take  = (win_state_q == WinIdle) && win_req_i.valid && init_done_q;
  assign win_issue = win_take && !win_bad && slot_free;

  // PORT ARBITRATION
  // The init pass takes every slot. Lookups made meanwhile belong to
  // crossings released before init was done, which use the default anyway.
  logic [Ports-1:0]               ram_req;
  logic [Ports-1:0]               ram_we;
  logic [Ports-1:0][AddrBits-1:0] ram_addr;
  logic [Ports-1:0][   Width-1:0] ram_wdata;
  logic [Ports-1:0][   Width-1:0] ram_rdata;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      ram_req[port]   = 1'b0;
      ram_we[port]    = 1'b0;
      ram_addr[port]  = lookup_addr_i[port];
      ram_wdata[port] = win_req_i.wdata[Width-1:0];
      if (init_active_q) begin
        ram_req[port]   = 1'b1;
        ram_we[port]    = 1'b1;
        ram_addr[port]  = init_addr_q;
        ram_wdata[port] = Default;
      end else if (lookup_valid_i[port]) begin
        ram_req[port] = 1'b1;
      end else if (win_issue) begin
        ram_req[port]  = win_req_i.write || (port == 0);
        ram_we[port]   = win_req_i.write;
        ram_addr[port] = win_req_i.addr[AddrBits-1:0];
      end
    end
  end

  // REPLICAS
  for (genvar port = 0; port < Ports; port++) begin : gen_replica
    dtau_ram_1p #(
        .Words(Words),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[port]),
        .we_i   (ram_we[port]),
        .addr_i (ram_addr[port]),
        .wdata_i(ram_wdata[port]),
        .rdata_o(ram_rdata[port])
    );
  end

  // LOOKUP PIPELINE
  // Stage 1 is the RAM output, stage 2 the registered result. The decode
  // between them is a plain copy until the entries carry SECDED.
  logic [Ports-1:0] read_valid_q;
  logic [Ports-1:0] read_init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= '0;
      read_init_q    <= '0;
      lookup_valid_o <= '0;
    end else begin
      read_valid_q   <= lookup_valid_i;
      read_init_q    <= {Ports{init_active_q}};
      lookup_valid_o <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < Ports; port++) begin
      if (read_valid_q[port]) begin
        lookup_data_o[port] <= read_init_q[port] ? Default : ram_rdata[port];
      end
    end
  end

  assign lookup_sec_o = '0;
  assign lookup_ded_o = '0;

  // WINDOW ACCESS
  win_state_e        win_state_d;
  logic              rsp_done_q;
  logic              rsp_error_q;
  logic       [31:0] rsp_rdata_q;

  always_comb begin
    win_state_d = win_state_q;
    unique case (win_state_q)
      WinIdle: begin
        if (win_take && win_bad) begin
          win_state_d = WinAck;
        end else if (win_issue) begin
          win_state_d = win_req_i.write ? WinAck : WinRead;
        end
      end
      WinRead: win_state_d = WinAck;
      WinAck:  win_state_d = WinIdle;
      default: win_state_d = WinIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q <= WinIdle;
      rsp_done_q  <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      win_state_q <= win_state_d;
      rsp_done_q  <= (win_state_d == WinAck);
      if (win_state_q == WinIdle && win_take && win_bad) begin
        rsp_error_q <= 1'b1;
        rsp_rdata_q <= '0;
      end else if (win_state_q == WinIdle && win_issue) begin
        rsp_error_q <= 1'b0;
        rsp_rdata_q <= '0;
      end else if (win_state_q == WinRead) begin
        rsp_rdata_q <= 32'(ram_rdata[0]);
      end
    end
  end

  always_comb begin
    win_rsp_o       = '0;
    win_rsp_o.done  = rsp_done_q;
    win_rsp_o.error = rsp_error_q;
    win_rsp_o.rdata = rsp_rdata_q;
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_done_q |-> win_req_i.valid)
  else $error("dtau_lut: response without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   win_req_i.valid && !rsp_done_q |=> win_req_i.valid && $stable(
      {win_req_i.write, win_req_i.active, win_req_i.addr, win_req_i.wdata}
  ))
  else $error("dtau_lut: window request changed before done");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_done_q |=> !rsp_done_q)
  else $error("dtau_lut: done longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   init_done_q && win_req_i.valid |-> ##[0:15] rsp_done_q)
  else $error("dtau_lut: window access waited too long");

  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else $error("dtau_lut: init done fell");

  assert property (@(posedge clk_i) disable iff (!rst_ni) win_issue |-> !init_active_q)
  else $error("dtau_lut: window access during init");

  if (WinAddrBits < AddrBits) begin : gen_addr_check
    $error("dtau_lut: window address narrower than the LUT");
  end

endmodule

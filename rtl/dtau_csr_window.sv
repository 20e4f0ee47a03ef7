// Forwards the register block's window accesses to their units, one at a time.
module dtau_csr_window #(
    // verilator lint_off UNUSEDPARAM
    // Taken only to keep one parameter list across every unit.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned NumTargets = 7,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    localparam int unsigned TargetBits = $clog2(NumTargets),
    localparam int unsigned WindowAddrBits = 16,
    localparam int unsigned DataBits = 32
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          write_pending_i,  // write waits for a window
    input  logic                          write_start_i,    // write handshake to a window
    input  logic     [    TargetBits-1:0] write_target_i,
    input  logic     [WindowAddrBits-1:0] write_word_i,
    input  logic     [      DataBits-1:0] write_data_i,
    input  logic                          read_pending_i,
    input  logic                          read_start_i,
    input  logic     [    TargetBits-1:0] read_target_i,
    input  logic                          read_active_i,
    input  logic     [WindowAddrBits-1:0] read_word_i,
    output logic                          write_done_o,
    output logic                          read_done_o,
    output logic                          error_o,
    output logic     [      DataBits-1:0] rdata_o,
    output win_req_t [    NumTargets-1:0] win_req_o,
    input  win_rsp_t [    NumTargets-1:0] win_rsp_i
);

  logic                      write_older_q;  // the write request came first
  logic                      busy_q;
  logic                      write_q;
  logic     [TargetBits-1:0] target_q;
  win_req_t                  req_q;
  win_rsp_t                  rsp;
  logic                      launch_write;
  logic                      launch_read;

  // Requests run in handshake order, and a read taken in the same cycle as a
  // write goes first, so that it returns the old value like a register does.
  assign launch_write = !busy_q && write_pending_i && (!read_pending_i || write_older_q);
  assign launch_read  = !busy_q && read_pending_i && !launch_write;

  always_comb begin
    rsp = '0;
    for (int target = 0; target < NumTargets; target++) begin
      if (target_q == TargetBits'(target)) rsp = win_rsp_i[target];
    end
  end

  assign write_done_o = busy_q && write_q && rsp.done;
  assign read_done_o  = busy_q && !write_q && rsp.done;
  assign error_o      = rsp.error;
  assign rdata_o      = rsp.rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_older_q <= 1'b0;
      busy_q <= 1'b0;
      write_q <= 1'b0;
      target_q <= '0;
      req_q <= '0;
    end else begin
      if (write_start_i && read_start_i) write_older_q <= 1'b0;
      else if (write_start_i) write_older_q <= !read_pending_i;
      else if (read_start_i) write_older_q <= write_pending_i;

      if (busy_q) begin
        if (rsp.done) begin
          busy_q <= 1'b0;
          req_q.valid <= 1'b0;
        end
      end else if (launch_write) begin
        busy_q <= 1'b1;
        write_q <= 1'b1;
        target_q <= write_target_i;
        req_q.valid <= 1'b1;
        req_q.write <= 1'b1;
        req_q.active <= 1'b0;
        req_q.addr <= write_word_i;
        req_q.wdata <= write_data_i;
      end else if (launch_read) begin
        busy_q <= 1'b1;
        write_q <= 1'b0;
        target_q <= read_target_i;
        req_q.valid <= 1'b1;
        req_q.write <= 1'b0;
        req_q.active <= read_active_i;
        req_q.addr <= read_word_i;
        req_q.wdata <= '0;
      end
    end
  end

  always_comb begin
    for (int target = 0; target < NumTargets; target++) begin
      win_req_o[target] = req_q;
      win_req_o[target].valid = req_q.valid && target_q == TargetBits'(target);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  initial begin
    address_fits : assert ($bits(req_q.addr) >= WindowAddrBits);
  end

  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_q.valid && !rsp.done |=> req_q.valid && $stable(
      req_q
  ) && $stable(
      target_q
  ));

  request_drops_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_q.valid && rsp.done |=> !req_q.valid);

  target_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_q.valid |-> 32'(target_q) < NumTargets);

  // verilator lint_on SYNCASYNCNET

endmodule

// Reset synchronizer with asynchronous assertion and release on the second clock edge.
module dtau_rst_sync #(
    // verilator lint_off UNUSEDPARAM
    // Taken only to keep one parameter list across every unit.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
    // verilator lint_on UNUSEDPARAM
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage is the reset of every unit, which is the purpose of this block.
  // verilator lint_off SYNCASYNCNET
  logic [1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  release_after_first_stage :
  assert property (@(posedge clk_i) rst_no |-> sync_q[0]);

endmodule

module dtau_timing_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          commit_valid_i,
    input dtau_pkg::dtau_rel_t           rel_o,
    input dtau_pkg::dtau_timing_status_t status_o
);

  localparam int unsigned HoldBits = $clog2(dtau_pkg::CommitHold + 1);

  // HISTORY
  logic                bank_q;
  logic                waiting_q;  // commit accepted, swap not yet seen
  logic [HoldBits-1:0] since_swap_q;
  logic                swap;

  assign swap = rel_o.tag.bank != bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q       <= 1'b0;
      waiting_q    <= 1'b0;
      since_swap_q <= HoldBits'(dtau_pkg::CommitHold);
    end else begin
      bank_q <= rel_o.tag.bank;
      if (commit_valid_i && !status_o.commit_pending) begin
        waiting_q <= 1'b1;
      end else if (swap) begin
        waiting_q <= 1'b0;
      end
      if (swap) begin
        since_swap_q <= HoldBits'(1);
      end else if (since_swap_q != HoldBits'(dtau_pkg::CommitHold)) begin
        since_swap_q <= since_swap_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      swap_at_bx0_release : assert (!swap || (rel_o.start && rel_o.tag.bx == '0 && rel_o.tag.bc0));
      swap_needs_commit : assert (!swap || waiting_q);
      pending_until_swap : assert (!waiting_q || status_o.commit_pending);
      pending_after_swap : assert (!(swap || since_swap_q != HoldBits'(dtau_pkg::CommitHold))
                                   || status_o.commit_pending);
    end
  end

endmodule

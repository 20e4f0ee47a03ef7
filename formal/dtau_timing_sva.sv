module dtau_timing_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          commit_valid_i,
    input dtau_pkg::dtau_rel_t           rel_o,
    input dtau_pkg::dtau_timing_status_t status_o
);

  default clocking @(posedge clk_i);
  endclocking

  logic swap;
  logic accepted;

  assign swap     = rel_o.tag.bank != $past(rel_o.tag.bank);
  assign accepted = commit_valid_i && !status_o.commit_pending;

  // PROPERTIES
  swap_at_bx0_release :
  assert property (disable iff (!rst_ni)
      swap |-> rel_o.start && rel_o.tag.bx == '0 && rel_o.tag.bc0);

  swap_needs_commit :
  assert property (disable iff (!rst_ni) swap |-> $past(status_o.commit_pending));

  pending_until_swap :
  assert property (disable iff (!rst_ni)
      accepted |=> status_o.commit_pending until_with swap);

  pending_after_swap :
  assert property (disable iff (!rst_ni)
      swap |-> status_o.commit_pending [* dtau_pkg::CommitHold]);

endmodule

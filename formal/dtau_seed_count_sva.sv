module dtau_seed_count_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input dtau_pkg::dtau_link_t link_tx_o[2]
);

  import dtau_pkg::*;

  function automatic logic [4:0] valid_count(logic [31:0] first, logic [31:0] second);
    return 5'(first[CandValidBit]) + 5'(second[CandValidBit]);
  endfunction

  function automatic logic [7:0] summary_total(logic [31:0] summary);
    return 8'(summary[18:14]) + 8'(summary[13:7]);
  endfunction

  // Words 2 to 7 of both links carry the sent candidates, word 8 of link 0
  // the seed count and both overflow counts.
  property seeds_in_frame;
    logic [7:0] sent;
    @(posedge clk_i) disable iff (!rst_ni)
    (link_tx_o[0].sof, sent = '0)
    ##2 (1, sent += 8'(valid_count(link_tx_o[0].data, link_tx_o[1].data))) [* 6]
    ##1 1
    |-> 8'(link_tx_o[0].data[6:0]) == sent + summary_total(link_tx_o[0].data);
  endproperty

  seeds_conserved :
  assert property (seeds_in_frame);

endmodule

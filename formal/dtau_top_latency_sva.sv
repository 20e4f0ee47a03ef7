module dtau_top_latency_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                 clk_i,
    input logic                 rst_n,
    input dtau_pkg::dtau_rel_t  rel,
    input dtau_pkg::dtau_link_t link_tx_o[dtau_pkg::NumTxLinks]
);

  localparam int unsigned Offset = dtau_pkg::OutputOffset;
  localparam int unsigned SumsOffset = dtau_pkg::SumsOffset;
  localparam int unsigned SumsLink = dtau_pkg::SumsLink;
  localparam int unsigned DitauOffset = dtau_pkg::DitauOffset;
  localparam int unsigned DitauLink = dtau_pkg::DitauLink;

  word0_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rel.start |-> ##Offset link_tx_o[0].sof && link_tx_o[1].sof && link_tx_o[2].sof &&
      link_tx_o[3].sof && link_tx_o[4].sof && link_tx_o[5].sof);

  no_other_word0 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      link_tx_o[0].sof || link_tx_o[1].sof || link_tx_o[2].sof || link_tx_o[3].sof ||
      link_tx_o[4].sof || link_tx_o[5].sof |->
      $past(
      rel.start, Offset
  ));

  sums_word0_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rel.start |-> ##SumsOffset link_tx_o[SumsLink].sof);

  no_other_sums_word0 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      link_tx_o[SumsLink].sof |-> $past(
      rel.start, SumsOffset
  ));

  ditau_word0_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      rel.start |-> ##DitauOffset link_tx_o[DitauLink].sof);

  no_other_ditau_word0 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      link_tx_o[DitauLink].sof |-> $past(rel.start, DitauOffset));

endmodule

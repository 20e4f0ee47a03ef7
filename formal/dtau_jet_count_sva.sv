module dtau_jet_count_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols
) (
    input logic                                                                   clk_i,
    input logic                                                                   rst_ni,
    input logic                                                                   xing_valid_i,
    input dtau_pkg::dtau_xing_t                                                   xing_i,
    input logic                 [     1:0][dtau_pkg::ThrBits-1:0]                 jet_thr_i,
    input logic                 [Rows-1:0][             Cols-1:0][Cfg.EtBits-1:0] raw_et_i,
    input dtau_pkg::dtau_link_t                                                   link_tx_o   [2]
);

  import dtau_pkg::*;

  localparam int unsigned StrobeToSummary = OutputOffset + 8 - GridPresent;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // JET COUNT OF THE GRID AT THE STROBE
  logic [7:0] count_ref;

  dtau_jet_ref #(
      .Cfg(Cfg)
  ) u_ref (
      .raw_et_i   (raw_et_i),
      .threshold_i(jet_thr_i[xing_i.tag.bank]),
      .seed_o     (),
      .count_o    (count_ref)
  );

  function automatic logic [7:0] valid_count(logic [31:0] first, logic [31:0] second);
    return 8'(first[CandValidBit]) + 8'(second[CandValidBit]);
  endfunction

  function automatic logic [7:0] sent_first(logic [7:0] jets);
    return (jets < 8'(Cfg.NumOut)) ? jets : 8'(Cfg.NumOut);
  endfunction

  // PROPERTIES
  property count_in_summary;
    logic [7:0] jets;
    (xing_valid_i,
    jets = count_ref
    ) |-> ##StrobeToSummary link_tx_o[0].valid && 8'(link_tx_o[0].data[6:0]) == jets;
  endproperty

  // Words 2 to 7 of both links carry the sent jets, word 8 of link 4 the
  // jet count and the jet sort overflow.
  property jets_in_frame;
    logic [7:0] sent;
    (link_tx_o[0].sof,
    sent = '0
    ) ##2 (1,
    sent += valid_count(link_tx_o[0].data, link_tx_o[1].data)
    ) [* 6] ##1 1 |-> 8'(link_tx_o[0].data[6:0]) == sent + 8'(link_tx_o[0].data[18:14]) &&
        sent == sent_first(
        8'(link_tx_o[0].data[6:0])
    ) && link_tx_o[0].data[13:7] == '0;
  endproperty

  jet_count_of_grid :
  assert property (count_in_summary);

  jets_conserved :
  assert property (jets_in_frame);

endmodule

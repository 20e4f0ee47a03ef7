module dtau_sums_et_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols
) (
    input logic                                                                   clk_i,
    input logic                                                                   rst_ni,
    input logic                                                                   xing_valid_i,
    input dtau_pkg::dtau_xing_t                                                   xing_i,
    input logic                 [     1:0][dtau_pkg::ThrBits-1:0]                 sum_thr_i,
    input logic                 [Rows-1:0][             Cols-1:0][Cfg.EtBits-1:0] et_i,
    input dtau_pkg::dtau_link_t                                                   link_tx_o
);

  import dtau_pkg::*;

  localparam int unsigned StrobeToEt = SumsOffset + SumsWordEt - GridPresent;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ET OF THE GRID AT THE STROBE
  logic [SumEtBits-1:0] et_ref;

  dtau_sums_ref #(
      .Cfg(Cfg)
  ) u_ref (
      .et_i       (et_i),
      .threshold_i(sum_thr_i[xing_i.tag.bank]),
      .et_o       (et_ref)
  );

  property et_in_frame;
    logic [SumEtBits-1:0] et;
    (xing_valid_i,
    et = et_ref
    ) |-> ##StrobeToEt link_tx_o.valid && !link_tx_o.sof && link_tx_o.data == WordBits'(et);
  endproperty

  sums_et_of_grid :
  assert property (et_in_frame);

endmodule

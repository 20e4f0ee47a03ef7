module dtau_sums_et_props #(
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

  // ET OF THE GRID AT THE STROBE
  logic [SumEtBits-1:0] et_ref;

  dtau_sums_ref #(
      .Cfg(Cfg)
  ) u_ref (
      .et_i       (et_i),
      .threshold_i(sum_thr_i[xing_i.tag.bank]),
      .et_o       (et_ref)
  );

  logic [StrobeToEt:1] strobe_q;
  logic [StrobeToEt:1][SumEtBits-1:0] et_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
    end else begin
      strobe_q <= {strobe_q[StrobeToEt-1:1], xing_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    et_q <= {et_q[StrobeToEt-1:1], et_ref};
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && strobe_q[StrobeToEt]) begin
      sums_word_on_time : assert (link_tx_o.valid && !link_tx_o.sof);
      sums_et_of_grid : assert (link_tx_o.data == WordBits'(et_q[StrobeToEt]));
    end
  end

endmodule

module dtau_seed_finder_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic [Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_above_i,
    input logic [Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_centre_i,
    input logic [Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_below_i,
    input logic [Cfg.GridCols-1:0]                 max_o
);

  localparam int unsigned GridCols = Cfg.GridCols;

  // REFERENCE MAXIMA OF THE ROW
  logic [GridCols-1:0] reference;

  always_comb begin
    reference = '0;
    for (int c = 1; c < GridCols - 1; c++) begin
      reference[c] = et_centre_i[c] != '0
          && et_centre_i[c] > et_above_i[c-1] && et_centre_i[c] > et_above_i[c]
          && et_centre_i[c] > et_above_i[c+1] && et_centre_i[c] > et_centre_i[c-1]
          && et_centre_i[c] >= et_centre_i[c+1] && et_centre_i[c] >= et_below_i[c-1]
          && et_centre_i[c] >= et_below_i[c] && et_centre_i[c] >= et_below_i[c+1];
    end
  end

  // PROPERTIES
  max_as_specified :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 max_o == $past(reference));

  no_max_beside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (max_o & (max_o >> 1)) == '0);

endmodule

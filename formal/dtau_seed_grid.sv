module dtau_seed_grid #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_i,
    input logic [                            dtau_pkg::ThrBits-1:0] thr_i
);

  localparam int unsigned GridRows = Cfg.GridRows;
  localparam int unsigned GridCols = Cfg.GridCols;

  // ONE SEED FINDER PER ROW
  logic [GridRows-1:0][GridCols-1:0] max;

  assign max[0]          = '0;
  assign max[GridRows-1] = '0;

  for (genvar r = 1; r < GridRows - 1; r++) begin : g_row
    dtau_seed_finder #(
        .Cfg(Cfg)
    ) u_seed_finder (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .core_i      (1'b1),
        .thr_i       (thr_i),
        .et_above_i  (et_i[r-1]),
        .et_centre_i (et_i[r]),
        .et_below_i  (et_i[r+1]),
        .max_o       (max[r]),
        .sel_o       (),
        .seed_count_o(),
        .overflow_o  ()
    );
  end

  // PROPERTIES AND RESET
  dtau_seed_grid_props u_props (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .et_i  (et_i),
      .max_i (max)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

module dtau_jet_seeds #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols
) (
    input logic                                                                   clk_i,
    input logic                                                                   rst_ni,
    input logic                 [Rows-1:0][             Cols-1:0][Cfg.EtBits-1:0] raw_et_i,
    input logic                 [Rows-1:0][             Cols-1:0][Cfg.EtBits-1:0] et_i,
    input logic                 [Rows-1:0][             Cols-1:0]                 valid_i,
    input logic                                                                   xing_valid_i,
    input dtau_pkg::dtau_xing_t                                                   xing_i,
    input logic                 [     1:0][dtau_pkg::ThrBits-1:0]                 jet_thr_i
);

  import dtau_pkg::*;

  localparam int unsigned Slots = jet_slots(Cfg);

  logic                  row_valid;
  logic      [      2:0] row_index;
  dtau_jet_t [Slots-1:0] jets;

  dtau_jet_finder #(
      .Cfg(Cfg)
  ) u_jet_finder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .raw_et_i    (raw_et_i),
      .et_i        (et_i),
      .valid_i     (valid_i),
      .xing_valid_i(xing_valid_i),
      .xing_i      (xing_i),
      .jet_thr_i   (jet_thr_i),
      .row_valid_o (row_valid),
      .row_index_o (row_index),
      .jets_o      (jets),
      .xing_o      ()
  );

  // ENVIRONMENT AND PROPERTIES
  dtau_grid_hold_env u_env (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_valid_i(xing_valid_i),
      .raw_et_i    (raw_et_i),
      .et_i        (et_i),
      .valid_i     (valid_i)
  );

  dtau_jet_seeds_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_valid_i(xing_valid_i),
      .xing_i      (xing_i),
      .jet_thr_i   (jet_thr_i),
      .raw_et_i    (raw_et_i),
      .row_valid_o (row_valid),
      .row_index_o (row_index),
      .jets_o      (jets)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

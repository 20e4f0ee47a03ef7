module dtau_jet_count #(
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
    input logic                 [     1:0][dtau_pkg::ThrBits-1:0]                 jet_thr_i,
    input logic                                                                   active_bank_i
);

  import dtau_pkg::*;

  localparam int unsigned Slots = jet_slots(Cfg);

  logic                   row_valid;
  logic       [      2:0] row_index;
  dtau_jet_t  [Slots-1:0] jets;
  dtau_xing_t             jet_xing;
  dtau_link_t             link_tx   [2];
  dtau_link_t             tx_next   [2];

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
      .xing_o      (jet_xing)
  );

  dtau_jet_path #(
      .Cfg(Cfg)
  ) u_jet_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_bank_i  (active_bank_i),
      .row_valid_i    (row_valid),
      .row_index_i    (row_index),
      .jets_i         (jets),
      .xing_i         (jet_xing),
      .win_req_i      ('0),
      .win_rsp_o      (),
      .tx_next_o      (tx_next),
      .lut_report_o   (),
      .drop_o         (),
      .jet_valid_o    (),
      .jet_index_o    (),
      .jet_word_o     (),
      .frame_start_o  (),
      .frame_xing_o   (),
      .sort_overflow_o(),
      .jet_events_o   ()
  );

  for (genvar link = 0; link < 2; link++) begin : gen_out_stage
    dtau_out_stage u_out_stage (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .frame_i   (tx_next[link]),
        .test_i    (1'b0),
        .inject_i  (1'b0),
        .link_o    (link_tx[link]),
        .tap_o     (),
        .replaced_o()
    );
  end

  // ENVIRONMENT AND PROPERTIES
  dtau_grid_hold_env u_env (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_valid_i(xing_valid_i),
      .raw_et_i    (raw_et_i),
      .et_i        (et_i),
      .valid_i     (valid_i)
  );

  // The seed lemma is proven by jet_seeds and assumed here.
  dtau_jet_seeds_props u_seeds_props (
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

  dtau_jet_count_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_valid_i(xing_valid_i),
      .xing_i      (xing_i),
      .jet_thr_i   (jet_thr_i),
      .raw_et_i    (raw_et_i),
      .link_tx     ({link_tx[1], link_tx[0]})
  );

  dtau_jet_conserve_props u_conserve_props (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .link_tx({link_tx[1], link_tx[0]})
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

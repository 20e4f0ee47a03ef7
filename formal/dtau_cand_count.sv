module dtau_cand_count #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      start_i,
    input dtau_pkg::dtau_cluster_t [Cfg.RowKeep-1:0] clus_i,
    input dtau_pkg::dtau_xing_t                      xing_i
);

  import dtau_pkg::*;

  logic             row_valid;
  logic       [2:0] row_index;
  dtau_link_t       link_tx   [4];
  dtau_link_t       tx_next   [4];

  dtau_cand_path #(
      .Cfg(Cfg)
  ) u_cand_path (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_bank_i     (xing_i.tag.bank),
      .row_valid_i       (row_valid),
      .row_index_i       (row_index),
      .clus_i            (clus_i),
      .xing_i            (xing_i),
      .cal_win_req_i     ('0),
      .cal_win_rsp_o     (),
      .iso_win_req_i     ('0),
      .iso_win_rsp_o     (),
      .eg_shape_win_req_i('0),
      .eg_shape_win_rsp_o(),
      .eg_hoe_win_req_i  ('0),
      .eg_hoe_win_rsp_o  (),
      .pu_init_done_i    (1'b1),
      .pu_sec_count_i    ('0),
      .pu_ded_count_i    ('0),
      .pu_cap_valid_i    (1'b0),
      .pu_cap_bank_i     (1'b0),
      .pu_cap_addr_i     ('0),
      .jet_lut_i         ('{init_done: 1'b1, default: '0}),
      .tx_next_o         (tx_next),
      .lut_status_o      (),
      .drop_o            (),
      .eg_drop_o         (),
      .frame_start_o     (),
      .frame_xing_o      (),
      .sort_overflow_o   (),
      .tau_valid_o       (),
      .tau_index_o       (),
      .tau_word_o        ()
  );

  for (genvar link = 0; link < 4; link++) begin : gen_out_stage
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
  dtau_cand_count_env u_env (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .clus_i     (clus_i),
      .xing_i     (xing_i),
      .row_valid_o(row_valid),
      .row_index_o(row_index)
  );

  dtau_seed_count_props u_props (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .link_tx({link_tx[1], link_tx[0]})
  );

  // The e/gamma links carry the same counts in the same fields.
  dtau_seed_count_props u_eg_props (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .link_tx({link_tx[3], link_tx[2]})
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

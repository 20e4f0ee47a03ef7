module dtau_lane_recovery #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input dtau_pkg::dtau_link_t noise_i,
    input logic [ 7:0]          good_from_i,
    input logic [ 5:0]          age_i
);

  dtau_pkg::dtau_rel_t  rel;
  dtau_pkg::dtau_link_t link;
  logic                 col_valid;
  logic                 col_valid_strobe;

  dtau_link_lane #(
      .Cfg      (Cfg),
      .LaneIndex(0)
  ) u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_i            (link),
      .rel_i             (rel),
      .drop_i            (1'b0),
      .mask_i            (2'b00),
      .word_o            (),
      .word_valid_o      (),
      .word_index_o      (),
      .col_valid_o       (col_valid),
      .col_valid_strobe_o(col_valid_strobe),
      .status_o          (),
      .test_i            (1'b0),
      .prbs_clear_i      (1'b0),
      .prbs_status_o     ()
  );

  dtau_lane_recovery_env u_env (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .noise_i           (noise_i),
      .good_from_i       (good_from_i),
      .age_i             (age_i),
      .rel_o             (rel),
      .link_o            (link),
      .col_valid_i       (col_valid),
      .col_valid_strobe_i(col_valid_strobe)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

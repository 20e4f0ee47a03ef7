module dtau_exch_lanes #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Pairs = Cfg.NumOut / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input dtau_pkg::dtau_link_t [dtau_pkg::NumExchLanes-1:0] link_i,
    input logic drop_i,
    input logic xing_start_i,
    input dtau_pkg::dtau_tag_t xing_tag_i,
    input logic [1:0][dtau_pkg::RegionIdBits-1:0] exch_id_i
);

  import dtau_pkg::*;

  logic              [NumExchLanes-1:0][Pairs-1:0][31:0] lane_tau;
  logic              [NumExchLanes-1:0]                  result_valid;
  dtau_exch_result_t [NumExchLanes-1:0]                  result;
  dtau_exch_status_t [NumExchLanes-1:0]                  status;

  // TAG AS HELD BY THE EXCHANGE, R + 49 TO R + 58
  dtau_tag_t                                             held_tag;

  dtau_held_tag u_held_tag (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_start_i(xing_start_i),
      .xing_tag_i  (xing_tag_i),
      .tag_o       (held_tag)
  );

  for (genvar lane = 0; lane < NumExchLanes; lane++) begin : gen_lane
    dtau_exch_lane #(
        .Cfg      (Cfg),
        .LaneIndex(lane)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .link_i        (link_i[lane]),
        .drop_i        (drop_i),
        .xing_start_i  (xing_start_i),
        .tag_i         (held_tag),
        .expect_id_i   (exch_id_i[lane/(NumExchLanes/2)]),
        .tau_o         (lane_tau[lane]),
        .result_valid_o(result_valid[lane]),
        .result_o      (result[lane]),
        .status_o      (status[lane]),
        .test_i        (1'b0),
        .prbs_clear_i  (1'b0),
        .prbs_status_o ()
    );
  end

  // ENVIRONMENT AND PROPERTIES
  dtau_exch_lanes_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_i        (link_i),
      .xing_start_i  (xing_start_i),
      .xing_tag_i    (xing_tag_i),
      .exch_id_i     (exch_id_i),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

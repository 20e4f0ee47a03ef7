module dtau_exch_test_hold (
    input logic clk_i,
    input logic rst_ni,
    input dtau_pkg::dtau_link_t link_i,
    input logic run_i,  // crossing timeline running
    input dtau_pkg::dtau_tag_t tag_i,
    input logic drop_i,
    input logic test_i,
    input logic clear_i,
    input logic [dtau_pkg::RegionIdBits-1:0] expect_id_i
);

  import dtau_pkg::*;

  // CROSSING TIMELINE
  // A start every ten cycles while the timeline runs, which may stop and
  // restart at any cycle ten or more cycles after the last start. The tag is
  // free.
  logic       active_q;
  logic [3:0] phase_q;
  logic       start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
    end else begin
      active_q <= run_i;
      phase_q  <= (!active_q || phase_q == 4'(CyclesPerBx - 1)) ? '0 : phase_q + 4'd1;
    end
  end

  assign start = active_q && phase_q == '0;

  // LANE
  logic              result_valid;
  dtau_exch_result_t result;
  dtau_exch_status_t status;

  dtau_exch_lane u_lane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_i        (link_i),
      .drop_i        (drop_i),
      .test_i        (test_i),
      .prbs_clear_i  (clear_i),
      .xing_start_i  (start),
      .tag_i         (tag_i),
      .expect_id_i   (expect_id_i),
      .tau_o         (),
      .result_valid_o(result_valid),
      .result_o      (result),
      .status_o      (status),
      .prbs_status_o ()
  );

  dtau_exch_test_hold_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .test_i        (test_i),
      .result_valid_i(result_valid),
      .result_i      (result),
      .status_i      (status)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

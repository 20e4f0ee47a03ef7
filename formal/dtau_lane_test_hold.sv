module dtau_lane_test_hold (
    input logic                       clk_i,
    input logic                       rst_ni,
    input dtau_pkg::dtau_link_t       link_i,
    input logic                       run_i,   // release timeline running
    input dtau_pkg::dtau_tag_t        tag_i,
    input logic                       drop_i,
    input logic                 [1:0] mask_i,
    input logic                       test_i,
    input logic                       clear_i
);

  import dtau_pkg::*;

  // RELEASE TIMELINE
  // The timeline may stop and restart at any cycle, as after a relock, and
  // every crossing starts at phase 0. The tag is free.
  logic            active_q;
  logic      [3:0] phase_q;
  dtau_rel_t       rel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
    end else begin
      active_q <= run_i;
      phase_q  <= (!active_q || phase_q == 4'(CyclesPerBx - 1)) ? '0 : phase_q + 4'd1;
    end
  end

  always_comb begin
    rel        = '0;
    rel.active = active_q;
    rel.start  = active_q && phase_q == '0;
    rel.phase  = active_q ? phase_q : '0;
    rel.tag    = tag_i;
  end

  // LANE
  logic              col_valid;
  logic              col_valid_strobe;
  dtau_lane_status_t status;

  dtau_link_lane u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_i            (link_i),
      .rel_i             (rel),
      .drop_i            (drop_i),
      .mask_i            (mask_i),
      .test_i            (test_i),
      .prbs_clear_i      (clear_i),
      .word_o            (),
      .word_valid_o      (),
      .word_index_o      (),
      .col_valid_o       (col_valid),
      .col_valid_strobe_o(col_valid_strobe),
      .status_o          (status),
      .prbs_status_o     ()
  );

  dtau_lane_test_hold_props u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rel_i      (rel),
      .test_i     (test_i),
      .col_valid_i(col_valid),
      .status_i   (status)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

module dtau_out_frames (
    input logic                 clk_i,
    input logic                 rst_ni,
    input dtau_pkg::dtau_link_t frame_i,
    input logic                 test_i,
    input logic                 inject_i
);

  dtau_pkg::dtau_link_t link;
  dtau_pkg::dtau_link_t tap;
  logic                 replaced;

  dtau_out_stage u_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .test_i    (test_i),
      .inject_i  (inject_i),
      .link_o    (link),
      .tap_o     (tap),
      .replaced_o(replaced)
  );

  dtau_out_frames_props u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (frame_i),
      .test_i    (test_i),
      .inject_i  (inject_i),
      .link_o    (link),
      .tap_o     (tap),
      .replaced_o(replaced)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

module dtau_top_latency_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                       clk_i,
    input logic                       rst_n,
    input dtau_pkg::dtau_rel_t        rel,
    input dtau_pkg::dtau_link_t [7:0] link_tx
);

  localparam int unsigned Offset = dtau_pkg::OutputOffset;
  localparam int unsigned SumsOffset = dtau_pkg::SumsOffset;
  localparam int unsigned DitauOffset = dtau_pkg::DitauOffset;

  // RELEASE HISTORY
  logic [DitauOffset-1:0] start_q;  // bit i: rel.start i + 1 cycles ago

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[DitauOffset-2:0], rel.start};
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      link0_word0_at_offset : assert (link_tx[0].sof == start_q[Offset-1]);
      link1_word0_at_offset : assert (link_tx[1].sof == start_q[Offset-1]);
      link2_word0_at_offset : assert (link_tx[2].sof == start_q[Offset-1]);
      link3_word0_at_offset : assert (link_tx[3].sof == start_q[Offset-1]);
      link4_word0_at_offset : assert (link_tx[4].sof == start_q[Offset-1]);
      link5_word0_at_offset : assert (link_tx[5].sof == start_q[Offset-1]);
      link6_word0_at_offset : assert (link_tx[6].sof == start_q[SumsOffset-1]);
      link7_word0_at_offset : assert (link_tx[7].sof == start_q[DitauOffset-1]);
    end
  end

endmodule

module dtau_row_max_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [Cfg.GridCols-1:0] row_max,
    input logic [             5:1] stage_valid_q,
    input logic [        5:1][2:0] stage_row_q
);

  localparam logic [2:0] LastRow = 3'(dtau_pkg::core_rows(Cfg) - 1);

  // Row i of a crossing leaves the seed finder one cycle before row i + 1.
  no_max_below :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q[1] && stage_row_q[1] != LastRow
      |=> (row_max & ($past(row_max) | ($past(row_max) << 1) | ($past(row_max) >> 1))) == '0);

endmodule

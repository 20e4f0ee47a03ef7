// E/gamma 3 x 3 cluster of every core column of one row.
module dtau_eg_cluster #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned CoreCols = dtau_pkg::core_cols(Cfg)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [dtau_pkg::ThrBits-1:0] thr_i,
    input logic [CoreCols+1:0][Cfg.EtBits-1:0] et_above_i,  // one halo column each side
    input logic [CoreCols+1:0][Cfg.EtBits-1:0] et_centre_i,
    input logic [CoreCols+1:0][Cfg.EtBits-1:0] et_below_i,
    input logic [CoreCols+1:0] valid_above_i,
    input logic [CoreCols+1:0] valid_centre_i,
    input logic [CoreCols+1:0] valid_below_i,
    input logic [CoreCols-1:0][dtau_pkg::HoeBits-1:0] hoe_i,
    input logic [CoreCols-1:0] fg_i,
    input logic [CoreCols-1:0][dtau_pkg::RawEtBits-1:0] merge_et_i,  // stage 1
    output logic [CoreCols-1:0][dtau_pkg::RawEtBits-1:0] et_o,  // stage 2
    output logic [CoreCols-1:0][dtau_pkg::EgShapeBits-1:0] shape_o,  // stage 2
    output logic [CoreCols-1:0][dtau_pkg::HoeBits-1:0] hoe_o,  // stage 2
    output logic [CoreCols-1:0] fg_o,  // stage 2
    output logic [CoreCols-1:0] q_cluster_o  // stage 2
);

  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned Cols = CoreCols + 2;
  localparam int unsigned ColSumBits = EtBits + 2;  // three towers
  localparam int unsigned SumBits = dtau_pkg::RawEtBits + 2;  // three columns and the merged ET
  localparam int unsigned RawEtMax = (1 << dtau_pkg::RawEtBits) - 1;

  // ---------------------------------------------------------------------------
  // STAGE 1: NEIGHBOUR THRESHOLD AND COLUMN SUMS
  // ---------------------------------------------------------------------------

  logic [Cols-1:0] above_in;
  logic [Cols-1:0] centre_in;
  logic [Cols-1:0] below_in;
  logic [Cols-1:0][ColSumBits-1:0] side_sum;
  logic [Cols-1:0] col_valid;
  logic [CoreCols-1:0][ColSumBits-1:0] seed_sum;
  logic [CoreCols-1:0][dtau_pkg::EgShapeBits-1:0] shape;
  logic [CoreCols-1:0] q_cluster;

  // Every tower is compared once and serves the three columns that see it.
  always_comb begin
    for (int unsigned j = 0; j < Cols; j++) begin
      above_in[j] = dtau_pkg::ThrBits'(et_above_i[j]) > thr_i;
      centre_in[j] = dtau_pkg::ThrBits'(et_centre_i[j]) > thr_i;
      below_in[j] = dtau_pkg::ThrBits'(et_below_i[j]) > thr_i;
      side_sum[j] = (above_in[j] ? ColSumBits'(et_above_i[j]) : '0)
          + (centre_in[j] ? ColSumBits'(et_centre_i[j]) : '0)
          + (below_in[j] ? ColSumBits'(et_below_i[j]) : '0);
      col_valid[j] = valid_above_i[j] && valid_centre_i[j] && valid_below_i[j];
    end
  end

  // The seed tower counts whatever its ET, its column neighbours only above
  // the threshold.
  always_comb begin
    for (int unsigned i = 0; i < CoreCols; i++) begin
      seed_sum[i] = ColSumBits'(et_centre_i[i+1])
          + (above_in[i+1] ? ColSumBits'(et_above_i[i+1]) : '0)
          + (below_in[i+1] ? ColSumBits'(et_below_i[i+1]) : '0);
      shape[i] = {
        below_in[i+2],
        below_in[i+1],
        below_in[i],
        centre_in[i+2],
        centre_in[i],
        above_in[i+2],
        above_in[i+1],
        above_in[i]
      };
      q_cluster[i] = !(col_valid[i] && col_valid[i+1] && col_valid[i+2]);
    end
  end

  logic [Cols-1:0][ColSumBits-1:0] side_sum_q;
  logic [CoreCols-1:0][ColSumBits-1:0] seed_sum_q;
  logic [CoreCols-1:0][dtau_pkg::EgShapeBits-1:0] shape_q;
  logic [CoreCols-1:0] q_cluster_q;
  logic [CoreCols-1:0][dtau_pkg::HoeBits-1:0] hoe_q;
  logic [CoreCols-1:0] fg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_sum_q  <= '0;
      seed_sum_q  <= '0;
      shape_q     <= '0;
      q_cluster_q <= '0;
      hoe_q       <= '0;
      fg_q        <= '0;
    end else begin
      side_sum_q  <= side_sum;
      seed_sum_q  <= seed_sum;
      shape_q     <= shape;
      q_cluster_q <= q_cluster;
      hoe_q       <= hoe_i;
      fg_q        <= fg_i;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: CLUSTER SUM AND SATURATION
  // ---------------------------------------------------------------------------

  logic [CoreCols-1:0][SumBits-1:0] total;
  logic [CoreCols-1:0][dtau_pkg::RawEtBits-1:0] cluster_et;

  always_comb begin
    for (int unsigned i = 0; i < CoreCols; i++) begin
      total[i] = SumBits'(side_sum_q[i]) + SumBits'(seed_sum_q[i]) + SumBits'(side_sum_q[i+2])
          + SumBits'(merge_et_i[i]);
      cluster_et[i] = (total[i] > SumBits'(RawEtMax)) ? dtau_pkg::RawEtBits'(RawEtMax)
          : dtau_pkg::RawEtBits'(total[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      et_o        <= '0;
      shape_o     <= '0;
      hoe_o       <= '0;
      fg_o        <= '0;
      q_cluster_o <= '0;
    end else begin
      et_o        <= cluster_et;
      shape_o     <= shape_q;
      hoe_o       <= hoe_q;
      fg_o        <= fg_q;
      q_cluster_o <= q_cluster_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  initial begin
    assert (3 * ((1 << EtBits) - 1) < (1 << ColSumBits))
    else $fatal(1, "column sum too narrow");
    assert (3 * ((1 << ColSumBits) - 1) + RawEtMax < (1 << SumBits))
    else $fatal(1, "cluster sum too narrow");
  end

  for (genvar i = 0; i < CoreCols; i++) begin : g_assert
    assert property (@(posedge clk_i) disable iff (!rst_ni) et_o[i] >= $past(merge_et_i[i]))
    else $error("column %0d has a cluster ET below its merged ET", i);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        shape_o[i] == '0 |-> et_o[i] == dtau_pkg::RawEtBits'($past(
        seed_sum_q[i]
    ) + $past(
        merge_et_i[i]
    )))
    else $error("column %0d has no neighbour in but a cluster ET beyond its seed and merge", i);
  end

endmodule

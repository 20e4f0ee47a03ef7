// Local maxima of one grid row, seeds among the survivors and row pre-sort.
module dtau_seed_finder #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned CoreCols = dtau_pkg::core_cols(Cfg),
    localparam int unsigned CountBits = $clog2(CoreCols + 1)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic core_i,  // centre row is a core row
    input logic [dtau_pkg::ThrBits-1:0] thr_i,
    input logic [CoreCols-1:0] survivor_i,  // core columns that survived the veto
    input logic [Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_above_i,
    input logic [Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_centre_i,
    input logic [Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_below_i,
    output logic [Cfg.GridCols-1:0] max_o,  // stage 1
    output logic [Cfg.RowKeep-1:0][CoreCols-1:0] sel_o,  // stage 3
    output logic [CountBits-1:0] seed_count_o,  // stage 3
    output logic [CountBits-1:0] overflow_o  // stage 3
);

  localparam int unsigned GridCols = Cfg.GridCols;
  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned RankBits = $clog2(CoreCols);
  localparam int unsigned GroupCols = 7;  // columns per partial count
  localparam int unsigned NumGroups = (CoreCols + GroupCols - 1) / GroupCols;
  localparam int unsigned PartBits = $clog2(GroupCols + 1);

  // ---------------------------------------------------------------------------
  // STAGE 1: LOCAL MAXIMA AND SEEDS
  // ---------------------------------------------------------------------------

  logic [GridCols-1:0] is_max;
  logic [CoreCols-1:0] is_seed;

  assign is_max[0] = 1'b0;
  assign is_max[GridCols-1] = 1'b0;

  // Earlier neighbours must be strictly lower, later ones lower or equal, so
  // a plateau gives its maximum at the first tower in row-major order.
  for (genvar c = 1; c < GridCols - 1; c++) begin : g_max
    logic [EtBits-1:0] centre;
    assign centre = et_centre_i[c];
    assign is_max[c] = (centre != '0)
        && (centre > et_above_i[c-1]) && (centre > et_above_i[c]) && (centre > et_above_i[c+1])
        && (centre > et_centre_i[c-1]) && (centre >= et_centre_i[c+1])
        && (centre >= et_below_i[c-1]) && (centre >= et_below_i[c]) && (centre >= et_below_i[c+1]);
  end

  for (genvar i = 0; i < CoreCols; i++) begin : g_seed
    localparam int unsigned Col = Cfg.HaloCols + i;
    assign is_seed[i] = core_i && is_max[Col] && survivor_i[i]
        && (dtau_pkg::ThrBits'(et_centre_i[Col]) > thr_i);
  end

  logic [GridCols-1:0] max_q;
  logic [CoreCols-1:0] seed_q;
  logic [CoreCols-1:0][EtBits-1:0] seed_et_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_q     <= '0;
      seed_q    <= '0;
      seed_et_q <= '0;
    end else begin
      max_q     <= is_max;
      seed_q    <= is_seed;
      seed_et_q <= et_centre_i[Cfg.HaloCols+:CoreCols];
    end
  end

  assign max_o = max_q;

  // ---------------------------------------------------------------------------
  // STAGE 2: PAIRWISE COMPARE AND PARTIAL RANKS
  // ---------------------------------------------------------------------------

  // Seed a outranks seed b on a greater ET, or on equal ET at a lower column.
  function automatic logic outranks(int unsigned a, int unsigned b,
                                    logic [CoreCols-1:0][EtBits-1:0] et);
    return (et[a] > et[b]) || ((et[a] == et[b]) && (a < b));
  endfunction

  logic [CoreCols-1:0][NumGroups-1:0][PartBits-1:0] part_rank;
  logic [NumGroups-1:0][PartBits-1:0] part_count;

  always_comb begin
    for (int unsigned b = 0; b < CoreCols; b++) begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        part_rank[b][g] = '0;
        for (int unsigned k = 0; k < GroupCols; k++) begin
          int unsigned a;
          a = g * GroupCols + k;
          if (a < CoreCols && a != b && seed_q[a] && outranks(a, b, seed_et_q)) begin
            part_rank[b][g] = part_rank[b][g] + 1'b1;
          end
        end
      end
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      part_count[g] = '0;
      for (int unsigned k = 0; k < GroupCols; k++) begin
        if (g * GroupCols + k < CoreCols && seed_q[g*GroupCols+k]) begin
          part_count[g] = part_count[g] + 1'b1;
        end
      end
    end
  end

  logic [CoreCols-1:0] seed2_q;
  logic [CoreCols-1:0][NumGroups-1:0][PartBits-1:0] part_rank_q;
  logic [NumGroups-1:0][PartBits-1:0] part_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed2_q      <= '0;
      part_rank_q  <= '0;
      part_count_q <= '0;
    end else begin
      seed2_q      <= seed_q;
      part_rank_q  <= part_rank;
      part_count_q <= part_count;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: RANKS, SLOT SELECT AND COUNTS
  // ---------------------------------------------------------------------------

  logic [CoreCols-1:0][RankBits-1:0] rank;
  logic [Cfg.RowKeep-1:0][CoreCols-1:0] sel;
  logic [CountBits-1:0] seed_count;
  logic [CountBits-1:0] overflow;

  always_comb begin
    for (int unsigned b = 0; b < CoreCols; b++) begin
      rank[b] = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        rank[b] = rank[b] + RankBits'(part_rank_q[b][g]);
      end
    end
    for (int unsigned k = 0; k < Cfg.RowKeep; k++) begin
      for (int unsigned b = 0; b < CoreCols; b++) begin
        sel[k][b] = seed2_q[b] && (rank[b] == RankBits'(k));
      end
    end
    seed_count = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      seed_count = seed_count + CountBits'(part_count_q[g]);
    end
    overflow = (seed_count > CountBits'(Cfg.RowKeep)) ? seed_count - CountBits'(Cfg.RowKeep) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_o <= '0;
      seed_count_o <= '0;
      overflow_o <= '0;
    end else begin
      sel_o <= sel;
      seed_count_o <= seed_count;
      overflow_o <= overflow;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < GridCols - 1; c++) begin : g_assert_max
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(max_o[c] && max_o[c+1]))
    else $error("adjacent maxima in columns %0d and %0d", c, c + 1);
  end

  for (genvar k = 0; k < Cfg.RowKeep; k++) begin : g_assert_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel_o[k]))
    else $error("slot %0d selects more than one column", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (|sel_o[k]) == (seed_count_o > CountBits'(k)))
    else $error("slot %0d does not match the seed count", k);
  end

  for (genvar b = 0; b < CoreCols; b++) begin : g_assert_col
    logic [Cfg.RowKeep-1:0] slots_of_col;
    for (genvar k = 0; k < Cfg.RowKeep; k++) begin : g_slot
      assign slots_of_col[k] = sel_o[k][b];
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slots_of_col))
    else $error("column %0d is kept in more than one slot", b);
  end

endmodule

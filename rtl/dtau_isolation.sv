// Running column sums and isolation window sums for one row per cycle.
module dtau_isolation #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned CoreCols = dtau_pkg::core_cols(Cfg),
    localparam int unsigned SumCols = CoreCols + 2 * Cfg.IsoHalfCols,  // columns of the column sums
    localparam int unsigned IsoRows = 2 * Cfg.IsoHalfRows + 1,
    localparam int unsigned WinRows = IsoRows + 1
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic prime_i,  // window holds the first core row of a crossing
    input logic step_i,  // window holds a core row
    input logic [WinRows-1:0][SumCols-1:0][Cfg.EtBits-1:0] et_i,  // rows r-IsoHalfRows-1 to r+IsoHalfRows
    input logic [IsoRows-1:0][SumCols-1:0] valid_i,  // rows r-IsoHalfRows to r+IsoHalfRows
    input logic [CoreCols-1:0][Cfg.EtBits:0] core_et_i,  // stage 2
    output logic [CoreCols-1:0][dtau_pkg::IsoBits-1:0] iso_o,  // stage 5
    output logic [CoreCols-1:0] q_window_o  // stage 5
);

  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned IsoCols = 2 * Cfg.IsoHalfCols + 1;
  localparam int unsigned EtMax = (1 << EtBits) - 1;
  localparam int unsigned ColSumBits = $clog2(IsoRows * EtMax + 1);
  localparam int unsigned WinSumRaw = $clog2(IsoRows * IsoCols * EtMax + 1);
  localparam int unsigned WinSumBits =
      (WinSumRaw > dtau_pkg::IsoBits) ? WinSumRaw : dtau_pkg::IsoBits + 1;
  localparam int unsigned GroupRows = 3;  // rows per first-level priming sum
  localparam int unsigned NumGroups = (IsoRows + GroupRows - 1) / GroupRows;
  localparam int unsigned HeadCols = Cfg.IsoHalfCols + 1;  // window columns in the first partial sum

  // ---------------------------------------------------------------------------
  // STAGE 1: PRIMING PARTIAL SUMS, ROW DELTA, COLUMN VALIDITY
  // ---------------------------------------------------------------------------

  logic [NumGroups-1:0][SumCols-1:0][ColSumBits-1:0] part_sum;
  logic [SumCols-1:0][EtBits:0] delta;
  logic [SumCols-1:0] col_invalid;

  // The delta adds the row entering the column sum (r+IsoHalfRows) and takes
  // away the one leaving it (r-IsoHalfRows-1). It is a two's complement value.
  always_comb begin
    for (int unsigned c = 0; c < SumCols; c++) begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        part_sum[g][c] = '0;
        for (int unsigned k = 0; k < GroupRows; k++) begin
          if (g * GroupRows + k < IsoRows) begin
            part_sum[g][c] = part_sum[g][c] + ColSumBits'(et_i[1+g*GroupRows+k][c]);
          end
        end
      end
      delta[c] = (EtBits + 1)'(et_i[WinRows-1][c]) - (EtBits + 1)'(et_i[0][c]);
      col_invalid[c] = 1'b0;
      for (int unsigned r = 0; r < IsoRows; r++) begin
        col_invalid[c] = col_invalid[c] || !valid_i[r][c];
      end
    end
  end

  logic prime_q;
  logic step_q;
  logic [NumGroups-1:0][SumCols-1:0][ColSumBits-1:0] part_sum_q;
  logic [SumCols-1:0][EtBits:0] delta_q;
  logic [SumCols-1:0] col_invalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_q       <= 1'b0;
      step_q        <= 1'b0;
      part_sum_q    <= '0;
      delta_q       <= '0;
      col_invalid_q <= '0;
    end else begin
      prime_q       <= prime_i;
      step_q        <= step_i;
      part_sum_q    <= part_sum;
      delta_q       <= delta;
      col_invalid_q <= col_invalid;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: COLUMN SUMS AND WINDOW VALIDITY
  // ---------------------------------------------------------------------------

  logic [SumCols-1:0][ColSumBits-1:0] col_sum_q;
  logic [SumCols-1:0][ColSumBits-1:0] col_sum_next;
  logic [CoreCols-1:0] q_window;

  // Column sums wrap modulo 2^ColSumBits, which is exact because every true
  // intermediate sum is in range.
  always_comb begin
    for (int unsigned c = 0; c < SumCols; c++) begin
      if (prime_q) begin
        col_sum_next[c] = '0;
        for (int unsigned g = 0; g < NumGroups; g++) begin
          col_sum_next[c] = col_sum_next[c] + part_sum_q[g][c];
        end
      end else if (step_q) begin
        col_sum_next[c] = col_sum_q[c] + ColSumBits'(signed'(delta_q[c]));
      end else begin
        col_sum_next[c] = col_sum_q[c];
      end
    end
    for (int unsigned i = 0; i < CoreCols; i++) begin
      q_window[i] = |col_invalid_q[i+:IsoCols];
    end
  end

  logic step2_q;
  logic [CoreCols-1:0] q_window2_q;
  logic [CoreCols-1:0][EtBits:0] core_et2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step2_q     <= 1'b0;
      col_sum_q   <= '0;
      q_window2_q <= '0;
    end else begin
      step2_q     <= step_q;
      col_sum_q   <= col_sum_next;
      q_window2_q <= q_window;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: WINDOW PARTIAL SUMS
  // ---------------------------------------------------------------------------

  logic [CoreCols-1:0][WinSumBits-1:0] head_sum;
  logic [CoreCols-1:0][WinSumBits-1:0] tail_sum;

  always_comb begin
    for (int unsigned i = 0; i < CoreCols; i++) begin
      head_sum[i] = '0;
      tail_sum[i] = '0;
      for (int unsigned k = 0; k < IsoCols; k++) begin
        if (k < HeadCols) begin
          head_sum[i] = head_sum[i] + WinSumBits'(col_sum_q[i+k]);
        end else begin
          tail_sum[i] = tail_sum[i] + WinSumBits'(col_sum_q[i+k]);
        end
      end
    end
  end

  logic step3_q;
  logic [CoreCols-1:0][WinSumBits-1:0] head_sum_q;
  logic [CoreCols-1:0][WinSumBits-1:0] tail_sum_q;
  logic [CoreCols-1:0] q_window3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step3_q     <= 1'b0;
      head_sum_q  <= '0;
      tail_sum_q  <= '0;
      core_et2_q  <= '0;
      q_window3_q <= '0;
    end else begin
      step3_q     <= step2_q;
      head_sum_q  <= head_sum;
      tail_sum_q  <= tail_sum;
      core_et2_q  <= core_et_i;
      q_window3_q <= q_window2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: WINDOW SUM AND CORE REMOVAL
  // ---------------------------------------------------------------------------

  logic step4_q;
  logic [CoreCols-1:0][WinSumBits-1:0] win_sum_q;
  logic [CoreCols-1:0][WinSumBits-1:0] win_net_q;  // window sum less the core
  logic [CoreCols-1:0] q_window4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step4_q     <= 1'b0;
      win_sum_q   <= '0;
      win_net_q   <= '0;
      q_window4_q <= '0;
    end else begin
      step4_q <= step3_q;
      for (int unsigned i = 0; i < CoreCols; i++) begin
        win_sum_q[i] <= head_sum_q[i] + tail_sum_q[i];
        win_net_q[i] <= head_sum_q[i] + tail_sum_q[i] - WinSumBits'(core_et2_q[i]);
      end
      q_window4_q <= q_window3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: SATURATION
  // ---------------------------------------------------------------------------

  // Saturation looks at the whole window sum, core included, so a window just
  // above the limit reads 8191 even when the net sum would fit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_o      <= '0;
      q_window_o <= '0;
    end else begin
      for (int unsigned i = 0; i < CoreCols; i++) begin
        iso_o[i] <= (win_sum_q[i] > WinSumBits'(dtau_pkg::IsoMax)) ?
            dtau_pkg::IsoBits'(dtau_pkg::IsoMax) : win_net_q[i][dtau_pkg::IsoBits-1:0];
      end
      q_window_o <= q_window4_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  assert property (@(posedge clk_i) disable iff (!rst_ni) prime_i |-> step_i)
  else $error("priming outside a core row");

  for (genvar c = 0; c < SumCols; c++) begin : g_assert_sum
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step2_q |-> col_sum_q[c] <= ColSumBits'(IsoRows * EtMax))
    else $error("column sum %0d out of range", c);
  end

  for (genvar i = 0; i < CoreCols; i++) begin : g_assert_win
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step4_q |-> win_sum_q[i] >= win_net_q[i])
    else $error("core of column %0d exceeds its window", i);
  end

endmodule

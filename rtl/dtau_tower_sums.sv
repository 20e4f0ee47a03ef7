// Tower ET and its vector sum over the core, one core row per cycle.
module dtau_tower_sums #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_i,
    input logic xing_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the bank of the crossing is read.
    input dtau_pkg::dtau_xing_t xing_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [1:0][dtau_pkg::ThrBits-1:0] sum_thr_i,  // per bank
    input dtau_pkg::dtau_coef_t [1:0][dtau_pkg::MaxCoreRows-1:0] coef_i,  // per bank and core row
    output logic sums_valid_o,
    output dtau_pkg::dtau_tower_sums_t sums_o
);

  import dtau_pkg::*;

  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned EtMax = (1 << EtBits) - 1;
  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned CoreCols = core_cols(Cfg);
  localparam int unsigned GroupTowers = 7;  // towers per partial sum
  localparam int unsigned Groups = (CoreCols + GroupTowers - 1) / GroupTowers;
  localparam int unsigned PartBits = $clog2(GroupTowers * EtMax + 1);
  localparam int unsigned ProductBits = RowSumBits + 1 + CoefBits;
  localparam int unsigned LowBits = CoefBits / 2;  // coefficient bits of the unsigned half
  localparam int unsigned LowProductBits = RowSumBits + LowBits;
  localparam int unsigned HighProductBits = RowSumBits + 1 + CoefBits - LowBits;

  // A product is at most 14,308 x 2^15 in magnitude, so the sum of eight
  // fits in 33 bits and its rounded value in SumVecBits.
  localparam int unsigned AccBits = SumVecBits + CoefFracBits;
  localparam logic [AccBits-1:0] RoundHalf = AccBits'(1) << (CoefFracBits - 1);

  // Taps of the strobe delay line. Tap k is high k + 1 cycles after
  // xing_valid_i, and row i of a stage is in its register at tap Stage + i.
  localparam int unsigned GateTap = 1;
  localparam int unsigned PartTap = 2;
  localparam int unsigned RowTap = 3;
  localparam int unsigned HalfTap = 4;
  localparam int unsigned ProductTap = 5;
  localparam int unsigned AccTap = 6;
  localparam int unsigned RoundTap = AccTap + MaxCoreRows;
  localparam int unsigned OutTap = TowerSumsOut - GridPresent - 1;
  localparam int unsigned HoldTap = OutTap - CyclesPerBx + 1;
  localparam int unsigned Taps = OutTap + 1;

  typedef logic signed [ProductBits-1:0] product_t;
  typedef logic signed [AccBits-1:0] acc_t;

  // Nearest integer, ties away from zero
  function automatic logic signed [SumVecBits-1:0] round_sum(acc_t value);
    /* verilator lint_off UNUSEDSIGNAL */
    acc_t biased;
    /* verilator lint_on UNUSEDSIGNAL */
    biased = value + (RoundHalf - AccBits'(value[AccBits-1]));
    return biased[AccBits-1-:SumVecBits];
  endfunction

  // ---------------------------------------------------------------------------
  // CROSSING CAPTURE
  // ---------------------------------------------------------------------------

  logic [Taps-1:0] tap_q;
  logic [ThrBits-1:0] thr_q;
  logic bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= '0;
    end else begin
      tap_q <= {tap_q[Taps-2:0], xing_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (xing_valid_i) begin
      thr_q  <= sum_thr_i[xing_i.tag.bank];
      bank_q <= xing_i.tag.bank;
    end
  end

  // ---------------------------------------------------------------------------
  // ROW SUMS
  // ---------------------------------------------------------------------------

  // Row read and threshold
  logic [CoreCols-1:0][EtBits-1:0] row_read;
  logic [CoreCols-1:0][EtBits-1:0] row_et;

  always_comb begin
    row_read = '0;
    for (int unsigned i = 0; i < CoreRows; i++) begin
      if (tap_q[i]) row_read = row_read | et_i[Cfg.HaloRows+i][Cfg.HaloCols+:CoreCols];
    end

    for (int unsigned j = 0; j < CoreCols; j++) begin
      row_et[j] = (ThrBits'(row_read[j]) > thr_q) ? row_read[j] : '0;
    end
  end

  logic [CoreCols-1:0][EtBits-1:0] gate_q;
  logic gate_bank_q;

  always_ff @(posedge clk_i) begin
    gate_q      <= row_et;
    gate_bank_q <= bank_q;
  end

  // Partial sums of seven towers
  logic [Groups-1:0][PartBits-1:0] part;

  always_comb begin
    part = '0;
    for (int unsigned j = 0; j < CoreCols; j++) begin
      part[j/GroupTowers] = part[j/GroupTowers] + PartBits'(gate_q[j]);
    end
  end

  logic [Groups-1:0][PartBits-1:0] part_q;
  logic part_bank_q;

  always_ff @(posedge clk_i) begin
    part_q      <= part;
    part_bank_q <= gate_bank_q;
  end

  // Row sum and the coefficient pair of its row
  logic [RowSumBits-1:0] row_sum;
  dtau_coef_t row_coef;

  always_comb begin
    row_sum = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      row_sum = row_sum + RowSumBits'(part_q[g]);
    end

    row_coef = '0;
    for (int unsigned i = 0; i < CoreRows; i++) begin
      if (tap_q[PartTap+i]) row_coef = row_coef | coef_i[part_bank_q][i];
    end
  end

  logic [RowSumBits-1:0] row_sum_q;
  dtau_coef_t coef_q;

  always_ff @(posedge clk_i) begin
    row_sum_q <= row_sum;
    coef_q    <= row_coef;
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS AND ACCUMULATORS
  // ---------------------------------------------------------------------------

  // Each product is formed as two halves, the coefficient's low byte taken
  // unsigned, which are added in the next stage. The whole 15 x 16 multiply
  // in one stage missed the clock with ideal clocks.
  logic [LowProductBits-1:0] low_x_q;
  logic [LowProductBits-1:0] low_y_q;
  logic signed [HighProductBits-1:0] high_x_q;
  logic signed [HighProductBits-1:0] high_y_q;
  logic [RowSumBits-1:0] half_et_q;

  always_ff @(posedge clk_i) begin
    low_x_q   <= row_sum_q * coef_q.cos[LowBits-1:0];
    low_y_q   <= row_sum_q * coef_q.sin[LowBits-1:0];
    high_x_q  <= $signed({1'b0, row_sum_q}) * $signed(coef_q.cos[CoefBits-1:LowBits]);
    high_y_q  <= $signed({1'b0, row_sum_q}) * $signed(coef_q.sin[CoefBits-1:LowBits]);
    half_et_q <= row_sum_q;
  end

  product_t product_x_q;
  product_t product_y_q;
  logic [RowSumBits-1:0] product_et_q;

  always_ff @(posedge clk_i) begin
    product_x_q  <= (product_t'(high_x_q) <<< LowBits) + product_t'(low_x_q);
    product_y_q  <= (product_t'(high_y_q) <<< LowBits) + product_t'(low_y_q);
    product_et_q <= half_et_q;
  end

  // Outside the rows of a crossing the row read is zero and so is every
  // product, so the accumulators add in every cycle. They are cleared in the
  // cycle before row 0 arrives, after the previous crossing has been rounded.
  logic clear;
  acc_t acc_x_q;
  acc_t acc_y_q;
  logic [SumEtBits-1:0] acc_et_q;

  assign clear = tap_q[ProductTap-1];

  always_ff @(posedge clk_i) begin
    if (clear) begin
      acc_x_q  <= '0;
      acc_y_q  <= '0;
      acc_et_q <= '0;
    end else begin
      acc_x_q  <= acc_x_q + AccBits'(product_x_q);
      acc_y_q  <= acc_y_q + AccBits'(product_y_q);
      acc_et_q <= acc_et_q + SumEtBits'(product_et_q);
    end
  end

  // ---------------------------------------------------------------------------
  // ROUNDING AND OUTPUT
  // ---------------------------------------------------------------------------

  // The next crossing's result is rounded before this one is shown, so the
  // result waits in a second register until the output loads it.
  dtau_tower_sums_t round_q;
  dtau_tower_sums_t hold_q;

  always_ff @(posedge clk_i) begin
    if (tap_q[RoundTap-1]) begin
      round_q.et <= acc_et_q;
      round_q.ex <= round_sum(acc_x_q);
      round_q.ey <= round_sum(acc_y_q);
    end
    if (tap_q[HoldTap-1]) hold_q <= round_q;
    if (tap_q[OutTap-1]) sums_o <= hold_q;
  end

  assign sums_valid_o = tap_q[OutTap];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  initial begin
    assert (CoreRows <= MaxCoreRows && CoreCols * EtMax < (1 << RowSumBits))
    else $fatal(1, "core does not fit the row sum or the coefficient registers");
    assert (AccTap + CoreRows <= RoundTap && RoundTap < AccTap + CyclesPerBx
            && RoundTap - 1 < CyclesPerBx + ProductTap - 1)
    else $fatal(1, "rounding does not see the whole crossing");
    assert (RoundTap < HoldTap && HoldTap < RoundTap + CyclesPerBx)
    else $fatal(1, "held result not taken between two crossings");
    assert (PartTap == GateTap + 1 && RowTap == PartTap + 1 && HalfTap == RowTap + 1
            && ProductTap == HalfTap + 1 && AccTap == ProductTap + 1)
    else $fatal(1, "stage taps out of order");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   xing_valid_i |=> !xing_valid_i [* CyclesPerBx - 1])
  else $error("dtau_tower_sums: crossings closer than one crossing period");

  assert property (@(posedge clk_i) disable iff (!rst_ni) xing_valid_i |-> !$isunknown(
      xing_i.tag.bank
  ))
  else $error("dtau_tower_sums: unknown bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   xing_valid_i |-> ##(TowerSumsOut - GridPresent) sums_valid_o)
  else $error("dtau_tower_sums: sums not shown at TowerSumsOut");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_o |-> !$isunknown(sums_o))
  else $error("dtau_tower_sums: unknown sums at the strobe");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_o |=> $stable(
      sums_o
  ) [* CyclesPerBx - 1])
  else $error("dtau_tower_sums: sums changed before the next crossing");

  // Row sums of the crossing, complete from tap RowTap + CoreRows until the
  // next crossing's row 0 replaces the first one. Their total follows the
  // result to the output.
  logic [CoreRows-1:0][RowSumBits-1:0] check_rows_q;
  logic [SumEtBits-1:0] check_total;
  logic [SumEtBits-1:0] check_round_q;
  logic [SumEtBits-1:0] check_hold_q;
  logic [SumEtBits-1:0] check_out_q;

  always_comb begin
    check_total = '0;
    for (int unsigned i = 0; i < CoreRows; i++) begin
      check_total = check_total + SumEtBits'(check_rows_q[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < CoreRows; i++) begin
      if (tap_q[RowTap+i]) check_rows_q[i] <= row_sum_q;
    end
    if (tap_q[RoundTap-1]) check_round_q <= check_total;
    if (tap_q[HoldTap-1]) check_hold_q <= check_round_q;
    if (tap_q[OutTap-1]) check_out_q <= check_hold_q;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_o |-> sums_o.et == check_out_q)
  else $error("dtau_tower_sums: ET differs from the sum of the row sums");

endmodule

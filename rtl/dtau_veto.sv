// Veto and merge resolution of the local maxima of one grid in bounded parallel passes.
module dtau_veto #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned WinSlots = 6
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic start_i,  // et_i holds a new grid
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_i,
    output logic ready_o,  // maps belong to the last started grid
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] survivor_o,
    // Slots 0 to 2 are the window row above, 3 to 5 the row below, left to right.
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][WinSlots-1:0] owner_o
);

  localparam int Rows = int'(Cfg.GridRows);
  localparam int Cols = int'(Cfg.GridCols);
  localparam int Reach = int'(Cfg.MergeRows);
  localparam int NumPasses = 6;
  localparam int PassesPerCycle = 2;
  localparam int PassCycles = NumPasses / PassesPerCycle;
  localparam int CycleBits = $clog2(PassCycles);

  typedef logic [Rows-1:0][Cols-1:0] map_t;

  function automatic bit in_area(int r, int c);
    return r >= 1 && r <= Rows - 2 && c >= 1 && c <= Cols - 2;
  endfunction

  function automatic int slot_row(int r, int k);
    return (k < 3) ? r - Reach : r + Reach;
  endfunction

  function automatic int slot_col(int c, int k);
    return c + k % 3 - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE 0: MAXIMA AND ET COMPARISONS
  // ---------------------------------------------------------------------------

  map_t is_max;
  logic [Rows-1:0][Cols-1:0][2:0] below_gt;  // (r+Reach, c-1..c+1) greater than (r, c)
  logic [Rows-1:0][Cols-1:0] right_gt;  // (r, c+2) greater than (r, c)
  logic [Rows-1:0][Cols-1:0][4:0] far_gt;  // (r+2*Reach, c-2..c+2) greater than (r, c)

  for (genvar r = 0; r < Rows; r++) begin : g_cmp_row
    for (genvar c = 0; c < Cols; c++) begin : g_cmp_col
      if (in_area(r, c)) begin : g_area
        logic [Cfg.EtBits-1:0] centre;
        assign centre = et_i[r][c];
        assign is_max[r][c] = (centre != '0)
            && (centre > et_i[r-1][c-1]) && (centre > et_i[r-1][c]) && (centre > et_i[r-1][c+1])
            && (centre > et_i[r][c-1]) && (centre >= et_i[r][c+1])
            && (centre >= et_i[r+1][c-1]) && (centre >= et_i[r+1][c]) && (centre >= et_i[r+1][c+1]);

        for (genvar d = 0; d < 3; d++) begin : g_below
          if (in_area(r + Reach, c + d - 1)) begin : g_on
            assign below_gt[r][c][d] = et_i[r+Reach][c+d-1] > centre;
          end else begin : g_off
            assign below_gt[r][c][d] = 1'b0;
          end
        end

        if (in_area(r, c + 2)) begin : g_right
          assign right_gt[r][c] = et_i[r][c+2] > centre;
        end else begin : g_no_right
          assign right_gt[r][c] = 1'b0;
        end

        for (genvar d = 0; d < 5; d++) begin : g_far
          if (in_area(r + 2 * Reach, c + d - 2)) begin : g_on
            assign far_gt[r][c][d] = et_i[r+2*Reach][c+d-2] > centre;
          end else begin : g_off
            assign far_gt[r][c][d] = 1'b0;
          end
        end
      end else begin : g_edge
        assign is_max[r][c]   = 1'b0;
        assign below_gt[r][c] = '0;
        assign right_gt[r][c] = 1'b0;
        assign far_gt[r][c]   = '0;
      end
    end
  end

  map_t max_q;
  logic [Rows-1:0][Cols-1:0][2:0] below_gt_q;
  map_t right_gt_q;
  // The reduced grid is too short for two maxima four rows apart, so this
  // map stays unread there.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Rows-1:0][Cols-1:0][4:0] far_gt_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_q      <= '0;
      below_gt_q <= '0;
      right_gt_q <= '0;
      far_gt_q   <= '0;
    end else if (start_i) begin
      max_q      <= is_max;
      below_gt_q <= below_gt;
      right_gt_q <= right_gt;
      far_gt_q   <= far_gt;
    end
  end

  // ---------------------------------------------------------------------------
  // RANK AGAINST THE WINDOW
  // ---------------------------------------------------------------------------

  // A maximum in slot k outranks the one at (r, c). Ties go to the upper row,
  // so the row above wins on equal ET and the row below only when greater.
  // Entries of the first and last row are tied low and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Rows-1:0][Cols-1:0][WinSlots-1:0] outranked;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar r = 0; r < Rows; r++) begin : g_rank_row
    for (genvar c = 0; c < Cols; c++) begin : g_rank_col
      for (genvar k = 0; k < WinSlots; k++) begin : g_slot
        localparam int SlotRow = slot_row(r, k);
        localparam int SlotCol = slot_col(c, k);
        if (in_area(r, c) && in_area(SlotRow, SlotCol)) begin : g_on
          if (k < 3) begin : g_above
            assign outranked[r][c][k] = max_q[r][c] && max_q[SlotRow][SlotCol]
                && !below_gt_q[SlotRow][SlotCol][2-k];
          end else begin : g_below
            assign outranked[r][c][k] = max_q[r][c] && max_q[SlotRow][SlotCol]
                && below_gt_q[r][c][k-3];
          end
        end else begin : g_off
          assign outranked[r][c][k] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESOLUTION PASSES
  // ---------------------------------------------------------------------------

  map_t survivor_q;
  map_t suppressed_q;

  for (genvar n = 0; n < PassesPerCycle; n++) begin : g_pass
    map_t survivor_in;
    map_t suppressed_in;
    map_t survivor_out;
    map_t suppressed_out;

    if (n == 0) begin : g_first
      assign survivor_in   = survivor_q;
      assign suppressed_in = suppressed_q;
    end else begin : g_next
      assign survivor_in   = g_pass[n-1].survivor_out;
      assign suppressed_in = g_pass[n-1].suppressed_out;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (in_area(r, c)) begin : g_area
          logic [WinSlots-1:0] slot_survivor;
          logic [WinSlots-1:0] slot_suppressed;
          logic undecided;
          logic vetoed;
          logic cleared;

          for (genvar k = 0; k < WinSlots; k++) begin : g_slot
            if (in_area(slot_row(r, k), slot_col(c, k))) begin : g_on
              assign slot_survivor[k]   = survivor_in[slot_row(r, k)][slot_col(c, k)];
              assign slot_suppressed[k] = suppressed_in[slot_row(r, k)][slot_col(c, k)];
            end else begin : g_off
              assign slot_survivor[k]   = 1'b0;
              assign slot_suppressed[k] = 1'b0;
            end
          end

          assign undecided = max_q[r][c] && !survivor_in[r][c] && !suppressed_in[r][c];
          assign vetoed = |(outranked[r][c] & slot_survivor);
          assign cleared = &(~outranked[r][c] | slot_suppressed);
          assign survivor_out[r][c] = survivor_in[r][c] || (undecided && !vetoed && cleared);
          assign suppressed_out[r][c] = suppressed_in[r][c] || (undecided && vetoed);
        end else begin : g_edge
          assign survivor_out[r][c]   = 1'b0;
          assign suppressed_out[r][c] = 1'b0;
        end
      end
    end
  end

  logic running_q;
  logic finish_q;
  logic [CycleBits-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      finish_q     <= 1'b0;
      cycle_q      <= '0;
      survivor_q   <= '0;
      suppressed_q <= '0;
    end else begin
      finish_q <= running_q && (cycle_q == CycleBits'(PassCycles - 1));
      if (start_i) begin
        running_q    <= 1'b1;
        cycle_q      <= '0;
        survivor_q   <= '0;
        suppressed_q <= '0;
      end else if (running_q) begin
        survivor_q   <= g_pass[PassesPerCycle-1].survivor_out;
        suppressed_q <= g_pass[PassesPerCycle-1].suppressed_out;
        if (cycle_q == CycleBits'(PassCycles - 1)) begin
          running_q <= 1'b0;
        end else begin
          cycle_q <= cycle_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OWNERS
  // ---------------------------------------------------------------------------

  // Maxima still undecided after the last pass survive.
  map_t survivor;
  logic [Rows-1:0][Cols-1:0][WinSlots-1:0] owner;

  assign survivor = max_q & ~suppressed_q;

  for (genvar r = 0; r < Rows; r++) begin : g_own_row
    for (genvar c = 0; c < Cols; c++) begin : g_own_col
      if (in_area(r, c)) begin : g_area
        logic [WinSlots-1:0] candidate;
        logic [WinSlots-1:0][WinSlots-1:0] beats;  // slot k outranks slot j

        for (genvar k = 0; k < WinSlots; k++) begin : g_cand
          if (in_area(slot_row(r, k), slot_col(c, k))) begin : g_on
            assign candidate[k] = survivor[slot_row(r, k)][slot_col(c, k)];
          end else begin : g_off
            assign candidate[k] = 1'b0;
          end
        end

        // Neighbouring slots of one row can never both hold maxima, so their
        // entry is a constant.
        for (genvar k = 0; k < WinSlots; k++) begin : g_k
          for (genvar j = 0; j < WinSlots; j++) begin : g_j
            localparam int RowK = slot_row(r, k);
            localparam int ColK = slot_col(c, k);
            localparam int RowJ = slot_row(r, j);
            localparam int ColJ = slot_col(c, j);
            if (!in_area(RowK, ColK) || !in_area(RowJ, ColJ) || j == k) begin : g_none
              assign beats[k][j] = 1'b1;
            end else if (RowK == RowJ && ColJ == ColK + 2) begin : g_left
              assign beats[k][j] = !right_gt_q[RowK][ColK];
            end else if (RowK == RowJ && ColK == ColJ + 2) begin : g_right
              assign beats[k][j] = right_gt_q[RowJ][ColJ];
            end else if (RowK == RowJ) begin : g_adjacent
              assign beats[k][j] = (k < j);
            end else if (RowK < RowJ) begin : g_upper
              assign beats[k][j] = !far_gt_q[RowK][ColK][ColJ-ColK+2];
            end else begin : g_lower
              assign beats[k][j] = far_gt_q[RowJ][ColJ][ColK-ColJ+2];
            end
          end
          assign owner[r][c][k] = suppressed_q[r][c] && candidate[k] && &(~candidate | beats[k]);
        end
      end else begin : g_edge
        assign owner[r][c] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o    <= 1'b0;
      survivor_o <= '0;
      owner_o    <= '0;
    end else begin
      if (start_i) begin
        ready_o <= 1'b0;
      end else if (finish_q) begin
        ready_o <= 1'b1;
      end
      if (finish_q) begin
        survivor_o <= survivor;
        owner_o    <= owner;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  initial begin
    assert (NumPasses % PassesPerCycle == 0)
    else $fatal(1, "passes do not divide into whole cycles");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q && !finish_q)
  else $error("new grid while the previous one is still resolving");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(survivor_q & suppressed_q)))
  else $error("maximum both survived and suppressed");

  for (genvar r = 0; r < Rows; r++) begin : g_assert_row
    for (genvar c = 0; c < Cols; c++) begin : g_assert_col
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          finish_q && suppressed_q[r][c] |-> $onehot(
          owner[r][c]
      ))
      else $error("suppressed maximum (%0d,%0d) without exactly one owner", r, c);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          finish_q && !suppressed_q[r][c] |-> owner[r][c] == '0)
      else $error("owner given to (%0d,%0d), which is not suppressed", r, c);
    end
  end

endmodule

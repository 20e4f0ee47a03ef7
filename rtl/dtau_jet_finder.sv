// Jet seeds, window sums and slot select, one core row per cycle.
module dtau_jet_finder #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Slots = dtau_pkg::jet_slots(Cfg)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] raw_et_i,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_i,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] valid_i,
    input logic xing_valid_i,
    input dtau_pkg::dtau_xing_t xing_i,
    input logic [1:0][dtau_pkg::ThrBits-1:0] jet_thr_i,  // per bank
    output logic row_valid_o,
    output logic [2:0] row_index_o,
    output dtau_pkg::dtau_jet_t [Slots-1:0] jets_o,  // slot g holds core-column group g
    output dtau_pkg::dtau_xing_t xing_o
);

  import dtau_pkg::*;

  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned EtMax = (1 << EtBits) - 1;
  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned CoreCols = core_cols(Cfg);
  localparam int unsigned Half = Cfg.JetHalf;
  localparam int unsigned Width = 2 * Half + 1;  // window rows and columns
  localparam int unsigned Thirds = Width / 3;
  localparam int unsigned GroupCols = jet_group_cols(Cfg);
  localparam int unsigned RowIdxBits = 3;
  localparam int unsigned OffsetBits = $clog2(Width);
  localparam int unsigned KeyBits = EtBits + OffsetBits;

  // Grid columns and rows that a window of the core can reach
  localparam int unsigned WinCols = CoreCols + 2 * Half;
  localparam int unsigned FirstCol = Cfg.HaloCols - Half;
  localparam int unsigned FirstRow = Cfg.HaloRows - Half;
  localparam int unsigned Triples = CoreCols + Width - 3;

  localparam int unsigned ColSumBits = $clog2(Width * EtMax + 1);
  localparam int unsigned TripleSumBits = $clog2(3 * Width * EtMax + 1);
  localparam int unsigned WinSumBits = $clog2(Width * Width * EtMax + 1);

  // The load, window, column and seed stages take four cycles from the grid,
  // and the slot rows then wait in a delay line, whose last stage is the
  // output, until JetRowOut.
  localparam int unsigned DelayStages = JetRowOut - GridPresent - 4;

  // The summary of the next crossing arrives before row 0 of this one leaves,
  // so it is moved to a second register in the last cycle before that.
  localparam int unsigned HoldDelay = CyclesPerBx - 1;

  typedef logic [KeyBits-1:0] key_t;

  // A key orders towers by raw ET and then by the earlier row of the window,
  // and keeps the row in its low bits, inverted.
  function automatic key_t key_of(logic [EtBits-1:0] et, logic [OffsetBits-1:0] row);
    return {et, ~row};
  endfunction

  // Index of the greatest of three keys, the first one on a tie
  function automatic logic [1:0] pick3(key_t first, key_t second, key_t third);
    if (first >= second && first >= third) return 2'd0;
    if (second >= third) return 2'd1;
    return 2'd2;
  endfunction

  function automatic key_t choose3(logic [1:0] pick, key_t first, key_t second, key_t third);
    case (pick)
      2'd0: return first;
      2'd1: return second;
      default: return third;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // CROSSING CAPTURE
  // ---------------------------------------------------------------------------

  dtau_xing_t xing_in_q;
  dtau_xing_t xing_hold_q;
  logic [ThrBits-1:0] thr_q;
  logic [HoldDelay-1:0] hold_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xing_in_q    <= '0;
      xing_hold_q  <= '0;
      thr_q        <= '0;
      hold_delay_q <= '0;
    end else begin
      hold_delay_q <= {hold_delay_q[HoldDelay-2:0], xing_valid_i};
      if (xing_valid_i) begin
        xing_in_q <= xing_i;
        thr_q     <= jet_thr_i[xing_i.tag.bank];
      end
      if (hold_delay_q[HoldDelay-1]) begin
        xing_hold_q <= xing_in_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WINDOW ROWS
  // ---------------------------------------------------------------------------

  // The window is loaded whole from the grid and then takes one new bottom
  // row per step, so every grid row is read while the grid still shows it.
  // The load waits one cycle for a local copy of xing_valid_i, because the
  // port would otherwise enable every window flop with half a cycle left.
  logic [Width-1:0][WinCols-1:0][EtBits-1:0] win_raw_q;
  logic [Width-1:0][WinCols-1:0][EtBits-1:0] win_et_q;
  logic [Width-1:0][WinCols-1:0] win_valid_q;
  logic load_q;
  logic stream_q;
  logic [RowIdxBits-1:0] step_q;
  logic last_step;

  assign last_step = step_q == RowIdxBits'(CoreRows - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q   <= 1'b0;
      stream_q <= 1'b0;
      step_q   <= '0;
    end else begin
      load_q <= xing_valid_i;
      if (load_q) begin
        stream_q <= 1'b1;
        step_q   <= '0;
      end else if (stream_q && last_step) begin
        stream_q <= 1'b0;
      end else if (stream_q) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_q) begin
      for (int unsigned r = 0; r < Width; r++) begin
        win_raw_q[r]   <= raw_et_i[FirstRow+r][FirstCol+:WinCols];
        win_et_q[r]    <= et_i[FirstRow+r][FirstCol+:WinCols];
        win_valid_q[r] <= valid_i[FirstRow+r][FirstCol+:WinCols];
      end
    end else if (stream_q && !last_step) begin
      for (int unsigned r = 0; r + 1 < Width; r++) begin
        win_raw_q[r]   <= win_raw_q[r+1];
        win_et_q[r]    <= win_et_q[r+1];
        win_valid_q[r] <= win_valid_q[r+1];
      end
      for (int unsigned s = 0; s + 1 < CoreRows; s++) begin
        if (step_q == RowIdxBits'(s)) begin
          win_raw_q[Width-1]   <= raw_et_i[FirstRow+Width+s][FirstCol+:WinCols];
          win_et_q[Width-1]    <= et_i[FirstRow+Width+s][FirstCol+:WinCols];
          win_valid_q[Width-1] <= valid_i[FirstRow+Width+s][FirstCol+:WinCols];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COLUMN STAGE
  // ---------------------------------------------------------------------------

  // Key of the greatest tower of every window column, the column sum of
  // subtracted ET and an invalid flag
  key_t [WinCols-1:0] col_key;
  logic [WinCols-1:0][ColSumBits-1:0] col_sum;
  logic [WinCols-1:0] col_bad;

  for (genvar c = 0; c < WinCols; c++) begin : g_col
    key_t [Thirds-1:0] part_key;
    logic [Thirds-1:0][ColSumBits-1:0] part_sum;
    logic [Thirds-1:0] part_bad;

    for (genvar t = 0; t < Thirds; t++) begin : g_third
      key_t [2:0] key;

      for (genvar r = 0; r < 3; r++) begin : g_row
        assign key[r] = key_of(win_raw_q[3*t+r][c], OffsetBits'(3 * t + r));
      end

      assign part_key[t] = choose3(pick3(key[0], key[1], key[2]), key[0], key[1], key[2]);
      assign part_sum[t] = ColSumBits'(win_et_q[3*t][c]) + ColSumBits'(win_et_q[3*t+1][c])
          + ColSumBits'(win_et_q[3*t+2][c]);
      assign part_bad[t] = !(win_valid_q[3*t][c] && win_valid_q[3*t+1][c] && win_valid_q[3*t+2][c]);
    end

    if (Thirds == 1) begin : g_one
      assign col_key[c] = part_key[0];
      assign col_sum[c] = part_sum[0];
    end else begin : g_three
      assign col_key[c] = choose3(pick3(part_key[0], part_key[1], part_key[2]), part_key[0],
                                  part_key[1], part_key[2]);
      assign col_sum[c] = part_sum[0] + part_sum[1] + part_sum[2];
    end

    assign col_bad[c] = |part_bad;
  end

  key_t [WinCols-1:0] col_key_q;
  logic [WinCols-1:0][ColSumBits-1:0] col_sum_q;
  logic [WinCols-1:0] col_bad_q;
  logic col_stage_q;
  logic [RowIdxBits-1:0] col_step_q;

  always_ff @(posedge clk_i) begin
    col_key_q <= col_key;
    col_sum_q <= col_sum;
    col_bad_q <= col_bad;
  end

  // ---------------------------------------------------------------------------
  // SEED STAGE
  // ---------------------------------------------------------------------------

  // Triples of neighbouring columns are shared by the windows of three core
  // columns, and a window is three triples (one in the reduced build). Ties
  // between columns go to the earlier column, which completes the row-major
  // order of the keys.
  key_t [Triples-1:0] tri_key;
  logic [Triples-1:0][1:0] tri_pick;
  logic [Triples-1:0][TripleSumBits-1:0] tri_sum;
  logic [Triples-1:0] tri_bad;

  for (genvar t = 0; t < Triples; t++) begin : g_triple
    assign tri_pick[t] = pick3(col_key_q[t], col_key_q[t+1], col_key_q[t+2]);
    assign tri_key[t] = choose3(tri_pick[t], col_key_q[t], col_key_q[t+1], col_key_q[t+2]);
    assign tri_sum[t] = TripleSumBits'(col_sum_q[t]) + TripleSumBits'(col_sum_q[t+1])
        + TripleSumBits'(col_sum_q[t+2]);
    assign tri_bad[t] = col_bad_q[t] || col_bad_q[t+1] || col_bad_q[t+2];
  end

  logic [CoreCols-1:0] seed;
  logic [CoreCols-1:0][WinSumBits-1:0] win_sum;
  logic [CoreCols-1:0] win_bad;

  // A core tower is a seed when the greatest key of its window is its own.
  for (genvar j = 0; j < CoreCols; j++) begin : g_seed
    logic [Thirds-1:0] centre;
    logic [Thirds-1:0] above;
    logic [WinSumBits-1:0] sum;
    logic bad;

    for (genvar k = 0; k < Thirds; k++) begin : g_part
      if (k == Half / 3) begin : g_middle
        assign centre[k] = (tri_key[j+3*k][OffsetBits-1:0] == ~OffsetBits'(Half))
            && (tri_pick[j+3*k] == 2'(Half % 3));
      end else begin : g_side
        assign centre[k] = 1'b0;
      end
      assign above[k] = ThrBits'(tri_key[j+3*k][KeyBits-1-:EtBits]) > thr_q;
    end

    always_comb begin
      sum = '0;
      bad = 1'b0;
      for (int unsigned k = 0; k < Thirds; k++) begin
        sum = sum + WinSumBits'(tri_sum[j+3*k]);
        bad = bad || tri_bad[j+3*k];
      end
    end

    if (Thirds == 1) begin : g_one
      assign seed[j] = centre[0] && above[0];
    end else begin : g_three
      logic [1:0] pick;

      // Pick 3 never occurs and takes the third part, as in choose3, so the
      // select of the three parts is defined for every value.
      assign pick = pick3(tri_key[j], tri_key[j+3], tri_key[j+6]);
      assign seed[j] = (pick == 2'd0) ? centre[0] && above[0] :
          (pick == 2'd1) ? centre[1] && above[1] : centre[2] && above[2];
    end

    assign win_sum[j] = sum;
    assign win_bad[j] = bad;
  end

  logic [CoreCols-1:0] seed_q;
  logic [CoreCols-1:0][WinSumBits-1:0] win_sum_q;
  logic [CoreCols-1:0] win_bad_q;
  logic seed_stage_q;
  logic [RowIdxBits-1:0] seed_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_stage_q  <= 1'b0;
      col_step_q   <= '0;
      seed_stage_q <= 1'b0;
      seed_step_q  <= '0;
      seed_q       <= '0;
    end else begin
      col_stage_q  <= stream_q;
      col_step_q   <= step_q;
      seed_stage_q <= col_stage_q;
      seed_step_q  <= col_step_q;
      seed_q       <= seed & {CoreCols{col_stage_q}};
    end
  end

  always_ff @(posedge clk_i) begin
    win_sum_q <= win_sum;
    win_bad_q <= win_bad;
  end

  // ---------------------------------------------------------------------------
  // SLOT SELECT
  // ---------------------------------------------------------------------------

  // A window spans JetHalf + 1 columns of a row, so a group of that many core
  // columns holds one seed at most and its seed bits are the slot select.
  logic [Slots-1:0][GroupCols-1:0] select;
  dtau_jet_t [Slots-1:0] slot_jet;

  always_comb begin
    for (int unsigned g = 0; g < Slots; g++) begin
      select[g]   = '0;
      slot_jet[g] = '0;
      for (int unsigned m = 0; m < GroupCols; m++) begin
        if (g * GroupCols + m < CoreCols) begin
          select[g][m] = seed_q[g*GroupCols+m];
        end
      end
      for (int unsigned m = 0; m < GroupCols; m++) begin
        if (select[g][m]) begin
          slot_jet[g].et       = JetEtBits'(win_sum_q[g*GroupCols+m]);
          slot_jet[g].eta      = EtaIdxBits'(g * GroupCols + m);
          slot_jet[g].ieta_bin = 4'(ieta_bin(Cfg, Cfg.HaloCols + g * GroupCols + m));
          slot_jet[g].q_window = win_bad_q[g*GroupCols+m];
        end
      end
      slot_jet[g].valid = |select[g];
      slot_jet[g].phi   = slot_jet[g].valid ? seed_step_q : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT DELAY
  // ---------------------------------------------------------------------------

  // The compressed raw ET, the address of the jet LUT, is formed between the
  // first two stages and travels beside the raw ET, which keeps it out of
  // the pair select of the jet path.
  logic [DelayStages-1:0] delay_valid_q;
  logic [DelayStages-1:0][RowIdxBits-1:0] delay_row_q;
  dtau_jet_t [DelayStages-1:0][Slots-1:0] delay_jets_q;
  dtau_jet_t [Slots-1:0] comp_jet;

  always_comb begin
    for (int unsigned g = 0; g < Slots; g++) begin
      comp_jet[g]      = delay_jets_q[0][g];
      comp_jet[g].comp = dtau_cand_pkg::compress_jet_et(delay_jets_q[0][g].et);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
      delay_row_q   <= '0;
      delay_jets_q  <= '0;
      xing_o        <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DelayStages-2:0], seed_stage_q};
      delay_row_q   <= {delay_row_q[DelayStages-2:0], seed_step_q};
      delay_jets_q  <= {delay_jets_q[DelayStages-2:1], comp_jet, slot_jet};
      if (delay_valid_q[DelayStages-2] && delay_row_q[DelayStages-2] == '0) begin
        xing_o <= xing_hold_q;
      end
    end
  end

  assign row_valid_o = delay_valid_q[DelayStages-1];
  assign row_index_o = delay_row_q[DelayStages-1];
  assign jets_o      = delay_jets_q[DelayStages-1];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  initial begin
    assert (Width % 3 == 0 && Half <= Cfg.HaloRows && Half <= Cfg.HaloCols)
    else $fatal(1, "jet window does not fit the halo or the column triples");
    assert (CoreRows <= 8 && CoreRows < CyclesPerBx && DelayStages >= 3)
    else $fatal(1, "jet rows do not fit the schedule");
    assert (Slots * GroupCols >= CoreCols && WinSumBits <= JetEtBits)
    else $fatal(1, "jet slots or sum width too small");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_o && row_index_o == '0 |-> xing_o == xing_hold_q)
  else $error("crossing summary replaced before its row 0");

  for (genvar g = 0; g < Slots; g++) begin : g_assert_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select[g]))
    else $error("more than one seed in column group %0d", g);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        jets_o[g].valid |-> jets_o[g].phi == row_index_o
        && jets_o[g].eta - EtaIdxBits'(g * GroupCols) < EtaIdxBits'(GroupCols))
    else $error("slot %0d holds a jet outside its row or column group", g);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        jets_o[g].comp == dtau_cand_pkg::compress_jet_et(jets_o[g].et))
    else $error("slot %0d compressed ET differs from its raw ET", g);
  end

  logic [Slots-1:0] slot_valid;

  for (genvar g = 0; g < Slots; g++) begin : g_slot_valid
    assign slot_valid[g] = slot_jet[g].valid;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $countones(seed_q) == $countones(slot_valid))
  else $error("seed count differs from the valid slots");

  // The threshold of the next crossing is loaded with its strobe, in the
  // cycle of the last seed stage of this one, which leaves no margin.
  assert property (@(posedge clk_i) disable iff (!rst_ni) xing_valid_i |=> !col_stage_q)
  else $error("seed stage ran with the threshold of the next crossing");

  // Seeds of the last JetHalf rows of the crossing, and the seeds of this row
  // to the right, must all lie outside the window of every seed.
  logic [Half-1:0][CoreCols-1:0] seed_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_history_q <= '0;
    end else if (seed_stage_q) begin
      for (int unsigned d = Half - 1; d > 0; d--) begin
        seed_history_q[d] <= seed_history_q[d-1];
      end
      seed_history_q[0] <= seed_q;
    end
  end

  for (genvar j = 0; j < CoreCols; j++) begin : g_assert_window
    logic [CoreCols-1:0] near;

    always_comb begin
      near = '0;
      for (int unsigned i = 0; i < CoreCols; i++) begin
        if (i > j && i <= j + Half) near[i] = seed_q[i];
        for (int unsigned d = 0; d < Half; d++) begin
          if (d < seed_step_q && int'(i) >= int'(j) - int'(Half) && i <= j + Half) begin
            near[i] = near[i] || seed_history_q[d][i];
          end
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) seed_q[j] |-> near == '0)
    else $error("two jet seeds inside one window, core column %0d", j);
  end

  dtau_row_stream_sva #(
      .CoreRows(CoreRows),
      .RowDelay(JetRowOut - GridPresent),
      .Slots   (Slots),
      .slot_t  (dtau_jet_t)
  ) u_row_stream_sva (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_valid_i(xing_valid_i),
      .load_i      (load_q),
      .stream_i    (stream_q),
      .row_valid_i (row_valid_o),
      .row_index_i (row_index_o),
      .slots_i     (jets_o)
  );

endmodule

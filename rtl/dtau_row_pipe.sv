// Row pipeline from the tower grid to pre-sorted clusters, one core row per cycle.
module dtau_row_pipe #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_i,
    // Only the seed's own H/E code and fine grain are read, so the halo ones
    // are unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][dtau_pkg::HoeBits-1:0] hoe_i,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] fg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] valid_i,
    input logic xing_valid_i,
    input dtau_pkg::dtau_xing_t xing_i,
    input logic [1:0][8:0] seed_thr_i,  // per bank
    input logic [1:0][dtau_pkg::ThrBits-1:0] eg_thr_i,  // per bank
    output logic row_valid_o,
    output logic [2:0] row_index_o,
    output dtau_pkg::dtau_cluster_t [Cfg.RowKeep-1:0] clus_o,  // slot 0 has the highest seed ET
    output dtau_pkg::dtau_xing_t xing_o
);

  import dtau_pkg::*;

  localparam int unsigned GridRows = Cfg.GridRows;
  localparam int unsigned GridCols = Cfg.GridCols;
  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned CoreCols = core_cols(Cfg);
  localparam int unsigned RowKeep = Cfg.RowKeep;
  localparam int unsigned IsoRows = 2 * Cfg.IsoHalfRows + 1;
  localparam int unsigned WinRows = IsoRows + 1;
  localparam int unsigned SumCols = CoreCols + 2 * Cfg.IsoHalfCols;
  localparam int unsigned SumLo = Cfg.HaloCols - Cfg.IsoHalfCols;  // first column of the column sums
  localparam int unsigned RowIdxBits = 3;
  localparam int unsigned CountBits = $clog2(CoreCols + 1);
  localparam int unsigned MergeRows = Cfg.MergeRows;
  localparam int unsigned WinSlots = 6;
  localparam int unsigned OwnerRows = CoreRows + 2 * MergeRows;

  // The row shift register holds grid rows -1 to GridRows-1 at load and moves
  // up one row per step, so the row being processed always sits at Centre.
  localparam int unsigned ShiftRows = GridRows + 1;
  localparam int unsigned Centre = Cfg.HaloRows + 1;
  localparam int unsigned WinTop = Centre - Cfg.IsoHalfRows - 1;

  // Stage latencies after the step cycle
  localparam int unsigned SeedLatency = 3;
  localparam int unsigned ClusLatency = 2;
  localparam int unsigned IsoLatency = 5;
  localparam int unsigned OutStage = IsoLatency + 1;

  // The grid is sampled as late as its row guarantee allows, so that row i
  // leaves exactly at RowOut + i without a delay line at the output.
  localparam int unsigned LoadDelay = RowOut - GridPresent - 1 - OutStage;
  localparam int unsigned FirstRowsHold = 6;  // rows 0 and 1 stay on the grid this long

  // ---------------------------------------------------------------------------
  // CROSSING CAPTURE
  // ---------------------------------------------------------------------------

  logic [LoadDelay-1:0] xing_delay_q;
  logic load;
  dtau_xing_t xing_in_q;
  logic [ThrBits-1:0] thr_in_q;
  logic [ThrBits-1:0] eg_thr_in_q;
  dtau_xing_t xing_run_q;
  logic [ThrBits-1:0] thr_run_q;
  logic [ThrBits-1:0] eg_thr_run_q;

  assign load = xing_delay_q[LoadDelay-1];

  // The crossing summary is held twice because the next crossing arrives
  // before the last row of this one leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xing_delay_q <= '0;
      xing_in_q    <= '0;
      thr_in_q     <= '0;
      eg_thr_in_q  <= '0;
      xing_run_q   <= '0;
      thr_run_q    <= '0;
      eg_thr_run_q <= '0;
    end else begin
      xing_delay_q <= {xing_delay_q[LoadDelay-2:0], xing_valid_i};
      if (xing_valid_i) begin
        xing_in_q   <= xing_i;
        thr_in_q    <= seed_thr_i[xing_i.tag.bank];
        eg_thr_in_q <= eg_thr_i[xing_i.tag.bank];
      end
      if (load) begin
        xing_run_q   <= xing_in_q;
        thr_run_q    <= thr_in_q;
        eg_thr_run_q <= eg_thr_in_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ROW SHIFT REGISTER AND STEP CONTROL
  // ---------------------------------------------------------------------------

  logic [ShiftRows-1:0][GridCols-1:0][EtBits-1:0] shift_et_q;
  logic [GridRows-1:0][SumCols-1:0] shift_valid_q;
  logic [GridRows-1:0][SumCols-1:0] grid_valid;
  logic stream_q;
  logic [RowIdxBits-1:0] step_q;

  always_comb begin
    for (int unsigned r = 0; r < GridRows; r++) begin
      grid_valid[r] = valid_i[r][SumLo+:SumCols];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_et_q    <= '0;
      shift_valid_q <= '0;
      stream_q      <= 1'b0;
      step_q        <= '0;
    end else if (load) begin
      shift_et_q    <= {et_i, {(GridCols * EtBits) {1'b0}}};
      shift_valid_q <= grid_valid;
      stream_q      <= 1'b1;
      step_q        <= '0;
    end else if (stream_q) begin
      shift_et_q    <= {{(GridCols * EtBits) {1'b0}}, shift_et_q[ShiftRows-1:1]};
      shift_valid_q <= {{SumCols{1'b1}}, shift_valid_q[GridRows-1:1]};
      if (step_q == RowIdxBits'(CoreRows - 1)) begin
        stream_q <= 1'b0;
      end else begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // VETO AND MERGE
  // ---------------------------------------------------------------------------

  // Rows beyond the merge reach of the core are never streamed, and the
  // survivors are only read in the core.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GridRows-1:0][GridCols-1:0] veto_survivor;
  logic [GridRows-1:0][GridCols-1:0][WinSlots-1:0] veto_owner;
  /* verilator lint_on UNUSEDSIGNAL */
  logic veto_ready;

  // The veto starts on the first grid cycle and is done before the load.
  dtau_veto #(
      .Cfg(Cfg)
  ) u_veto (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (xing_valid_i),
      .et_i      (et_i),
      .ready_o   (veto_ready),
      .survivor_o(veto_survivor),
      .owner_o   (veto_owner)
  );

  // Owner rows are loaded from MergeRows above the first core row down, and
  // rows outside the grid stay empty.
  logic [OwnerRows-1:0][GridCols-1:0][WinSlots-1:0] owner_load;

  for (genvar j = 0; j < OwnerRows; j++) begin : g_owner_load
    localparam int GridRow = int'(Cfg.HaloRows) - int'(MergeRows) + j;
    if (GridRow >= 0 && GridRow < int'(GridRows)) begin : g_in
      assign owner_load[j] = veto_owner[GridRow];
    end else begin : g_out
      assign owner_load[j] = '0;
    end
  end

  logic [CoreRows-1:0][CoreCols-1:0] shift_survivor_q;
  logic [OwnerRows-1:0][GridCols-1:0][WinSlots-1:0] shift_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_survivor_q <= '0;
      shift_owner_q    <= '0;
    end else if (load) begin
      for (int unsigned j = 0; j < CoreRows; j++) begin
        shift_survivor_q[j] <= veto_survivor[Cfg.HaloRows+j][Cfg.HaloCols+:CoreCols];
      end
      shift_owner_q <= owner_load;
    end else if (stream_q) begin
      shift_survivor_q <= {{CoreCols{1'b0}}, shift_survivor_q[CoreRows-1:1]};
      shift_owner_q    <= {{(GridCols * WinSlots) {1'b0}}, shift_owner_q[OwnerRows-1:1]};
    end
  end

  // H/E and fine grain of the core rows, shifted with the survivors
  logic [CoreRows-1:0][CoreCols-1:0][HoeBits-1:0] shift_hoe_q;
  logic [CoreRows-1:0][CoreCols-1:0] shift_fg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_hoe_q <= '0;
      shift_fg_q  <= '0;
    end else if (load) begin
      for (int unsigned j = 0; j < CoreRows; j++) begin
        shift_hoe_q[j] <= hoe_i[Cfg.HaloRows+j][Cfg.HaloCols+:CoreCols];
        shift_fg_q[j]  <= fg_i[Cfg.HaloRows+j][Cfg.HaloCols+:CoreCols];
      end
    end else if (stream_q) begin
      shift_hoe_q <= {{(CoreCols * HoeBits) {1'b0}}, shift_hoe_q[CoreRows-1:1]};
      shift_fg_q  <= {{CoreCols{1'b0}}, shift_fg_q[CoreRows-1:1]};
    end
  end

  localparam int unsigned OwnerAbove = 0;  // owner map row MergeRows above the centre
  localparam int unsigned OwnerBelow = 2 * MergeRows;

  logic [CoreCols-1:0][RawEtBits-1:0] merge_et;
  logic [CoreCols-1:0] merged;
  logic [CoreCols-1:0] unmerged;
  logic above_core;
  logic below_core;

  assign above_core = step_q >= RowIdxBits'(MergeRows);
  assign below_core = step_q < RowIdxBits'(CoreRows - MergeRows);

  // Merged ET and unmerged maxima per core column
  for (genvar i = 0; i < CoreCols; i++) begin : g_merge
    localparam int unsigned Col = Cfg.HaloCols + i;
    logic [WinSlots-1:0] owned;
    logic [WinSlots-1:0][RawEtBits-1:0] owned_et;
    logic [WinSlots-1:0] owner_seed;
    logic [WinSlots-1:0] slot_owner;

    // A maximum above the seed names it in a lower slot and one below names
    // it in an upper slot, with the column offset mirrored.
    for (genvar d = 0; d < 3; d++) begin : g_side
      assign owned[d] = shift_owner_q[OwnerAbove][Col+d-1][5-d];
      assign owned[3+d] = shift_owner_q[OwnerBelow][Col+d-1][2-d];
      assign owned_et[d] = owned[d] ? RawEtBits'(shift_et_q[Centre-MergeRows][Col+d-1]) : '0;
      assign owned_et[3+d] = owned[3+d] ? RawEtBits'(shift_et_q[Centre+MergeRows][Col+d-1]) : '0;
    end

    assign merge_et[i] = owned_et[0] + owned_et[1] + owned_et[2]
        + owned_et[3] + owned_et[4] + owned_et[5];
    assign merged[i] = |owned;

    // The owner of a suppressed maximum is a survivor, so it is a seed when it
    // lies in the core and passes the threshold.
    for (genvar k = 0; k < WinSlots; k++) begin : g_owner
      localparam int OwnerCol = int'(Col) + k % 3 - 1;
      localparam bit CoreCol = OwnerCol >= int'(Cfg.HaloCols)
          && OwnerCol < int'(GridCols - Cfg.HaloCols);
      if (k < 3) begin : g_above
        assign owner_seed[k] = CoreCol && above_core
            && (ThrBits'(shift_et_q[Centre-MergeRows][OwnerCol]) > thr_run_q);
      end else begin : g_below
        assign owner_seed[k] = CoreCol && below_core
            && (ThrBits'(shift_et_q[Centre+MergeRows][OwnerCol]) > thr_run_q);
      end
    end

    assign slot_owner = shift_owner_q[MergeRows][Col];
    assign unmerged[i] = (|slot_owner) && !(|(slot_owner & owner_seed))
        && (ThrBits'(shift_et_q[Centre][Col]) > thr_run_q);
  end

  // Unmerged count, aligned with the seed count at the output
  logic [CoreCols-1:0] unmerged_q;
  logic [OutStage-1:2][CountBits-1:0] unmerged_count_q;
  logic [CountBits-1:0] unmerged_count;

  always_comb begin
    unmerged_count = '0;
    for (int unsigned i = 0; i < CoreCols; i++) begin
      unmerged_count = unmerged_count + CountBits'(unmerged_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unmerged_q       <= '0;
      unmerged_count_q <= '0;
    end else begin
      unmerged_q       <= unmerged & {CoreCols{stream_q}};
      unmerged_count_q <= {unmerged_count_q[OutStage-2:2], unmerged_count};
    end
  end

  // ---------------------------------------------------------------------------
  // WINDOW TAPS
  // ---------------------------------------------------------------------------

  logic [WinRows-1:0][SumCols-1:0][EtBits-1:0] iso_et;
  logic [IsoRows-1:0][SumCols-1:0] iso_valid;

  always_comb begin
    for (int unsigned p = 0; p < WinRows; p++) begin
      iso_et[p] = shift_et_q[WinTop+p][SumLo+:SumCols];
    end
    for (int unsigned p = 0; p < IsoRows; p++) begin
      iso_valid[p] = shift_valid_q[Cfg.HaloRows-Cfg.IsoHalfRows+p];
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE CONTROL
  // ---------------------------------------------------------------------------

  logic [OutStage-1:1] stage_valid_q;
  logic [OutStage-1:1][RowIdxBits-1:0] stage_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_row_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[OutStage-2:1], stream_q};
      stage_row_q   <= {stage_row_q[OutStage-2:1], step_q};
    end
  end

  // ---------------------------------------------------------------------------
  // SEEDS, CLUSTERS AND ISOLATION
  // ---------------------------------------------------------------------------

  logic [GridCols-1:0] row_max;
  logic [RowKeep-1:0][CoreCols-1:0] sel;
  logic [CountBits-1:0] seed_count;
  logic [CountBits-1:0] overflow;

  dtau_seed_finder #(
      .Cfg(Cfg)
  ) u_seed_finder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .core_i      (stream_q),
      .thr_i       (thr_run_q),
      .survivor_i  (shift_survivor_q[0]),
      .et_above_i  (shift_et_q[Centre-1]),
      .et_centre_i (shift_et_q[Centre]),
      .et_below_i  (shift_et_q[Centre+1]),
      .max_o       (row_max),
      .sel_o       (sel),
      .seed_count_o(seed_count),
      .overflow_o  (overflow)
  );

  dtau_cluster_t [CoreCols-1:0] col_clus;
  logic [CoreCols-1:0][EtBits:0] core_et;
  logic [CoreCols-1:0][RawEtBits-1:0] merge_et_held;

  dtau_clusterer #(
      .Cfg(Cfg)
  ) u_clusterer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phi_i         (step_q),
      .et_above_i    (shift_et_q[Centre-1][Cfg.HaloCols+:CoreCols]),
      .et_centre_i   (shift_et_q[Centre][Cfg.HaloCols-1+:CoreCols+2]),
      .et_below_i    (shift_et_q[Centre+1][Cfg.HaloCols+:CoreCols]),
      .valid_above_i (shift_valid_q[Cfg.HaloRows-1][Cfg.IsoHalfCols+:CoreCols]),
      .valid_centre_i(shift_valid_q[Cfg.HaloRows][Cfg.IsoHalfCols-1+:CoreCols+2]),
      .valid_below_i (shift_valid_q[Cfg.HaloRows+1][Cfg.IsoHalfCols+:CoreCols]),
      .merge_et_i    (merge_et),
      .merged_i      (merged),
      .merge_et_o    (merge_et_held),
      .clus_o        (col_clus),
      .core_et_o     (core_et)
  );

  // The e/gamma cluster reuses the merged ET that the clusterer holds.
  logic [CoreCols-1:0][RawEtBits-1:0] eg_et;
  logic [CoreCols-1:0][EgShapeBits-1:0] eg_shape;
  logic [CoreCols-1:0][HoeBits-1:0] eg_hoe;
  logic [CoreCols-1:0] eg_fg;
  logic [CoreCols-1:0] eg_q_cluster;

  dtau_eg_cluster #(
      .Cfg(Cfg)
  ) u_eg_cluster (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .thr_i         (eg_thr_run_q),
      .et_above_i    (shift_et_q[Centre-1][Cfg.HaloCols-1+:CoreCols+2]),
      .et_centre_i   (shift_et_q[Centre][Cfg.HaloCols-1+:CoreCols+2]),
      .et_below_i    (shift_et_q[Centre+1][Cfg.HaloCols-1+:CoreCols+2]),
      .valid_above_i (shift_valid_q[Cfg.HaloRows-1][Cfg.IsoHalfCols-1+:CoreCols+2]),
      .valid_centre_i(shift_valid_q[Cfg.HaloRows][Cfg.IsoHalfCols-1+:CoreCols+2]),
      .valid_below_i (shift_valid_q[Cfg.HaloRows+1][Cfg.IsoHalfCols-1+:CoreCols+2]),
      .hoe_i         (shift_hoe_q[0]),
      .fg_i          (shift_fg_q[0]),
      .merge_et_i    (merge_et_held),
      .et_o          (eg_et),
      .shape_o       (eg_shape),
      .hoe_o         (eg_hoe),
      .fg_o          (eg_fg),
      .q_cluster_o   (eg_q_cluster)
  );

  dtau_cluster_t [CoreCols-1:0] col_clus_full;

  always_comb begin
    for (int unsigned i = 0; i < CoreCols; i++) begin
      col_clus_full[i]              = col_clus[i];
      col_clus_full[i].eg_et        = eg_et[i];
      col_clus_full[i].eg_shape     = eg_shape[i];
      col_clus_full[i].hoe          = eg_hoe[i];
      col_clus_full[i].fg           = eg_fg[i];
      col_clus_full[i].eg_q_cluster = eg_q_cluster[i];
    end
  end

  logic [CoreCols-1:0][IsoBits-1:0] iso;
  logic [CoreCols-1:0] q_window;

  dtau_isolation #(
      .Cfg(Cfg)
  ) u_isolation (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prime_i   (stream_q && (step_q == '0)),
      .step_i    (stream_q),
      .et_i      (iso_et),
      .valid_i   (iso_valid),
      .core_et_i (core_et),
      .iso_o     (iso),
      .q_window_o(q_window)
  );

  // ---------------------------------------------------------------------------
  // SLOT SELECT
  // ---------------------------------------------------------------------------

  dtau_cluster_t [CoreCols-1:0] col_clus_q;
  dtau_cluster_t [ RowKeep-1:0] slot_clus;

  always_comb begin
    for (int unsigned k = 0; k < RowKeep; k++) begin
      slot_clus[k] = '0;
      for (int unsigned i = 0; i < CoreCols; i++) begin
        slot_clus[k] = slot_clus[k] | (sel[k][i] ? col_clus_q[i] : '0);
      end
      slot_clus[k].valid = |sel[k];
    end
  end

  dtau_cluster_t [RowKeep-1:0] slot4_q;
  dtau_cluster_t [RowKeep-1:0] slot5_q;
  logic [RowKeep-1:0][CoreCols-1:0] sel4_q;
  logic [RowKeep-1:0][CoreCols-1:0] sel5_q;
  logic [CountBits-1:0] seed_count4_q;
  logic [CountBits-1:0] seed_count5_q;
  logic [CountBits-1:0] overflow4_q;
  logic [CountBits-1:0] overflow5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_clus_q    <= '0;
      slot4_q       <= '0;
      slot5_q       <= '0;
      sel4_q        <= '0;
      sel5_q        <= '0;
      seed_count4_q <= '0;
      seed_count5_q <= '0;
      overflow4_q   <= '0;
      overflow5_q   <= '0;
    end else begin
      col_clus_q    <= col_clus_full;
      slot4_q       <= slot_clus;
      slot5_q       <= slot4_q;
      sel4_q        <= sel;
      sel5_q        <= sel4_q;
      seed_count4_q <= seed_count;
      seed_count5_q <= seed_count4_q;
      overflow4_q   <= overflow;
      overflow5_q   <= overflow4_q;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------

  function automatic logic [SeedCountBits-1:0] add_sat(logic [SeedCountBits-1:0] total,
                                                       logic [CountBits-1:0] step);
    logic [SeedCountBits:0] sum;
    sum = {1'b0, total} + (SeedCountBits + 1)'(step);
    return sum[SeedCountBits] ? '1 : sum[SeedCountBits-1:0];
  endfunction

  dtau_cluster_t [RowKeep-1:0] out_clus;

  always_comb begin
    for (int unsigned k = 0; k < RowKeep; k++) begin
      out_clus[k] = slot5_q[k];
      for (int unsigned i = 0; i < CoreCols; i++) begin
        if (sel5_q[k][i]) begin
          out_clus[k].iso      = iso[i];
          out_clus[k].q_window = q_window[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_o <= 1'b0;
      row_index_o <= '0;
      clus_o      <= '0;
      xing_o      <= '0;
    end else begin
      row_valid_o <= stage_valid_q[OutStage-1];
      row_index_o <= stage_row_q[OutStage-1];
      clus_o      <= out_clus;
      if (stage_valid_q[OutStage-1]) begin
        if (stage_row_q[OutStage-1] == '0) begin
          xing_o                  <= xing_run_q;
          xing_o.seeds            <= SeedCountBits'(seed_count5_q);
          xing_o.presort_overflow <= SeedCountBits'(overflow5_q);
          xing_o.unmerged         <= SeedCountBits'(unmerged_count_q[OutStage-1]);
        end else begin
          xing_o.seeds            <= add_sat(xing_o.seeds, seed_count5_q);
          xing_o.presort_overflow <= add_sat(xing_o.presort_overflow, overflow5_q);
          xing_o.unmerged         <= add_sat(xing_o.unmerged, unmerged_count_q[OutStage-1]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  initial begin
    assert (Cfg.HaloRows >= Cfg.IsoHalfRows && Cfg.HaloCols >= Cfg.IsoHalfCols)
    else $fatal(1, "halo narrower than the isolation window");
    assert (LoadDelay >= 2 && LoadDelay <= FirstRowsHold)
    else $fatal(1, "grid sampled outside its guaranteed rows");
    assert (SeedLatency + 1 < OutStage && ClusLatency + 1 < OutStage && CoreRows <= 8)
    else $fatal(1, "stage plan does not fit");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> veto_ready)
  else $error("grid loaded before the veto has resolved it");

  for (genvar i = 0; i < CoreCols; i++) begin : g_assert_survivor
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stream_q && shift_survivor_q[0][i] |=> row_max[Cfg.HaloCols+i])
    else $error("survivor in core column %0d is no maximum", i);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_o |-> xing_o.presort_overflow <= xing_o.seeds)
  else $error("pre-sort overflow exceeds the seed count");

  for (genvar k = 0; k < RowKeep; k++) begin : g_assert_slot
    for (genvar i = 0; i < CoreCols; i++) begin : g_col
      assert property (@(posedge clk_i) disable iff (!rst_ni) sel[k][i] |-> $past(
          row_max[Cfg.HaloCols+i], SeedLatency - 1
      ))
      else $error("slot %0d keeps column %0d, which is no maximum", k, i);
    end
  end

  // The seed is always in its own e/gamma cluster, and a core flag always
  // raises the cluster flag.
  for (genvar k = 0; k < RowKeep; k++) begin : g_assert_eg
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clus_o[k].valid |-> clus_o[k].eg_et >= RawEtBits'(clus_o[k].seed_et))
    else $error("slot %0d has an e/gamma cluster ET below its seed", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clus_o[k].q_core |-> clus_o[k].eg_q_cluster)
    else $error("slot %0d has an invalid core but a valid e/gamma cluster", k);
  end

  for (genvar k = 0; k + 1 < RowKeep; k++) begin : g_assert_order
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clus_o[k+1].valid |-> clus_o[k].valid &&
        (clus_o[k].seed_et > clus_o[k+1].seed_et ||
         (clus_o[k].seed_et == clus_o[k+1].seed_et && clus_o[k].eta < clus_o[k+1].eta)))
    else $error("slots %0d and %0d out of order", k, k + 1);
  end

  dtau_row_stream_sva #(
      .CoreRows(CoreRows),
      .RowDelay(RowOut - GridPresent),
      .Slots   (RowKeep),
      .slot_t  (dtau_cluster_t)
  ) u_row_stream_sva (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_valid_i(xing_valid_i),
      .load_i      (load),
      .stream_i    (stream_q),
      .row_valid_i (row_valid_o),
      .row_index_i (row_index_o),
      .slots_i     (clus_o)
  );

endmodule

module tb_row_pipe;

  import dtau_pkg::*;
  import row_ref_pkg::*;

  localparam int GridHold = CyclesPerBx;  // cycles a crossing is shown from GridPresent

  // An unmerged maximum needs an owner outside the core where maxima are
  // still evaluated, which a one-tower halo does not have.
  localparam bit HaloOwners = HaloRows > 1 || HaloCols > 1;
  localparam int Slots = 4;  // crossings in flight, ring size

  // Pattern grids hold RowKeep seeds on every third core row, each with its own
  // 3 x 3, until every neighbour pattern has been sent once.
  localparam int Patterns = 1 << EgShapeBits;
  localparam int PatternRows = (CoreRows + 2) / 3;
  localparam int NumPattern = (Patterns + PatternRows * RowKeep - 1) / (PatternRows * RowKeep);

  // Nine towers and four merged maxima can pass the 12-bit limit only with
  // the wide ET of the full grid.
  localparam bit EgCanSaturate = 13 * EtMax > EgEtLimit;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] et_i;
  logic [Rows-1:0][Cols-1:0] valid_i;
  logic xing_valid_i;
  dtau_xing_t xing_i;
  logic [Rows-1:0][Cols-1:0][HoeBits-1:0] hoe_i;
  logic [Rows-1:0][Cols-1:0] fg_i;
  logic [1:0][8:0] seed_thr_i;
  logic [1:0][ThrBits-1:0] eg_thr_i;
  logic row_valid_o;
  logic [2:0] row_index_o;
  dtau_cluster_t [RowKeep-1:0] clus_o;
  dtau_xing_t xing_o;

  dtau_row_pipe #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .et_i        (et_i),
      .hoe_i       (hoe_i),
      .fg_i        (fg_i),
      .valid_i     (valid_i),
      .xing_valid_i(xing_valid_i),
      .xing_i      (xing_i),
      .seed_thr_i  (seed_thr_i),
      .eg_thr_i    (eg_thr_i),
      .row_valid_o (row_valid_o),
      .row_index_o (row_index_o),
      .clus_o      (clus_o),
      .xing_o      (xing_o)
  );

  always #5 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // CROSSINGS IN FLIGHT
  // ---------------------------------------------------------------------------

  row_ref model = new();

  int release_cycle[Slots];
  bit in_use[Slots];
  int grid_et[Slots][Rows][Cols];
  int grid_hoe[Slots][Rows][Cols];
  bit grid_fg[Slots][Rows][Cols];
  bit grid_valid[Slots][Rows][Cols];
  dtau_xing_t xing_sent[Slots];
  row_t expected[Slots][CoreRows];
  int threshold[Slots];
  int eg_threshold[Slots];

  int cycle_count = 0;
  int errors = 0;
  int rows_checked = 0;
  int crossings_checked = 0;
  int seeds_seen = 0;
  int overflow_seen = 0;
  int q_core_seen = 0;
  int q_window_seen = 0;
  int saturated_seen = 0;
  int merged_seen = 0;
  int unmerged_seen = 0;
  int pattern_next = 0;
  bit eg_shape_seen[Patterns];
  int eg_edge_out_seen = 0;  // neighbour at the threshold, left out
  int eg_edge_in_seen = 0;  // neighbour one above it, taken in
  int eg_saturated_seen = 0;
  int eg_q_only_seen = 0;  // invalid tower in the 3 x 3 but not in the core
  int eg_halo_seen[4];  // neighbour taken in from the halo above, below, left, right

  // Invalid links as the grid sees them, one or two columns per link
  function automatic void invalidate_link(int link);
    int per_link = Cols * Rows / Cfg.NumLinks / Rows;
    for (int k = 0; k < per_link; k++) model.invalidate_column(link * per_link + k);
  endfunction

  function automatic void make_grid(int mode);
    case (mode)
      0: model.random_grid(EtMax, 50);
      1: model.random_grid(3, 30);
      2: model.random_grid(EtMax, 0);
      3: begin
        for (int r = 0; r < Rows; r++) begin
          for (int c = 0; c < Cols; c++) begin
            model.et[r][c] = EtMax;
            model.valid[r][c] = 1'b1;
          end
        end
      end
      4: model.random_grid(EtMax, 85);
      // Isolated deposits on a low floor, close enough to form chains
      7: begin
        model.random_grid(EtMax / 16, 50);
        repeat ($urandom_range(
            Rows * Cols / 8, Rows * Cols / 3
        )) begin
          model.et[$urandom_range(Rows-1)][$urandom_range(Cols-1)] =
              $urandom_range(EtMax / 4, EtMax);
        end
      end
      // Peaks every second row and column, so most windows hold several maxima
      8: begin
        model.random_grid(EtMax / 16, 30);
        for (int r = $urandom_range(1); r < Rows; r += 2) begin
          for (int c = $urandom_range(1); c < Cols; c += 2) begin
            if ($urandom_range(5) != 0) model.et[r][c] = $urandom_range(EtMax / 8, EtMax);
          end
        end
      end
      5: begin
        model.random_grid(EtMax / 2, 40);
        repeat ($urandom_range(1, 3)) invalidate_link($urandom_range(Cfg.NumLinks - 1));
      end
      // Single towers flagged invalid with their ET kept, which the grid never
      // produces, so that the core quality bit is exercised.
      default: begin
        model.random_grid(EtMax, 60);
        for (int r = 0; r < Rows; r++) begin
          for (int c = 0; c < Cols; c++) begin
            if ($urandom_range(9) == 0) model.valid[r][c] = 1'b0;
          end
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // DIRECTED GRIDS
  // ---------------------------------------------------------------------------

  localparam int DirectedThr = 10;
  localparam int DirectedEgThr = 3;
  localparam int NumDirected = (Rows > 8) ? 8 : 0;

  // The reference itself is held to hand-computed results on these grids.
  task automatic expect_seed(string name, int r, int c, int raw, bit merged);
    dtau_cluster_t cl;
    if (!model.is_seed(DirectedThr, r, c)) begin
      errors++;
      $display("REFERENCE %s: (%0d,%0d) expected to be a seed", name, r, c);
      return;
    end
    cl = model.cluster(DirectedEgThr, r, c);
    if (cl.raw_et != raw || cl.shape[1] != merged) begin
      errors++;
      $display("REFERENCE %s: (%0d,%0d) expected raw %0d merged %0d, model has %0d %0d", name, r,
               c, raw, merged, cl.raw_et, cl.shape[1]);
    end
  endtask

  task automatic expect_eg(string name, int r, int c, int eg_et, logic [EgShapeBits-1:0] shape,
                           bit q_cluster);
    dtau_cluster_t cl;
    cl = model.cluster(DirectedEgThr, r, c);
    if (cl.eg_et != eg_et || cl.eg_shape != shape || cl.eg_q_cluster != q_cluster) begin
      errors++;
      $display("REFERENCE %s: (%0d,%0d) expected e/gamma %0d shape %b q %0d, model has %0d %b %0d",
               name, r, c, eg_et, shape, q_cluster, cl.eg_et, cl.eg_shape, cl.eg_q_cluster);
    end
  endtask

  task automatic expect_no_seed(string name, int r, int c);
    if (model.is_seed(DirectedThr, r, c)) begin
      errors++;
      $display("REFERENCE %s: (%0d,%0d) expected not to be a seed", name, r, c);
    end
  endtask

  task automatic expect_unmerged(string name, int count);
    int total = 0;
    for (int r = HaloRows; r < Rows - HaloRows; r++) total += model.row_unmerged(DirectedThr, r);
    if (total != count) begin
      errors++;
      $display("REFERENCE %s: expected %0d unmerged, model has %0d", name, count, total);
    end
  endtask

  task automatic directed_grid(int index);
    model.clear_grid();
    case (index)
      0: begin
        model.et[4][10] = 200;
        model.et[6][10] = 180;
        model.et[8][10] = 160;
        model.resolve();
        expect_seed("chain", 4, 10, 380, 1'b1);
        expect_no_seed("chain", 6, 10);
        expect_seed("chain", 8, 10, 160, 1'b0);
        expect_unmerged("chain", 0);
      end
      1: begin
        model.et[7][15] = 150;
        model.et[7][16] = 20;
        model.et[5][14] = 90;
        model.resolve();
        expect_seed("secondary", 7, 15, 260, 1'b1);
        expect_no_seed("secondary", 5, 14);
        expect_unmerged("secondary", 0);
      end
      2: begin
        model.et[9][20]  = 300;
        model.et[7][19]  = 100;
        model.et[11][21] = 120;
        model.resolve();
        expect_seed("two lesser", 9, 20, 520, 1'b1);
        expect_no_seed("two lesser", 7, 19);
        expect_no_seed("two lesser", 11, 21);
        expect_unmerged("two lesser", 0);
      end
      3: begin
        model.et[4][25] = 200;
        model.et[6][25] = 50;
        model.et[8][25] = 220;
        model.et[4][28] = 150;
        model.et[6][29] = 40;
        model.et[8][30] = 150;
        model.resolve();
        expect_seed("equidistant", 8, 25, 270, 1'b1);
        expect_seed("equidistant", 4, 25, 200, 1'b0);
        expect_seed("equidistant tie", 4, 28, 190, 1'b1);
        expect_seed("equidistant tie", 8, 30, 150, 1'b0);
        expect_unmerged("equidistant", 0);
      end
      4: begin
        model.et[2][12]  = 250;
        model.et[4][12]  = 150;
        model.et[9][3]   = 250;
        model.et[11][4]  = 150;
        model.et[13][20] = 300;
        model.et[11][20] = 100;
        model.et[2][24]  = 5;
        model.et[4][24]  = 60;
        model.resolve();
        expect_no_seed("halo owner", 4, 12);
        expect_no_seed("halo owner", 11, 4);
        expect_no_seed("halo owner", 11, 20);
        expect_seed("halo owner", 4, 24, 65, 1'b1);
        expect_unmerged("halo owner", 3);
      end
      5: begin
        for (int j = 0; j < 8; j++) model.et[(j%2==0)?5 : 7][6+j] = 300 - 20 * j;
        model.resolve();
        expect_seed("long chain", 5, 6, 580, 1'b1);
        expect_no_seed("long chain", 7, 7);
        expect_seed("long chain", 5, 8, 500, 1'b1);
        expect_no_seed("long chain", 7, 9);
        expect_seed("long chain", 5, 10, 420, 1'b1);
        expect_no_seed("long chain", 7, 11);
        expect_seed("long chain", 5, 12, 180, 1'b0);
        expect_seed("long chain", 7, 13, 160, 1'b0);
        expect_unmerged("long chain", 0);
      end
      // The merged maximum adds to the e/gamma cluster as to the tau one, and
      // a seed on the core corner takes a halo neighbour in.
      6: begin
        model.et[6][10] = 120;
        model.et[8][10] = 90;
        model.et[7][10] = 5;
        model.et[6][9] = 7;
        model.et[5][11] = 2;
        model.et[4][4] = 100;
        model.et[3][3] = 50;
        model.et[4][3] = 3;
        model.valid[5][5] = 1'b0;
        model.resolve();
        expect_seed("e/gamma merge", 6, 10, 217, 1'b1);
        expect_eg("e/gamma merge", 6, 10, 222, 8'b0100_1000, 1'b0);
        expect_no_seed("e/gamma merge", 8, 10);
        expect_seed("e/gamma corner", 4, 4, 103, 1'b0);
        expect_eg("e/gamma corner", 4, 4, 150, 8'b0000_0001, 1'b1);
        expect_unmerged("e/gamma merge", 0);
      end
      // Cluster sums of 4591, 4094, 4095 and 4096
      7: begin
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dc = -1; dc <= 1; dc++) begin
            model.et[5+dr][8+dc] = 510;
            for (int k = 0; k < 3; k++) begin
              model.et[9+dr][14+6*k+dc] = (dr < 0 || (dr == 0 && dc < 0)) ? 510 : 511;
            end
          end
        end
        model.et[5][8]   = 511;
        model.et[10][15] = 10;
        model.et[10][21] = 11;
        model.et[10][27] = 12;
        model.resolve();
        expect_seed("e/gamma saturation", 5, 8, 1021, 1'b0);
        expect_eg("e/gamma saturation", 5, 8, 4095, 8'hff, 1'b0);
        expect_seed("e/gamma 4094", 9, 14, 1022, 1'b0);
        expect_eg("e/gamma 4094", 9, 14, 4094, 8'hff, 1'b0);
        expect_seed("e/gamma 4095", 9, 20, 1022, 1'b0);
        expect_eg("e/gamma 4095", 9, 20, 4095, 8'hff, 1'b0);
        expect_seed("e/gamma 4096", 9, 26, 1022, 1'b0);
        expect_eg("e/gamma 4096", 9, 26, 4095, 8'hff, 1'b0);
        expect_unmerged("e/gamma saturation", 0);
      end
      default: $fatal(1, "no directed grid %0d", index);
    endcase
  endtask

  // Seeds of the greatest ET, RowKeep to a row on every third core row, from
  // the top left or the bottom right corner of the core. Every neighbour is
  // either above the e/gamma threshold or at most the threshold, often on
  // the edge.
  task automatic pattern_grid(output int thr, output int eg_thr);
    bit from_end = ((pattern_next / (PatternRows * RowKeep)) % 2) == 1;
    model.clear_grid();
    eg_thr = $urandom_range(EtMax - 2);
    thr = $urandom_range(EtMax - 1);
    for (int p = 0; p < PatternRows; p++) begin
      for (int k = 0; k < RowKeep; k++) begin
        int r = from_end ? Rows - HaloRows - 1 - 3 * p : HaloRows + 3 * p;
        int c = from_end ? Cols - HaloCols - 1 - 3 * k : HaloCols + 3 * k;
        logic [EgShapeBits-1:0] shape = EgShapeBits'(pattern_next);
        pattern_next++;
        model.et[r][c] = EtMax;
        for (int n = 0; n < EgShapeBits; n++) begin
          int dr, dc, value;
          model.eg_neighbour(n, dr, dc);
          case ($urandom_range(
              2
          ))
            0: value = shape[n] ? eg_thr + 1 : eg_thr;
            default:
            value = shape[n] ? $urandom_range(eg_thr + 1, EtMax - 1) : $urandom_range(eg_thr);
          endcase
          model.et[r+dr][c+dc] = value;
        end
      end
    end
    model.resolve();
  endtask

  task automatic new_crossing(int slot, int release_at, int mode, int directed);
    int thr;
    int eg_thr;
    if (directed >= 0) begin
      directed_grid(directed);
      thr = DirectedThr;
      eg_thr = DirectedEgThr;
    end else if (mode == 9) begin
      pattern_grid(thr, eg_thr);
    end else begin
      make_grid(mode);
      model.resolve();
      thr = (mode == 1) ? $urandom_range(1) : $urandom_range(EtMax / 3);
      if ($urandom_range(19) == 0) thr = EtMax;
      eg_thr = (mode == 1) ? $urandom_range(3) : $urandom_range(EtMax / 4);
      case ($urandom_range(
          19
      ))
        0: eg_thr = 0;
        1: eg_thr = $urandom_range(EtMax, (1 << ThrBits) - 1);
        default: ;
      endcase
    end
    in_use[slot] = 1'b1;
    release_cycle[slot] = release_at;
    xing_sent[slot] = '0;
    xing_sent[slot].tag = {$urandom(), $urandom(), $urandom()};
    xing_sent[slot].ntt = NttBits'($urandom());
    xing_sent[slot].ntt_comp = CompNttBits'($urandom());
    xing_sent[slot].link_valid = {$urandom(), $urandom()};
    xing_sent[slot].tag.lut_ready = 1'b1;
    for (int r = 0; r < Rows; r++) begin
      for (int c = 0; c < Cols; c++) begin
        grid_et[slot][r][c] = model.et[r][c];
        grid_hoe[slot][r][c] = model.hoe[r][c];
        grid_fg[slot][r][c] = model.fg[r][c];
        grid_valid[slot][r][c] = model.valid[r][c];
      end
    end
    for (int i = 0; i < CoreRows; i++) begin
      expected[slot][i] = model.row_result(thr, eg_thr, HaloRows + i);
      for (int k = 0; k < RowKeep; k++) begin
        if (expected[slot][i].slots[k].valid) begin
          eg_coverage(eg_thr, HaloRows + i, HaloCols + int'(expected[slot][i].slots[k].eta),
                      expected[slot][i].slots[k]);
        end
      end
    end
    threshold[slot] = thr;
    eg_threshold[slot] = eg_thr;
  endtask

  // What the kept seeds of a crossing exercise in the e/gamma cluster
  task automatic eg_coverage(int eg_thr, int r, int c, dtau_cluster_t cl);
    eg_shape_seen[cl.eg_shape] = 1'b1;
    if (model.eg_sum(eg_thr, r, c) > EgEtLimit) eg_saturated_seen++;
    if (cl.eg_q_cluster && !cl.q_core) eg_q_only_seen++;
    for (int n = 0; n < EgShapeBits; n++) begin
      int dr, dc;
      model.eg_neighbour(n, dr, dc);
      if (model.et[r+dr][c+dc] == eg_thr) eg_edge_out_seen++;
      if (model.et[r+dr][c+dc] == eg_thr + 1) eg_edge_in_seen++;
      if (cl.eg_shape[n]) begin
        if (r + dr < HaloRows) eg_halo_seen[0]++;
        if (r + dr >= Rows - HaloRows) eg_halo_seen[1]++;
        if (c + dc < HaloCols) eg_halo_seen[2]++;
        if (c + dc >= Cols - HaloCols) eg_halo_seen[3]++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // GRID DRIVER
  // ---------------------------------------------------------------------------

  // The whole grid of a crossing is shown for GridHold cycles from
  // GridPresent, with random data between crossings.
  task automatic drive_inputs(int t);
    int shown = -1;
    xing_valid_i = 1'b0;
    xing_i = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    seed_thr_i = {$urandom(), $urandom()};
    eg_thr_i = {$urandom(), $urandom()};
    for (int s = 0; s < Slots; s++) begin
      if (in_use[s] && t >= release_cycle[s] + GridPresent &&
          t < release_cycle[s] + GridPresent + GridHold) begin
        shown = s;
      end
    end
    for (int r = 0; r < Rows; r++) begin
      for (int c = 0; c < Cols; c++) begin
        if (shown >= 0) begin
          et_i[r][c] = Cfg.EtBits'(grid_et[shown][r][c]);
          hoe_i[r][c] = HoeBits'(grid_hoe[shown][r][c]);
          fg_i[r][c] = grid_fg[shown][r][c];
          valid_i[r][c] = grid_valid[shown][r][c];
        end else begin
          et_i[r][c] = Cfg.EtBits'($urandom());
          hoe_i[r][c] = HoeBits'($urandom());
          fg_i[r][c] = 1'($urandom());
          valid_i[r][c] = 1'($urandom());
        end
      end
    end
    // The thresholds of the crossing's bank are only correct with the strobe.
    for (int s = 0; s < Slots; s++) begin
      if (in_use[s] && t == release_cycle[s] + GridPresent) begin
        xing_valid_i = 1'b1;
        xing_i = xing_sent[s];
        seed_thr_i[xing_sent[s].tag.bank] = 9'(threshold[s]);
        eg_thr_i[xing_sent[s].tag.bank] = ThrBits'(eg_threshold[s]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // OUTPUT CHECK
  // ---------------------------------------------------------------------------

  function automatic logic [SeedCountBits-1:0] saturate(int value);
    return (value > (1 << SeedCountBits) - 1) ? '1 : SeedCountBits'(value);
  endfunction

  task automatic check_outputs(int t);
    int slot = -1;
    int row = 0;
    for (int s = 0; s < Slots; s++) begin
      if (in_use[s] && t >= release_cycle[s] + RowOut && t < release_cycle[s] + RowOut + CoreRows) begin
        slot = s;
        row  = t - release_cycle[s] - RowOut;
      end
    end

    if (slot < 0) begin
      if (row_valid_o !== 1'b0) begin
        errors++;
        $display("MISMATCH cycle %0d: row_valid_o expected 0 seen %b", t, row_valid_o);
      end
      return;
    end

    begin
      int seeds = 0;
      int overflow = 0;
      int unmerged = 0;
      dtau_xing_t want = xing_sent[slot];
      row_t exp = expected[slot][row];
      for (int i = 0; i <= row; i++) begin
        seeds += expected[slot][i].seeds;
        overflow += expected[slot][i].overflow;
        unmerged += expected[slot][i].unmerged;
      end
      want.seeds = saturate(seeds);
      want.presort_overflow = saturate(overflow);
      want.unmerged = saturate(unmerged);
      rows_checked++;
      if (row_valid_o !== 1'b1 || row_index_o !== 3'(row)) begin
        errors++;
        $display("MISMATCH cycle %0d: row expected %0d seen valid %b index %0d", t, row,
                 row_valid_o, row_index_o);
      end
      for (int k = 0; k < RowKeep; k++) begin
        if (clus_o[k] !== exp.slots[k]) begin
          errors++;
          $display("MISMATCH cycle %0d row %0d slot %0d:\n  expected %s\n  seen     %s", t, row, k,
                   cluster_str(exp.slots[k]), cluster_str(clus_o[k]));
        end
        if (exp.slots[k].valid) begin
          q_core_seen += exp.slots[k].q_core;
          q_window_seen += exp.slots[k].q_window;
          saturated_seen += (exp.slots[k].iso == IsoLimit);
          merged_seen += exp.slots[k].shape[1];
        end
      end
      if (xing_o !== want) begin
        errors++;
        $display(
            "MISMATCH cycle %0d row %0d xing: expected seeds %0d overflow %0d unmerged %0d seen %0d %0d %0d%s",
            t, row, want.seeds, want.presort_overflow, want.unmerged, xing_o.seeds,
            xing_o.presort_overflow, xing_o.unmerged,
            (xing_o.tag !== want.tag) ? ", tag differs" : "");
      end
      if (row == CoreRows - 1) begin
        crossings_checked++;
        seeds_seen += seeds;
        overflow_seen += overflow;
        unmerged_seen += unmerged;
        in_use[slot] = 1'b0;
      end
    end
    if (errors > 20) $fatal(1, "too many mismatches");
  endtask

  function automatic int eg_shapes_count();
    int count = 0;
    foreach (eg_shape_seen[shape]) count += eg_shape_seen[shape];
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    int crossings;
    int next_release;
    int created;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    crossings = (Rows > 8) ? 150 : 400;
    created = 0;

    et_i = '0;
    hoe_i = '0;
    fg_i = '0;
    valid_i = '0;
    xing_valid_i = 1'b0;
    xing_i = '0;
    seed_thr_i = '0;
    eg_thr_i = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // Back to back every ten cycles, with an occasional gap
    next_release = 5;
    while (crossings_checked < crossings) begin
      @(negedge clk_i);
      cycle_count++;
      check_outputs(cycle_count);
      if (created < crossings && cycle_count == next_release) begin
        new_crossing(created % Slots, next_release,
                     (created < NumDirected + NumPattern) ? 9 : created % 10,
                     (created < NumDirected) ? created : -1);
        created++;
        next_release += CyclesPerBx * (($urandom_range(11) == 0) ? $urandom_range(2, 4) : 1);
      end
      drive_inputs(cycle_count);
      if (cycle_count > 100 + crossings * 60) $fatal(1, "watchdog");
    end
    repeat (RowOut) begin
      @(negedge clk_i);
      cycle_count++;
      check_outputs(cycle_count);
      drive_inputs(cycle_count);
    end

    $display(
        "crossings %0d, rows %0d, seeds %0d, overflow %0d, merged %0d, unmerged %0d, q_core %0d, q_window %0d, saturated %0d",
        crossings_checked, rows_checked, seeds_seen, overflow_seen, merged_seen, unmerged_seen,
        q_core_seen, q_window_seen, saturated_seen);
    $display(
        "e/gamma: shapes %0d of %0d, at threshold %0d, one above %0d, saturated %0d, cluster flag only %0d, halo above %0d below %0d left %0d right %0d",
        eg_shapes_count(), Patterns, eg_edge_out_seen, eg_edge_in_seen, eg_saturated_seen,
        eg_q_only_seen, eg_halo_seen[0], eg_halo_seen[1], eg_halo_seen[2], eg_halo_seen[3]);
    if (errors == 0 && seeds_seen > 0 && overflow_seen > 0 && q_window_seen > 0 && q_core_seen > 0 &&
        merged_seen > 0 && (unmerged_seen > 0 || !HaloOwners) && eg_shapes_count() == Patterns &&
        eg_edge_out_seen > 0 && eg_edge_in_seen > 0 && (eg_saturated_seen > 0 || !EgCanSaturate) &&
        eg_q_only_seen > 0 && eg_halo_seen[0] > 0 && eg_halo_seen[1] > 0 && eg_halo_seen[2] > 0 &&
        eg_halo_seen[3] > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", errors);
    end
    $finish;
  end

endmodule

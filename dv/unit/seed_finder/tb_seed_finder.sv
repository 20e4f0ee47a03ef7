module tb_seed_finder;

  import dtau_pkg::*;
  import row_ref_pkg::*;

  localparam int CountBits = $clog2(CoreCols + 1);
  localparam int SelLatency = 3;

  row_ref model = new();

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic core_i;
  logic [ThrBits-1:0] thr_i;
  logic [CoreCols-1:0] survivor_i;
  logic [Cols-1:0][Cfg.EtBits-1:0] et_above_i;
  logic [Cols-1:0][Cfg.EtBits-1:0] et_centre_i;
  logic [Cols-1:0][Cfg.EtBits-1:0] et_below_i;
  logic [Cols-1:0] max_o;
  logic [RowKeep-1:0][CoreCols-1:0] sel_o;
  logic [CountBits-1:0] seed_count_o;
  logic [CountBits-1:0] overflow_o;

  dtau_seed_finder #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .core_i      (core_i),
      .thr_i       (thr_i),
      .survivor_i  (survivor_i),
      .et_above_i  (et_above_i),
      .et_centre_i (et_centre_i),
      .et_below_i  (et_below_i),
      .max_o       (max_o),
      .sel_o       (sel_o),
      .seed_count_o(seed_count_o),
      .overflow_o  (overflow_o)
  );

  always #5 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------

  typedef struct {
    string name;
    logic [Cols-1:0] maxima;
    logic [RowKeep-1:0][CoreCols-1:0] sel;
    int seeds;
    int overflow;
  } expect_t;

  expect_t expected[$];
  int errors = 0;
  int checks = 0;
  int maxima_seen = 0;
  int seeds_seen = 0;
  int overflow_seen = 0;
  int vetoed_seen = 0;

  function automatic expect_t expect_row(string name, int thr, int r);
    expect_t e;
    row_t res;
    e.name = name;
    e.maxima = '0;
    e.sel = '0;
    e.seeds = 0;
    e.overflow = 0;
    for (int c = 0; c < Cols; c++) e.maxima[c] = model.is_max(r, c);
    if (r >= HaloRows && r < Rows - HaloRows) begin
      res = model.row_result(thr, 0, r);  // e/gamma fields unused here
      e.seeds = res.seeds;
      e.overflow = res.overflow;
      for (int k = 0; k < RowKeep; k++) begin
        if (res.slots[k].valid) e.sel[k][res.slots[k].eta] = 1'b1;
      end
    end
    return e;
  endfunction

  // Outputs are compared on the falling edge, one cycle after the row for
  // the maxima and SelLatency cycles after it for the pre-sort.
  task automatic check_outputs();
    int n = expected.size();
    if (n >= 1) begin
      checks++;
      if (max_o !== expected[n-1].maxima) begin
        errors++;
        $display("MISMATCH %s maxima: expected %b seen %b", expected[n-1].name,
                 expected[n-1].maxima, max_o);
      end
    end
    if (n >= SelLatency) begin
      expect_t e = expected[n-SelLatency];
      checks++;
      if (sel_o !== e.sel || seed_count_o !== CountBits'(e.seeds) ||
          overflow_o !== CountBits'(e.overflow)) begin
        errors++;
        $display("MISMATCH %s pre-sort: expected sel %h seeds %0d overflow %0d seen sel %h %0d %0d",
                 e.name, e.sel, e.seeds, e.overflow, sel_o, seed_count_o, overflow_o);
      end
      maxima_seen += $countones(e.maxima);
      seeds_seen += e.seeds;
      overflow_seen += e.overflow;
    end
  endtask

  task automatic drive_row(string name, int thr, int r);
    @(negedge clk_i);
    check_outputs();
    for (int c = 0; c < Cols; c++) begin
      et_above_i[c]  = Cfg.EtBits'(model.et[r-1][c]);
      et_centre_i[c] = Cfg.EtBits'(model.et[r][c]);
      et_below_i[c]  = Cfg.EtBits'(model.et[r+1][c]);
    end
    for (int i = 0; i < CoreCols; i++) survivor_i[i] = (model.veto[r][HaloCols+i] == Survivor);
    core_i = (r >= HaloRows && r < Rows - HaloRows);
    thr_i  = ThrBits'(thr);
    for (int i = 0; i < CoreCols; i++)
      vetoed_seen += core_i && (model.veto[r][HaloCols+i] == Suppressed);
    expected.push_back(expect_row($sformatf("%s row %0d", name, r), thr, r));
  endtask

  // Every row where the 3x3 fits, then one idle cycle. Survivors come from
  // the reference veto, so suppressed maxima must not become seeds.
  task automatic run_grid(string name, int thr);
    model.resolve();
    for (int r = 1; r < Rows - 1; r++) drive_row(name, thr, r);
    @(negedge clk_i);
    check_outputs();
    et_above_i = '0;
    et_centre_i = '0;
    et_below_i = '0;
    core_i = 1'b0;
    survivor_i = '0;
    expected.push_back('{name: "idle", maxima: '0, sel: '0, seeds: 0, overflow: 0});
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED GRIDS
  // ---------------------------------------------------------------------------

  // Background strictly below the plateau, with its own small maxima.
  function automatic void background(int top);
    for (int r = 0; r < Rows; r++) begin
      for (int c = 0; c < Cols; c++) begin
        model.et[r][c] = $urandom_range(top);
        model.valid[r][c] = 1'b1;
      end
    end
  endfunction

  function automatic void plateau(int r0, int c0, int value);
    for (int r = r0; r < r0 + 2; r++) begin
      for (int c = c0; c < c0 + 2; c++) model.et[r][c] = value;
    end
  endfunction

  task automatic check_max_at(string name, int r, int c, bit want);
    checks++;
    if (model.is_max(r, c) != want) begin
      errors++;
      $display("MISMATCH %s reference maximum at (%0d,%0d): expected %0d", name, r, c, want);
    end
  endtask

  localparam int Plateau = EtMax * 3 / 4;
  localparam int Low = EtMax / 4;

  task automatic plateau_cases();
    int top = HaloRows - 1;
    int bottom = Rows - HaloRows - 1;
    int left = HaloCols - 1;
    int right = Cols - HaloCols - 1;
    int mid_r = Rows / 2 - 1;
    int mid_c = Cols / 2 - 1;
    int r0[8] = '{top, bottom, mid_r, mid_r, top, top, bottom, bottom};
    int c0[8] = '{mid_c, mid_c, left, right, left, right, left, right};
    string names[8] = '{
        "top",
        "bottom",
        "left",
        "right",
        "top-left",
        "top-right",
        "bottom-left",
        "bottom-right"
    };
    for (int k = 0; k < 8; k++) begin
      background(Low);
      plateau(r0[k], c0[k], Plateau);
      // Strict comparison against earlier neighbours puts the maximum of a 2 x 2
      // plateau at its first tower in row-major order, never at the last.
      check_max_at({"plateau ", names[k]}, r0[k], c0[k], r0[k] >= 1 && c0[k] >= 1);
      check_max_at({"plateau ", names[k]}, r0[k] + 1, c0[k] + 1, 1'b0);
      run_grid({"plateau ", names[k]}, 0);
      run_grid({"plateau ", names[k], " thr"}, Low);
    end
  endtask

  task automatic u_shape_case();
    int r = HaloRows + 1;
    int c = HaloCols + 1;
    background(Low);
    model.et[r][c]   = Plateau;
    model.et[r][c+2] = Plateau;
    for (int k = 0; k < 3; k++) model.et[r+1][c+k] = Plateau;
    model.et[r][c+1] = Plateau - 1;
    check_max_at("u-shape", r, c, 1'b1);
    check_max_at("u-shape", r, c + 2, 1'b1);
    check_max_at("u-shape", r + 1, c + 1, 1'b0);
    run_grid("u-shape", Low);
  endtask

  task automatic threshold_case();
    int thr = EtMax / 2;
    int r = HaloRows + 1;
    model.clear_grid();
    model.et[r][HaloCols+1]   = thr;
    model.et[r][HaloCols+3]   = thr + 1;
    model.et[r+2][HaloCols+1] = thr + 1;
    model.et[r+2][HaloCols+3] = thr;
    run_grid("threshold", thr);
    run_grid("threshold zero", 0);
  endtask

  // More seeds than slots in one row, with ties that the lower column wins.
  task automatic overflow_case();
    int r = HaloRows + CoreRows / 2;
    int n = 0;
    model.clear_grid();
    for (int c = HaloCols; c < Cols - HaloCols; c += 2) begin
      model.et[r][c] = (n % 3 == 0) ? EtMax : EtMax - 1 - (n % 2);
      n++;
    end
    run_grid("overflow", 0);
  endtask

  task automatic edge_rows_case();
    model.clear_grid();
    model.et[1][2] = EtMax;
    model.et[1][Cols-3] = 1;
    model.et[Rows-2][3] = EtMax;
    model.et[Rows-2][Cols-2] = 2;
    check_max_at("edge rows", 1, 2, 1'b1);
    check_max_at("edge rows", Rows - 2, 3, 1'b1);
    run_grid("edge rows", 0);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    core_i = 1'b0;
    thr_i = '0;
    survivor_i = '0;
    et_above_i = '0;
    et_centre_i = '0;
    et_below_i = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    plateau_cases();
    u_shape_case();
    threshold_case();
    overflow_case();
    edge_rows_case();
    for (int k = 0; k < 40; k++) begin
      model.random_grid((k % 2) ? 3 : EtMax, 30);
      run_grid($sformatf("random %0d", k), $urandom_range(EtMax / 3));
    end
    repeat (SelLatency + 1) begin
      @(negedge clk_i);
      check_outputs();
      expected.push_back('{name: "idle", maxima: '0, sel: '0, seeds: 0, overflow: 0});
    end

    $display("checks %0d, maxima %0d, seeds %0d, overflow %0d, vetoed %0d", checks, maxima_seen,
             seeds_seen, overflow_seen, vetoed_seen);
    if (errors == 0 && overflow_seen > 0 && seeds_seen > 0 && vetoed_seen > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", errors);
    end
    $finish;
  end

endmodule

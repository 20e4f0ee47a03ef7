module tb_isolation;

  import dtau_pkg::*;
  import row_ref_pkg::*;

  localparam int IsoRows = 2 * Cfg.IsoHalfRows + 1;
  localparam int WinRows = IsoRows + 1;
  localparam int SumCols = CoreCols + 2 * Cfg.IsoHalfCols;
  localparam int SumLo = HaloCols - Cfg.IsoHalfCols;
  localparam int CoreLatency = 2;
  localparam int SumLatency = 2;
  localparam int IsoLatency = 5;

  row_ref model = new();

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic prime_i;
  logic step_i;
  logic [WinRows-1:0][SumCols-1:0][Cfg.EtBits-1:0] et_i;
  logic [IsoRows-1:0][SumCols-1:0] valid_i;
  logic [CoreCols-1:0][Cfg.EtBits:0] core_et_i;
  logic [CoreCols-1:0][IsoBits-1:0] iso_o;
  logic [CoreCols-1:0] q_window_o;

  dtau_isolation #(
      .Cfg(Cfg)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prime_i   (prime_i),
      .step_i    (step_i),
      .et_i      (et_i),
      .valid_i   (valid_i),
      .core_et_i (core_et_i),
      .iso_o     (iso_o),
      .q_window_o(q_window_o)
  );

  always #5 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------

  typedef struct {
    bit    active;
    string name;
    int    core[CoreCols];
    int    iso[CoreCols];
    bit    q_window[CoreCols];
    int    col_sum[SumCols];
  } item_t;

  item_t items[$];
  int errors = 0;
  int iso_checks = 0;
  int sum_checks = 0;
  int saturated = 0;
  int window_flags = 0;

  // Each falling edge checks the outputs of earlier steps, then drives the
  // next window and the core sums of the step two cycles back.
  task automatic cycle(item_t item, bit prime, int r);
    int n;
    @(negedge clk_i);
    n = items.size();

    if (n >= SumLatency && items[n-SumLatency].active) begin
      for (int c = 0; c < SumCols; c++) begin
        sum_checks++;
        if (int'(dut.col_sum_q[c]) != items[n-SumLatency].col_sum[c]) begin
          errors++;
          $display("MISMATCH %s column sum %0d: expected %0d seen %0d", items[n-SumLatency].name,
                   c, items[n-SumLatency].col_sum[c], dut.col_sum_q[c]);
        end
      end
    end

    if (n >= IsoLatency && items[n-IsoLatency].active) begin
      item_t e = items[n-IsoLatency];
      for (int i = 0; i < CoreCols; i++) begin
        iso_checks++;
        if (int'(iso_o[i]) != e.iso[i] || q_window_o[i] != e.q_window[i]) begin
          errors++;
          $display("MISMATCH %s column %0d: expected iso %0d window %0d seen %0d %0d", e.name, i,
                   e.iso[i], e.q_window[i], iso_o[i], q_window_o[i]);
        end
        if (e.iso[i] == IsoLimit) saturated++;
        if (e.q_window[i]) window_flags++;
      end
    end

    core_et_i = 'x;
    if (n >= CoreLatency && items[n-CoreLatency].active) begin
      for (int i = 0; i < CoreCols; i++)
      core_et_i[i] = (Cfg.EtBits + 1)'(items[n-CoreLatency].core[i]);
    end

    step_i  = item.active;
    prime_i = prime;
    et_i    = 'x;
    valid_i = 'x;
    if (item.active) begin
      for (int p = 0; p < WinRows; p++) begin
        for (int c = 0; c < SumCols; c++) begin
          int row = r - Cfg.IsoHalfRows - 1 + p;
          et_i[p][c] = (row < 0) ? '0 : Cfg.EtBits'(model.et[row][SumLo+c]);
        end
      end
      for (int p = 0; p < IsoRows; p++) begin
        for (int c = 0; c < SumCols; c++) valid_i[p][c] = model.valid[r-Cfg.IsoHalfRows+p][SumLo+c];
      end
    end
    items.push_back(item);
  endtask

  task automatic idle(int n);
    item_t none;
    none.active = 1'b0;
    repeat (n) cycle(none, 1'b0, 0);
  endtask

  // Every core row of the current grid, one per cycle, then the gap.
  task automatic run_crossing(string name, int gap = 2);
    for (int j = 0; j < CoreRows; j++) begin
      item_t item;
      int r = HaloRows + j;
      item.active = 1'b1;
      item.name   = $sformatf("%s row %0d", name, r);
      for (int i = 0; i < CoreCols; i++) begin
        item.core[i] = model.core_sum(r, HaloCols + i);
        item.iso[i] = model.iso_sum(r, HaloCols + i);
        item.q_window[i] = model.window_invalid(r, HaloCols + i);
      end
      for (int c = 0; c < SumCols; c++) begin
        item.col_sum[c] = 0;
        for (int dr = -Cfg.IsoHalfRows; dr <= int'(Cfg.IsoHalfRows); dr++) begin
          item.col_sum[c] += model.et[r+dr][SumLo+c];
        end
      end
      cycle(item, j == 0, r);
    end
    idle(gap);
  endtask

  function automatic void uniform_grid(int value);
    for (int r = 0; r < Rows; r++) begin
      for (int c = 0; c < Cols; c++) begin
        model.et[r][c] = value;
        model.valid[r][c] = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------

  localparam int EdgeEt = IsoLimit / (IsoRows * (2 * Cfg.IsoHalfCols + 1));  // window just below the limit

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    prime_i = 1'b0;
    step_i = 1'b0;
    et_i = '0;
    valid_i = '0;
    core_et_i = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    idle(2);

    uniform_grid(EtMax);
    run_crossing("all maximum");

    // Around the saturation limit the whole window, core included, decides.
    if (EdgeEt + 1 <= EtMax) begin
      uniform_grid(EdgeEt);
      run_crossing("just below limit");
      uniform_grid(EdgeEt + 1);
      run_crossing("just above limit");
      for (int k = 0; k < 6; k++) begin
        model.random_grid(2, 0);
        for (int r = 0; r < Rows; r++) begin
          for (int c = 0; c < Cols; c++) model.et[r][c] += EdgeEt - 1;
        end
        run_crossing($sformatf("near limit %0d", k));
      end
    end

    uniform_grid(EtMax);
    model.invalidate_column(HaloCols + 1);
    run_crossing("invalid core column");
    model.random_grid(EtMax / 4, 20);
    model.invalidate_column(HaloCols - Cfg.IsoHalfCols);
    model.invalidate_column(Cols - HaloCols + Cfg.IsoHalfCols - 1);
    run_crossing("invalid window edge columns");
    if (HaloCols > Cfg.IsoHalfCols) begin
      model.random_grid(EtMax / 4, 20);
      model.invalidate_column(HaloCols - Cfg.IsoHalfCols - 1);
      run_crossing("invalid column outside every window");
    end

    // Random grids back to back, with and without the two idle cycles
    for (int k = 0; k < 60; k++) begin
      case (k % 3)
        0: model.random_grid(EtMax / 8, 10);
        1: model.random_grid(EtMax, 40);
        default: model.random_grid(EtMax / 3, 0);
      endcase
      if (k % 7 == 3) model.invalidate_column($urandom_range(Cols - 1));
      run_crossing($sformatf("random %0d", k), (k % 4 == 1) ? 0 : 2);
    end
    idle(IsoLatency + 1);

    $display("column sum checks %0d, isolation checks %0d, saturated %0d, window flags %0d",
             sum_checks, iso_checks, saturated, window_flags);
    if (errors == 0 && iso_checks > 0 && window_flags > 0 &&
        (saturated > 0 || EtMax * IsoRows * (2 * Cfg.IsoHalfCols + 1) <= IsoLimit)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", errors);
    end
    $finish;
  end

endmodule

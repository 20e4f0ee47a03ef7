module tb_tower_sums;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int Rows = Cfg.GridRows;
  localparam int Cols = Cfg.GridCols;
  localparam int HaloRows = Cfg.HaloRows;
  localparam int HaloCols = Cfg.HaloCols;
  localparam int CoreRows = Rows - 2 * HaloRows;
  localparam int CoreCols = Cols - 2 * HaloCols;
  localparam int EtBits = Cfg.EtBits;
  localparam int EtMax = (1 << EtBits) - 1;
  localparam int ThrMax = (1 << ThrBits) - 1;
  localparam int SumsDelay = TowerSumsOut - GridPresent;  // strobe to sums
  localparam int ConfigHold = LastConfigRead - GridPresent;  // strobe to last read of the bank
  localparam string DumpName = "sums.txt";

  // Coefficient codes
  localparam logic [CoefBits-1:0] CoefPlusOne = 16'h4000;
  localparam logic [CoefBits-1:0] CoefMinusOne = 16'hC000;
  localparam logic [CoefBits-1:0] CoefMinusTwo = 16'h8000;
  localparam logic [CoefBits-1:0] CoefHalf = 16'h2000;
  localparam logic [CoefBits-1:0] CoefMinusHalf = 16'hE000;
  localparam logic [CoefBits-1:0] CoefThreeHalves = 16'h6000;
  localparam logic [CoefBits-1:0] CoefMinusThreeHalves = 16'hA000;

  // DUT
  logic                                                     clk = 1'b0;
  logic                                                     rst_n;
  logic             [Rows-1:0][       Cols-1:0][EtBits-1:0] et_in;
  logic                                                     xing_valid_in;
  dtau_xing_t                                               xing_in;
  logic             [     1:0][    ThrBits-1:0]             thr_in;
  dtau_coef_t       [     1:0][MaxCoreRows-1:0]             coef_in;
  logic                                                     sums_valid;
  dtau_tower_sums_t                                         sums;

  always #5 clk = ~clk;

  dtau_tower_sums #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .et_i        (et_in),
      .xing_valid_i(xing_valid_in),
      .xing_i      (xing_in),
      .sum_thr_i   (thr_in),
      .coef_i      (coef_in),
      .sums_valid_o(sums_valid),
      .sums_o      (sums)
  );

  // BOOKKEEPING
  int cycle = 0;
  int crossings_started = 0;
  int sums_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  `include "unit_dump.svh"

  // CROSSING PLANS
  typedef enum int {
    KindZero,
    KindAllMax,
    KindRowCoefs,
    KindThreshold,
    KindTie,
    KindNearTie,
    KindRowTie,
    KindSparse,
    KindDense
  } kind_e;

  // New configuration: always (waits for a free bank), when the bank is free,
  // or never (the bank keeps what it holds)
  typedef enum int {
    ConfigNew,
    ConfigMaybe,
    ConfigKeep
  } setup_e;

  typedef struct {
    kind_e  kind;
    int     param;
    int     bank;
    setup_e setup;
    int     gap;
  } plan_t;

  plan_t plans[$];

  // Configuration of each bank and the last cycle a crossing may read it
  int bank_thr[2];
  logic [MaxCoreRows-1:0][CoefBits-1:0] bank_cos[2];
  logic [MaxCoreRows-1:0][CoefBits-1:0] bank_sin[2];
  int bank_busy_until[2] = '{-1, -1};

  // Grid and configuration being built
  int grid[Rows][Cols];
  int plan_thr;
  logic [MaxCoreRows-1:0][CoefBits-1:0] plan_cos;
  logic [MaxCoreRows-1:0][CoefBits-1:0] plan_sin;

  // Strobe cycles of crossings whose sums are due
  int due[$];
  int due_index[$];

  // GRIDS
  function automatic int random_et();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return EtMax;
      default: return $urandom_range(EtMax);
    endcase
  endfunction

  function automatic logic [CoefBits-1:0] random_coef();
    case ($urandom_range(
        9
    ))
      0: return CoefPlusOne;
      1: return CoefMinusOne;
      2: return CoefMinusTwo;
      3: return '0;
      4: return 16'h7FFF;
      5: return 16'h0001;
      6: return 16'hFFFF;
      default: return CoefBits'($urandom);
    endcase
  endfunction

  // The halo is filled with noise, which no sum may see.
  function automatic bit in_core(int row, int col);
    return row >= HaloRows && row < HaloRows + CoreRows && col >= HaloCols
        && col < HaloCols + CoreCols;
  endfunction

  function automatic void clear_grid(int core_value);
    foreach (grid[row, col])
    grid[row][col] = in_core(row, col) ? core_value : $urandom_range(EtMax);
  endfunction

  function automatic void set_core(int row, int col, int value);
    grid[HaloRows+row][HaloCols+col] = value;
  endfunction

  function automatic void random_config();
    plan_thr = ($urandom_range(3) == 0) ? $urandom_range(ThrMax) : $urandom_range(EtMax);
    for (int row = 0; row < MaxCoreRows; row++) begin
      plan_cos[row] = random_coef();
      plan_sin[row] = random_coef();
    end
  endfunction

  function automatic void build(plan_t plan);
    random_config();
    case (plan.kind)
      // Halo at its maximum around an empty core
      KindZero: begin
        clear_grid(0);
        foreach (grid[row, col]) if (!in_core(row, col)) grid[row][col] = EtMax;
      end

      // Every core tower at its maximum, one coefficient code on every row:
      // param 0 +1.0 and -1.0, 1 -2.0 and 0, 2 0 and -2.0
      KindAllMax: begin
        clear_grid(EtMax);
        plan_thr = (plan.param == 0) ? 0 : $urandom_range(EtMax - 1);
        for (int row = 0; row < MaxCoreRows; row++) begin
          case (plan.param)
            0: begin
              plan_cos[row] = CoefPlusOne;
              plan_sin[row] = CoefMinusOne;
            end
            1: begin
              plan_cos[row] = CoefMinusTwo;
              plan_sin[row] = '0;
            end
            default: begin
              plan_cos[row] = '0;
              plan_sin[row] = CoefMinusTwo;
            end
          endcase
        end
      end

      // Random towers with the four special codes spread over the rows, and
      // row param at its maximum or empty
      KindRowCoefs: begin
        logic [3:0][CoefBits-1:0] codes;
        codes = {CoefMinusTwo, 16'h0000, CoefMinusOne, CoefPlusOne};
        plan_thr = $urandom_range(EtMax / 2);
        clear_grid(0);
        foreach (grid[row, col]) if (in_core(row, col)) grid[row][col] = random_et();
        for (int col = 0; col < CoreCols; col++) begin
          set_core(plan.param % CoreRows, col, (plan.param < CoreRows) ? EtMax : 0);
        end
        for (int row = 0; row < MaxCoreRows; row++) begin
          plan_cos[row] = codes[(row+plan.param)%4];
          plan_sin[row] = codes[(row+plan.param+1)%4];
        end
      end

      // Towers below, at and one above the threshold
      KindThreshold: begin
        plan_thr = $urandom_range(EtMax - 1);
        if (plan.param == 1) plan_thr = 0;
        if (plan.param == 2) plan_thr = EtMax - 1;
        clear_grid(0);
        for (int row = 0; row < CoreRows; row++) begin
          for (int col = 0; col < CoreCols; col++) begin
            case ($urandom_range(
                3
            ))
              0: set_core(row, col, plan_thr);
              1: set_core(row, col, plan_thr + 1);
              2: set_core(row, col, (plan_thr > 0) ? plan_thr - 1 : 0);
              default: set_core(row, col, $urandom_range(EtMax));
            endcase
          end
        end
      end

      // One odd row sum on a coefficient of +-0.5 or +-1.5, so both sums end
      // on exactly half a unit, one of each sign
      KindTie: begin
        int row;
        int sum;
        row = $urandom_range(CoreRows - 1);
        plan_thr = 0;
        clear_grid(0);
        sum = 0;
        for (int col = 0; col < CoreCols; col++) begin
          set_core(row, col, $urandom_range(EtMax));
          sum += grid[HaloRows+row][HaloCols+col];
        end
        if (sum % 2 == 0) begin
          set_core(row, 0,
                   (grid[HaloRows+row][HaloCols] == 0) ? 1 : grid[HaloRows+row][HaloCols] - 1);
        end
        for (int other = 0; other < MaxCoreRows; other++) begin
          plan_cos[other] = random_coef();
          plan_sin[other] = random_coef();
        end
        case (plan.param % 2)
          0: begin
            plan_cos[row] = CoefHalf;
            plan_sin[row] = CoefMinusHalf;
          end
          default: begin
            plan_cos[row] = CoefMinusThreeHalves;
            plan_sin[row] = CoefThreeHalves;
          end
        endcase
      end

      // Row sum 1 on codes one step inside and outside half a unit
      KindNearTie: begin
        int row;
        row = $urandom_range(CoreRows - 1);
        plan_thr = 0;
        clear_grid(0);
        set_core(row, $urandom_range(CoreCols - 1), 1);
        plan_cos[row] = (plan.param % 2 == 0) ? 16'h1FFF : 16'h2001;
        plan_sin[row] = (plan.param % 2 == 0) ? 16'hE001 : 16'hDFFF;
      end

      // Two rows whose products cancel to a tie: 1 x 1.0 + 3 x -0.5 = -0.5,
      // and the mirror for the sine
      KindRowTie: begin
        plan_thr = 0;
        clear_grid(0);
        set_core(0, 0, 1);
        set_core(CoreRows - 1, CoreCols - 1, 3);
        plan_cos[0] = CoefPlusOne;
        plan_sin[0] = CoefMinusOne;
        plan_cos[CoreRows-1] = CoefMinusHalf;
        plan_sin[CoreRows-1] = CoefHalf;
      end

      KindSparse: begin
        clear_grid(0);
        repeat ($urandom_range(
            CoreRows * CoreCols / 2
        )) begin
          set_core($urandom_range(CoreRows - 1), $urandom_range(CoreCols - 1), random_et());
        end
      end

      default: begin
        clear_grid(0);
        foreach (grid[row, col]) grid[row][col] = random_et();
      end
    endcase
  endfunction

  // DRIVERS
  // A bank that no crossing may read takes new values in every cycle.
  task automatic drive_config();
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < MaxCoreRows; row++) begin
        if (cycle <= bank_busy_until[bank] && row < CoreRows) begin
          coef_in[bank][row].cos = bank_cos[bank][row];
          coef_in[bank][row].sin = bank_sin[bank][row];
        end else begin
          coef_in[bank][row] = $urandom;
        end
      end
      thr_in[bank] = (cycle <= bank_busy_until[bank]) ? ThrBits'(bank_thr[bank]) : ThrBits'($urandom);
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      xing_valid_in = 1'b0;
      xing_in = dtau_xing_t'({$urandom, $urandom, $urandom, $urandom});
      foreach (et_in[row, col]) et_in[row][col] = EtBits'($urandom);
      drive_config();
    end
  endtask

  task automatic drive(plan_t plan);
    dtau_xing_t info;
    int bank;
    bit fresh;

    // A new configuration goes to a bank that no crossing in flight reads.
    bank = plan.bank;
    if (plan.setup == ConfigNew) begin
      while (cycle + 1 <= bank_busy_until[bank] && cycle + 1 <= bank_busy_until[1-bank]) idle(1);
      if (cycle + 1 <= bank_busy_until[bank]) bank = 1 - bank;
    end
    fresh = (plan.setup != ConfigKeep) && (cycle + 1 > bank_busy_until[bank]);
    if (plan.setup == ConfigKeep && bank_busy_until[bank] < 0) fresh = 1'b1;

    build(plan);
    if (fresh) begin
      bank_thr[bank] = plan_thr;
      bank_cos[bank] = plan_cos;
      bank_sin[bank] = plan_sin;
    end

    info = dtau_xing_t'({$urandom, $urandom, $urandom, $urandom});
    info.tag.bank = 1'(bank);

    $fdisplay(dump, "X %0d %s %0d %0d %0d %0d", crossings_started, plan.kind.name(), plan.param,
              bank, fresh, bank_thr[bank]);
    for (int row = 0; row < CoreRows; row++) begin
      $fdisplay(dump, "K %0d %0d %0d", row, bank_cos[bank][row], bank_sin[bank][row]);
    end
    for (int row = 0; row < Rows; row++) dump_row("E", row, grid[row]);

    for (int step = 0; step < CyclesPerBx + plan.gap; step++) begin
      @(negedge clk);
      if (step == 0) begin
        bank_busy_until[bank] = cycle + ConfigHold;
        due.push_back(cycle + SumsDelay);
        due_index.push_back(crossings_started);
      end
      xing_valid_in = (step == 0);
      xing_in = (step == 0) ? info : dtau_xing_t'({$urandom, $urandom, $urandom, $urandom});
      foreach (et_in[row, col]) begin
        et_in[row][col] = (step < CyclesPerBx) ? EtBits'(grid[row][col]) : EtBits'($urandom);
      end
      drive_config();
    end
    crossings_started++;
  endtask

  // MONITOR
  function automatic int signed_value(logic [SumVecBits-1:0] value);
    return int'({{(32 - SumVecBits) {value[SumVecBits-1]}}, value});
  endfunction

  // The sums of a crossing strobed in cycle S are due with the strobe in
  // cycle S + SumsDelay and must hold for the rest of that crossing period.
  dtau_tower_sums_t shown;
  int shown_until = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (due.size() != 0 && due[0] == cycle) begin
        int index;
        void'(due.pop_front());
        index = due_index.pop_front();
        if (sums_valid !== 1'b1) fail($sformatf("crossing %0d: no strobe at its cycle", index));
        if ($isunknown(sums)) fail($sformatf("crossing %0d: unknown sums", index));
        $fdisplay(dump, "S %0d %0d %0d %0d", index, sums.et, signed_value(sums.ex), signed_value(
                  sums.ey));
        sums_seen++;
        shown = sums;
        shown_until = cycle + CyclesPerBx - 1;
      end else begin
        if (sums_valid !== 1'b0) fail("strobe out of its cycle");
        if (cycle <= shown_until && sums !== shown)
          fail("sums changed inside their crossing period");
      end
    end
  end

  // SEQUENCE
  task automatic add(kind_e kind, int param = 0, int bank = 0, setup_e setup = ConfigNew,
                     int gap = 0);
    plan_t plan;
    plan.kind  = kind;
    plan.param = param;
    plan.bank  = bank;
    plan.setup = setup;
    plan.gap   = gap;
    plans.push_back(plan);
  endtask

  task automatic run_plans();
    while (plans.size() != 0) drive(plans.pop_front());
    idle(SumsDelay + CyclesPerBx);
  endtask

  initial begin
    open_dump(DumpName);
    rst_n = 1'b0;
    xing_valid_in = 1'b0;
    xing_in = '0;
    et_in = '0;
    thr_in = '0;
    coef_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Directed crossings, each with a configuration of its own
    for (int param = 0; param < 3; param++) add(KindAllMax, param, param % 2);
    add(KindZero, 0, 0);
    add(KindZero, 0, 1);
    for (int param = 0; param < 2 * CoreRows; param++) add(KindRowCoefs, param, param % 2);
    for (int param = 0; param < 8; param++) add(KindThreshold, param % 4, param % 2);
    for (int param = 0; param < 8; param++) add(KindTie, param, param % 2);
    for (int param = 0; param < 4; param++) add(KindNearTie, param, param % 2);
    add(KindRowTie, 0, 0);
    add(KindRowTie, 0, 1);
    run_plans();

    // Back to back, both banks in runs, with new values whenever a bank is
    // free and the same values otherwise
    for (int trial = 0; trial < 120; trial++) begin
      int bank;
      bank = (trial / 5) % 2;
      if ($urandom_range(5) == 0) bank = 1 - bank;
      add((trial % 3 == 0) ? KindDense : KindSparse, 0, bank, ($urandom_range(1
          ) == 0) ? ConfigMaybe : ConfigKeep);
    end
    run_plans();

    // Alternating banks back to back, then with gaps
    for (int trial = 0; trial < 40; trial++) begin
      add((trial % 2 == 0) ? KindDense : KindThreshold, 0, trial % 2, ConfigKeep);
    end
    for (int trial = 0; trial < 40; trial++) begin
      add(KindDense, 0, $urandom_range(1), ConfigMaybe, ($urandom_range(2) == 0) ? $urandom_range(30
          ) : 0);
    end
    run_plans();

    $display("tower_sums: %0d crossings, %0d sums seen", crossings_started, sums_seen);
    if (sums_seen != crossings_started || due.size() != 0) fail("sums missing");
    end_test("tower_sums");
  end

endmodule

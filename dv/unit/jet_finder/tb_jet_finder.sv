module tb_jet_finder;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int Rows = Cfg.GridRows;
  localparam int Cols = Cfg.GridCols;
  localparam int HaloRows = Cfg.HaloRows;
  localparam int HaloCols = Cfg.HaloCols;
  localparam int CoreRows = Rows - 2 * HaloRows;
  localparam int CoreCols = Cols - 2 * HaloCols;
  localparam int Half = Cfg.JetHalf;
  localparam int GroupCols = Half + 1;
  localparam int Slots = jet_slots(Cfg);
  localparam int EtBits = Cfg.EtBits;
  localparam int EtMax = (1 << EtBits) - 1;
  localparam int Bins = Cols / 2;
  localparam int FirstRow = JetRowOut - GridPresent;  // cycles from the grid to row 0
  localparam int Ring = 4;  // crossings in flight at most
  localparam string DumpName = "jets.txt";

  // Towers of one input link share their validity
  localparam int ValidCols = (Cfg.NumLinks < Cols) ? Cols / Cfg.NumLinks : 1;

  // DUT
  logic                                       clk = 1'b0;
  logic                                       rst_n;
  logic       [ Rows-1:0][Cols-1:0][EtBits-1:0] raw_in;
  logic       [ Rows-1:0][Cols-1:0][EtBits-1:0] et_in;
  logic       [ Rows-1:0][Cols-1:0]             valid_in;
  logic                                       xing_valid_in;
  dtau_xing_t                                 xing_in;
  logic       [      1:0][ThrBits-1:0]        thr_in;
  logic                                       row_valid;
  logic       [      2:0]                     row_index;
  dtau_jet_t  [Slots-1:0]                     jets;
  dtau_xing_t                                 xing_out;

  always #5 clk = ~clk;

  dtau_jet_finder #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .raw_et_i    (raw_in),
      .et_i        (et_in),
      .valid_i     (valid_in),
      .xing_valid_i(xing_valid_in),
      .xing_i      (xing_in),
      .jet_thr_i   (thr_in),
      .row_valid_o (row_valid),
      .row_index_o (row_index),
      .jets_o      (jets),
      .xing_o      (xing_out)
  );

  // BOOKKEEPING
  int cycle = 0;
  int rows_seen = 0;
  int jets_seen = 0;
  int crossings_started = 0;
  int crossings_aborted = 0;

  `include "unit_dump.svh"

  // CROSSING PLANS
  typedef enum int {
    KindSparse,
    KindDense,
    KindIsolated,
    KindPlateau,
    KindRowPair,
    KindColPair,
    KindHaloWins,
    KindGroupEdge,
    KindFullPattern,
    KindAllMax,
    KindNearMax,
    KindFindingI,
    KindThreshold
  } kind_e;

  typedef struct {
    kind_e kind;
    int    param;
    int    gap;          // idle cycles after the crossing
    int    reset_after;  // cycles from the crossing to a reset, or -1
  } plan_t;

  plan_t plans[$];

  // Grids of the crossings in flight, by ring slot
  int ring_raw[Ring][Rows][Cols];
  int ring_et[Ring][Rows][Cols];
  bit ring_valid[Ring][Rows][Cols];
  int ring_start[Ring];
  int ring_index[Ring];
  int ring_thr[Ring];
  bit ring_live[Ring];
  dtau_xing_t ring_xing[Ring];

  // Grid being built
  int grid_raw[Rows][Cols];
  int grid_et[Rows][Cols];
  bit grid_valid[Rows][Cols];
  int grid_thr;

  function automatic void clear_grid();
    foreach (grid_raw[row, col]) begin
      grid_raw[row][col] = 0;
      grid_et[row][col] = 0;
      grid_valid[row][col] = 1'b1;
    end
  endfunction

  function automatic void put(int row, int col, int value);
    grid_raw[row][col] = value;
  endfunction

  function automatic int core_row(int phi);
    return HaloRows + phi;
  endfunction

  function automatic int core_col(int eta);
    return HaloCols + eta;
  endfunction

  // |ieta| bin of a grid column, from the tower mapping of the specification
  function automatic int ieta_bin(int col);
    int ieta;
    ieta = (col < Cols / 2) ? col - Cols / 2 : col - Cols / 2 + 1;
    return (ieta < 0 ? -ieta : ieta) - 1;
  endfunction

  function automatic int seed_value();
    return $urandom_range(EtMax, (grid_thr < EtMax) ? grid_thr + 1 : EtMax);
  endfunction

  // Random towers, some links invalid, E below U by a pile-up value per bin
  // in builds that subtract
  function automatic void random_grid(int percent_filled, int invalid_percent);
    int pileup[Bins];
    foreach (pileup[bin]) pileup[bin] = ($urandom_range(2) == 0) ? 0 : $urandom_range(EtMax / 3);
    for (int first = 0; first < Cols; first += ValidCols) begin
      bit link_valid;
      link_valid = $urandom_range(99) >= invalid_percent;
      for (int col = first; col < first + ValidCols; col++) begin
        for (int row = 0; row < Rows; row++) grid_valid[row][col] = link_valid;
      end
    end
    foreach (grid_raw[row, col]) begin
      // Saturated towers are kept rare in dense grids, where they would
      // leave almost no tower the first of its window.
      if ($urandom_range(99) < percent_filled) begin
        case ($urandom_range((percent_filled > 50) ? 15 : 3))
          0: grid_raw[row][col] = EtMax;
          1: grid_raw[row][col] = $urandom_range(3);
          default: grid_raw[row][col] = $urandom_range(EtMax);
        endcase
      end
      if (Cfg.HasPileup) begin
        grid_et[row][col] = grid_raw[row][col] - pileup[ieta_bin(col)];
        if (grid_et[row][col] < 0) grid_et[row][col] = 0;
      end
    end
  endfunction

  function automatic void build_grid(plan_t plan);
    int phi;
    int eta;
    int value;
    bit keep_et;
    clear_grid();
    keep_et = 1'b0;
    grid_thr = ($urandom_range(2) == 0) ? $urandom_range(EtMax / 2) : 0;
    phi = $urandom_range(CoreRows - 1);
    eta = $urandom_range(CoreCols - 1);
    case (plan.kind)
      KindSparse: begin
        grid_thr = $urandom_range(3) == 0 ? $urandom_range((1 << ThrBits) - 1) : $urandom_range(8);
        random_grid(8, (plan.param != 0) ? 20 : 0);
        keep_et = Cfg.HasPileup;
      end
      KindDense: begin
        grid_thr = $urandom_range(3) == 0 ? $urandom_range(EtMax) : $urandom_range(8);
        random_grid(90, (plan.param != 0) ? 20 : 0);
        keep_et = Cfg.HasPileup;
      end
      KindIsolated: put(core_row(phi), core_col(eta), seed_value());
      KindPlateau: begin
        // Fills a square of JetHalf + 1 towers, which fits one window
        value = seed_value();
        phi = $urandom_range(CoreRows - 1 - Half);
        eta = $urandom_range(CoreCols - 1 - Half);
        for (int row = 0; row <= Half; row++) begin
          for (int col = 0; col <= Half; col++) put(core_row(phi) + row, core_col(eta) + col, value);
        end
      end
      KindRowPair: begin
        // Two towers plan.param rows apart in one column, sometimes equal
        phi = $urandom_range(CoreRows - 1 - plan.param);
        value = seed_value();
        put(core_row(phi), core_col(eta), value);
        put(core_row(phi) + plan.param, core_col(eta), $urandom_range(1) ? value : seed_value());
      end
      KindColPair: begin
        eta = $urandom_range(CoreCols - 1 - plan.param);
        value = seed_value();
        put(core_row(phi), core_col(eta), value);
        put(core_row(phi), core_col(eta) + plan.param, $urandom_range(1) ? value : seed_value());
      end
      KindHaloWins: begin
        // A core tower on the edge of the core and a greater or equal tower
        // in the halo inside its window
        int row;
        int col;
        int halo_row;
        int halo_col;
        value = (grid_thr < EtMax - 1) ? $urandom_range(EtMax - 1, grid_thr + 1) : EtMax - 1;
        row = core_row(phi);
        col = core_col(eta);
        halo_row = row;
        halo_col = col;
        case (plan.param)
          0: begin
            row = HaloRows;
            halo_row = HaloRows - $urandom_range(Half, 1);
          end
          1: begin
            row = Rows - HaloRows - 1;
            halo_row = row + $urandom_range(Half, 1);
          end
          2: begin
            col = HaloCols;
            halo_col = HaloCols - $urandom_range(Half, 1);
          end
          default: begin
            col = Cols - HaloCols - 1;
            halo_col = col + $urandom_range(Half, 1);
          end
        endcase
        halo_row = (plan.param >= 2) ? row + $urandom_range(2 * Half) - Half : halo_row;
        halo_col = (plan.param < 2) ? col + $urandom_range(2 * Half) - Half : halo_col;
        if (halo_col < 0) halo_col = 0;
        if (halo_col >= Cols) halo_col = Cols - 1;
        if (halo_row < 0) halo_row = 0;
        if (halo_row >= Rows) halo_row = Rows - 1;
        put(row, col, value);
        put(halo_row, halo_col, value + $urandom_range(1));
      end
      KindGroupEdge: begin
        // Seeds on the last column of a group and the first of the next, on
        // rows further apart than the window, or twice on the last core column
        int last_eta;
        last_eta = GroupCols * (plan.param + 1) - 1;
        if (last_eta + 1 < CoreCols) begin
          put(core_row(0), core_col(last_eta), seed_value());
          put(core_row(Half + 1), core_col(last_eta + 1), seed_value());
        end else begin
          put(core_row(0), core_col(CoreCols - 1), seed_value());
          put(core_row(Half + 1), core_col(CoreCols - 1), seed_value());
        end
      end
      KindFullPattern: begin
        for (int row = 0; row < CoreRows; row += GroupCols) begin
          for (int col = 0; col < CoreCols; col += GroupCols) begin
            put(core_row(row), core_col(col), (plan.param != 0) ? EtMax : seed_value());
          end
        end
      end
      KindAllMax: begin
        foreach (grid_raw[row, col]) put(row, col, EtMax);
      end
      KindNearMax: begin
        foreach (grid_raw[row, col]) put(row, col, EtMax - 1);
        put(core_row(phi), core_col(eta), EtMax);
        grid_thr = EtMax - 2;
      end
      KindFindingI: begin
        // ET 5 on every other group start of one row (core columns 0, 2
        // and 4 in the reduced build)
        grid_thr = 0;
        for (int col = 0; col < CoreCols; col += GroupCols) put(core_row(phi), core_col(col), 5);
      end
      default: begin
        // A tower at the threshold and one just above, far apart
        grid_thr = $urandom_range(EtMax - 1);
        put(core_row(0), core_col(0), grid_thr + plan.param);
        put(core_row(CoreRows - 1), core_col(CoreCols - 1), grid_thr + 1 - plan.param);
      end
    endcase
    if (!keep_et) begin
      foreach (grid_raw[row, col]) grid_et[row][col] = grid_raw[row][col];
    end
    // Invalid towers leave the pile-up stage as 0
    foreach (grid_raw[row, col]) begin
      if (!grid_valid[row][col]) begin
        grid_raw[row][col] = 0;
        grid_et[row][col]  = 0;
      end
    end
  endfunction

  // DRIVER
  int drive_slot = -1;
  int drive_left = 0;
  int gap_left = 0;
  int reset_at = -1;
  int reset_left = 0;
  int next_slot = 0;
  bit driving = 1'b0;

  task automatic start_crossing(plan_t plan);
    int slot;
    bit bank;
    slot = next_slot;
    next_slot = (next_slot + 1) % Ring;
    if (ring_live[slot]) fail("crossing ring overrun in the testbench");
    build_grid(plan);
    bank = 1'($urandom);
    ring_raw[slot] = grid_raw;
    ring_et[slot] = grid_et;
    ring_valid[slot] = grid_valid;
    ring_start[slot] = cycle;
    ring_index[slot] = crossings_started;
    ring_live[slot] = 1'b1;
    ring_xing[slot] = dtau_xing_t'({$urandom, $urandom, $urandom, $urandom});
    ring_xing[slot].tag.bank = bank;
    ring_thr[slot] = grid_thr;
    $fdisplay(dump, "X %0d %s %0d %0d", crossings_started, plan.kind.name(), plan.param, grid_thr);
    for (int row = 0; row < Rows; row++) begin
      string valid_line;
      valid_line = $sformatf("V %0d ", row);
      for (int col = 0; col < Cols; col++) begin
        valid_line = {valid_line, grid_valid[row][col] ? "1" : "0"};
      end
      dump_row("U", row, grid_raw[row]);
      dump_row("E", row, grid_et[row]);
      $fdisplay(dump, "%s", valid_line);
    end
    crossings_started++;
    drive_slot = slot;
    drive_left = CyclesPerBx;
    gap_left = plan.gap;
    if (plan.reset_after >= 0) reset_at = cycle + plan.reset_after;
  endtask

  function automatic void abort_all();
    foreach (ring_live[slot]) begin
      if (ring_live[slot]) begin
        $fdisplay(dump, "A %0d", ring_index[slot]);
        crossings_aborted++;
        ring_live[slot] = 1'b0;
      end
    end
    drive_left = 0;
    gap_left = 0;
  endfunction

  always @(negedge clk) begin
    cycle++;
    check_outputs();

    // Reset in the middle of a crossing
    if (reset_at >= 0 && cycle == reset_at) begin
      rst_n = 1'b0;
      reset_left = 3;
      reset_at = -1;
      abort_all();
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end

    if (rst_n && reset_left == 0 && drive_left == 0 && gap_left == 0 && plans.size() > 0) begin
      start_crossing(plans.pop_front());
    end else if (drive_left == 0 && gap_left > 0) begin
      gap_left--;
    end

    xing_valid_in = 1'b0;
    if (drive_left > 0) begin
      xing_valid_in = (drive_left == CyclesPerBx);
      xing_in = xing_valid_in ? ring_xing[drive_slot] : dtau_xing_t'({$urandom, $urandom, $urandom});
      for (int row = 0; row < Rows; row++) begin
        for (int col = 0; col < Cols; col++) begin
          raw_in[row][col]   = EtBits'(ring_raw[drive_slot][row][col]);
          et_in[row][col]    = EtBits'(ring_et[drive_slot][row][col]);
          valid_in[row][col] = ring_valid[drive_slot][row][col];
        end
      end
      drive_left--;
    end else begin
      for (int row = 0; row < Rows; row++) begin
        raw_in[row] = {Cols{EtBits'($urandom)}};
        et_in[row] = {Cols{EtBits'($urandom)}};
        valid_in[row] = Cols'({$urandom, $urandom});
      end
      xing_in = dtau_xing_t'({$urandom, $urandom, $urandom});
    end
    // Thresholds count only in the cycle the crossing arrives, and only in
    // the bank of its tag.
    thr_in = {ThrBits'($urandom), ThrBits'($urandom)};
    if (xing_valid_in) thr_in[ring_xing[drive_slot].tag.bank] = ThrBits'(ring_thr[drive_slot]);
    driving = (drive_left > 0) || (gap_left > 0) || (plans.size() > 0) || (reset_left > 0);
  end

  // MONITOR
  // Row i of a crossing shown first in cycle G is expected in cycle
  // G + JetRowOut - GridPresent + i, with the crossing summary.
  task automatic check_outputs();
    int slot;
    int phi;
    if (!rst_n) return;
    slot = -1;
    phi  = 0;
    foreach (ring_live[index]) begin
      int age;
      age = cycle - ring_start[index];
      if (ring_live[index] && age >= FirstRow && age < FirstRow + CoreRows) begin
        slot = index;
        phi  = age - FirstRow;
      end
    end
    if (slot < 0) begin
      if (row_valid !== 1'b0) fail("row out of its cycles");
      foreach (jets[g]) if (jets[g] !== '0) fail($sformatf("slot %0d not empty between rows", g));
      return;
    end
    rows_seen++;
    if (row_valid !== 1'b1 || row_index !== 3'(phi)) begin
      fail($sformatf("crossing %0d: row valid %0d index %0d, expected row %0d", ring_index[slot],
                     row_valid, row_index, phi));
    end
    if (xing_out !== ring_xing[slot]) fail($sformatf("crossing %0d: summary differs", ring_index[slot]));
    $fdisplay(dump, "R %0d %0d", ring_index[slot], phi);
    foreach (jets[g]) begin
      if (jets[g].valid === 1'b1) begin
        jets_seen++;
        $fdisplay(dump, "J %0d %0d %0d %0d %0d %0d %0d", ring_index[slot], g, jets[g].phi, jets[g].eta,
                  jets[g].et, jets[g].ieta_bin, jets[g].q_window);
      end else if (jets[g] !== '0) begin
        fail($sformatf("crossing %0d row %0d: empty slot %0d not zero", ring_index[slot], phi, g));
      end
    end
    if (phi == CoreRows - 1) ring_live[slot] = 1'b0;
  endtask

  // SEQUENCE
  task automatic add(kind_e kind, int param = 0, int gap = 0, int reset_after = -1);
    plan_t plan;
    plan.kind = kind;
    plan.param = param;
    plan.gap = gap;
    plan.reset_after = reset_after;
    plans.push_back(plan);
  endtask

  task automatic drain();
    do @(negedge clk); while (driving);
    repeat (FirstRow + CoreRows + 2) @(negedge clk);
  endtask

  initial begin
    open_dump(DumpName);
    rst_n = 1'b0;
    xing_valid_in = 1'b0;
    xing_in = '0;
    raw_in = '0;
    et_in = '0;
    valid_in = '0;
    thr_in = '0;
    foreach (ring_live[slot]) ring_live[slot] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed grids, back to back
    for (int trial = 0; trial < 4; trial++) begin
      add(KindIsolated);
      add(KindPlateau);
      add(KindRowPair, Half);
      add(KindRowPair, Half + 1);
      add(KindColPair, Half);
      add(KindColPair, Half + 1);
      for (int side = 0; side < 4; side++) add(KindHaloWins, side);
      add(KindThreshold, 0);
      add(KindThreshold, 1);
    end
    for (int group = 0; group < Slots; group++) add(KindGroupEdge, group);
    add(KindFullPattern, 0);
    add(KindFullPattern, 1);
    add(KindAllMax);
    add(KindNearMax);
    add(KindNearMax);
    add(KindFindingI);
    add(KindFindingI);
    drain();

    // Random grids, back to back and with gaps
    for (int trial = 0; trial < 60; trial++) begin
      add(KindSparse, trial % 2, ($urandom_range(3) == 0) ? $urandom_range(12) : 0);
      add(KindDense, trial % 3 == 0, ($urandom_range(3) == 0) ? $urandom_range(12) : 0);
    end
    drain();

    // Reset while a crossing is shown and while its rows wait, then the
    // first crossing after each reset
    for (int trial = 0; trial < 6; trial++) begin
      add(KindDense, 0);
      add(KindFullPattern, 0, 0, 4 + trial * 4);
      add(KindSparse, 0);
      add(KindFullPattern, 0);
    end
    drain();

    $display("jet_finder: %0d crossings (%0d aborted by reset), %0d rows, %0d jets seen",
             crossings_started, crossings_aborted, rows_seen, jets_seen);
    if (rows_seen == 0 || jets_seen == 0) fail("no rows or no jets seen");
    end_test("jet_finder");
  end

endmodule

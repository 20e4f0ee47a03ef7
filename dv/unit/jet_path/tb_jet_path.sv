module tb_jet_path;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int NumOut = Cfg.NumOut;
  localparam int PairBits = $clog2(NumOut / 2);
  localparam int Slots = jet_slots(Cfg);
  localparam int CoreRows = core_rows(Cfg);
  localparam int CoreCols = core_cols(Cfg);
  localparam int GroupCols = Cfg.JetHalf + 1;
  localparam int MaxJets = jet_max(Cfg);
  localparam int LutWords = 1 << jet_addr_bits(Cfg);
  localparam int Bins = 1 << Cfg.IetaBinBits;
  localparam int FactorMax = (1 << CalFactorBits) - 1;
  localparam int RawEtMax = 41351;  // largest raw ET a seed allows
  localparam int SaturationWord = 14;  // compressed ETs 28 and 29
  localparam int Crossings = 300;
  localparam int WinWaitMax = 200;
  localparam int JetBits = $bits(dtau_jet_t);
  localparam string DumpName = "jet_path.txt";

  // DUT
  logic                                       clk = 1'b0;
  logic                                       rst_n;
  logic                                       active_bank;
  logic                                       row_valid;
  logic                      [           2:0] row_index;
  dtau_jet_t                 [     Slots-1:0] jets;
  dtau_xing_t                                 xing;
  dtau_win_req_t                              win_req;
  dtau_win_rsp_t                              win_rsp;
  dtau_link_t                                 link_tx       [2];
  dtau_link_t                                 link_next     [2];
  dtau_cand_pkg::dtau_lut_report_t            lut_report;
  dtau_drop_t                                 drop;
  logic                                       jet_valid;
  logic                      [  PairBits-1:0] jet_index;
  logic                      [ 1:0][    31:0] jet_word;
  logic                                       frame_start;
  dtau_xing_t                                 frame_xing;
  logic                      [           4:0] frame_overflow;
  dtau_cand_pkg::dtau_lut_events_t            jet_events;

  always #5 clk = ~clk;

  dtau_jet_path #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .active_bank_i  (active_bank),
      .row_valid_i    (row_valid),
      .row_index_i    (row_index),
      .jets_i         (jets),
      .xing_i         (xing),
      .win_req_i      (win_req),
      .win_rsp_o      (win_rsp),
      .tx_next_o      (link_next),
      .lut_report_o   (lut_report),
      .drop_o         (drop),
      .jet_valid_o    (jet_valid),
      .jet_index_o    (jet_index),
      .jet_word_o     (jet_word),
      .frame_start_o  (frame_start),
      .frame_xing_o   (frame_xing),
      .sort_overflow_o(frame_overflow),
      .jet_events_o   (jet_events)
  );

  // The framers hand out their next words, so the bench registers them as
  // the output stage does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < 2; link++) begin
        link_tx[link] <= '0;
      end
    end else begin
      for (int link = 0; link < 2; link++) begin
        link_tx[link] <= link_next[link];
      end
    end
  end

  // BOOKKEEPING
  int cycle = 0;
  int driven = 0;
  int frames_seen[2] = '{0, 0};
  int drops_seen = 0;
  dtau_cand_pkg::dtau_lut_events_t events_seen = '0;
  logic [JetWordBits-1:0] lut_ref[2][LutWords];

  `include "unit_dump.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (row_valid && row_index == '0) $fdisplay(dump, "R %0d", cycle);
      for (int link = 0; link < 2; link++) begin
        if ($isunknown({link_tx[link].valid, link_tx[link].sof}))
          fail($sformatf("link %0d valid or sof unknown", link));
        if (link_tx[link].valid) begin
          if ($isunknown(link_tx[link].data)) fail($sformatf("link %0d data unknown", link));
          $fdisplay(dump, "O %0d %0d %0d %08h", cycle, link, link_tx[link].sof,
                    link_tx[link].data);
          if (link_tx[link].sof) frames_seen[link]++;
        end
      end
      if (jet_valid) begin
        if ($isunknown({jet_index, jet_word})) fail("jet words to the sums unknown");
        $fdisplay(dump, "W %0d %0d %08h %08h", cycle, jet_index, jet_word[0], jet_word[1]);
      end
      if (frame_start) begin
        if ($isunknown({frame_xing, frame_overflow})) fail("crossing info to the sums unknown");
        $fdisplay(dump, "F %0d %0d %0d %0d %0d %h %0d %0d %0d", cycle, frame_xing.tag.bx,
                  frame_xing.tag.bank, frame_xing.tag.lut_ready, frame_xing.seeds,
                  frame_xing.link_valid, frame_xing.pu_sec, frame_xing.pu_ded, frame_overflow);
      end
      if ($isunknown(jet_events)) fail("jet LUT events unknown");
      if (jet_events != events_seen) begin
        $fdisplay(dump, "E %0d %0d %0d", cycle, jet_events.cal_sec, jet_events.cal_ded);
      end
      events_seen <= jet_events;
      if (drop.valid) begin
        $fdisplay(dump, "D %0d %0d %0d", cycle, drop.presort, drop.sort);
        drops_seen++;
      end
    end
  end

  // LUT WINDOW
  task automatic win_write(int addr, logic [JetWordBits-1:0] data);
    int waited = 0;
    @(negedge clk);
    win_req = '{valid: 1'b1, write: 1'b1, active: 1'b0, addr: 16'(addr), wdata: 32'(data)};
    do begin
      @(posedge clk);
      waited++;
    end while (!win_rsp.done && waited < WinWaitMax);
    if (!win_rsp.done) fail($sformatf("window write %0d not done", addr));
    if (win_rsp.error) fail($sformatf("window write %0d refused", addr));
    @(negedge clk);
    win_req = '0;
    lut_ref[!active_bank][addr] = data;
  endtask

  function automatic logic [CalFactorBits-1:0] random_factor();
    case ($urandom_range(7))
      0: return '0;
      1: return CalFactorBits'(FactorMax);
      2: return CalFactorBits'(CalDefault);
      default: return CalFactorBits'($urandom_range(FactorMax));
    endcase
  endfunction

  // Word 14 of every bin holds factor 1023 for k = 28 (raw ET 2000 to
  // 2399) and factor 0 for k = 29, so both saturation and a zero product
  // are reachable from the directed crossings.
  task automatic load_bank();
    for (int addr = 0; addr < LutWords; addr++) begin
      if (addr % 16 == SaturationWord) win_write(addr, {CalFactorBits'(0), CalFactorBits'(FactorMax)});
      else win_write(addr, {random_factor(), random_factor()});
    end
  endtask

  // CROSSING PLANS
  typedef enum int {
    KindEmpty,
    KindFullRow,
    KindMost,
    KindTies,
    KindSteps,
    KindSaturation,
    KindRandom
  } kind_e;

  typedef struct {
    bit [JetEtBits-1:0] et;
    bit valid;
    bit [4:0] eta;
    bit [3:0] bin;
    bit q_window;
  } plan_jet_t;

  plan_jet_t plan[CoreRows][Slots];

  function automatic int step_et();
    int step = JetCompTable[$urandom_range(JetCompSteps - 1)];
    return step + $urandom_range(2) - 1;
  endfunction

  function automatic int random_et();
    case ($urandom_range(3))
      0: return $urandom_range(99);
      1: return $urandom_range(4000);
      2: return $urandom_range(8191);
      default: return $urandom_range(RawEtMax);
    endcase
  endfunction

  function automatic void place(int row, int slot, int et);
    int last = (slot + 1) * GroupCols - 1;
    if (last > CoreCols - 1) last = CoreCols - 1;
    plan[row][slot].valid = 1'b1;
    plan[row][slot].et = JetEtBits'(et);
    plan[row][slot].eta = 5'($urandom_range(last, slot * GroupCols));
    plan[row][slot].bin = 4'($urandom_range(Bins - 1));
    plan[row][slot].q_window = ($urandom_range(3) == 0);
  endfunction

  function automatic void place_random(int count, int kind);
    int placed = 0;
    while (placed < count) begin
      int row = $urandom_range(CoreRows - 1);
      int slot = $urandom_range(Slots - 1);
      if (plan[row][slot].valid) continue;
      case (kind)
        KindSteps: place(row, slot, step_et());
        KindSaturation: place(row, slot, 2049 + placed % 3);
        default: place(row, slot, random_et());
      endcase
      placed++;
    end
  endfunction

  function automatic void make_plan(kind_e kind);
    int et;
    foreach (plan[row, slot]) plan[row][slot] = '{default: '0};
    case (kind)
      KindFullRow: begin
        int row = $urandom_range(CoreRows - 1);
        for (int slot = 0; slot < Slots; slot++) place(row, slot, random_et());
      end
      KindMost: place_random(MaxJets - $urandom_range(1), KindRandom);
      KindTies: begin
        et = random_et();
        place_random($urandom_range(MaxJets, 2), KindRandom);
        foreach (plan[row, slot]) if (plan[row][slot].valid && $urandom_range(3) != 0) plan[row][slot].et = JetEtBits'(et);
      end
      KindSteps: place_random($urandom_range(MaxJets, 1), KindSteps);
      KindSaturation: begin
        place_random(3, KindSaturation);
        place_random(2, KindRandom);
        foreach (plan[row, slot]) begin
          if (plan[row][slot].valid && plan[row][slot].et > 2051) begin
            plan[row][slot].et = JetEtBits'($urandom_range(1) ? 2000 : (2399 + $urandom_range(1)));
          end
        end
      end
      KindRandom: place_random($urandom_range(MaxJets), KindRandom);
      default: ;
    endcase
  endfunction

  function automatic dtau_xing_t random_xing();
    dtau_xing_t info;
    info = '0;
    info.tag.bx = BxBits'($urandom);
    info.tag.orbit = OrbitBits'($urandom);
    info.tag.bank = 1'($urandom);
    info.ntt = NttBits'($urandom);
    info.ntt_comp = CompNttBits'($urandom);
    info.seeds = SeedCountBits'($urandom);
    info.presort_overflow = SeedCountBits'($urandom);
    info.unmerged = SeedCountBits'($urandom);
    info.tag.bc0 = (info.tag.bx == '0);
    if ($urandom_range(9) == 0) begin
      info.tag.bx  = '0;
      info.tag.bc0 = 1'b1;
    end
    info.tag.lut_ready = ($urandom_range(7) != 0);
    info.pu_sec = ($urandom_range(5) == 0);
    info.pu_ded = ($urandom_range(5) == 0);
    info.link_valid = '0;
    for (int link = 0; link < Cfg.NumLinks; link++) info.link_valid[link] = ($urandom_range(15) != 0);
    return info;
  endfunction

  // The slot of a crossing is ten cycles, of which the first CoreRows
  // carry its rows.
  task automatic drive_crossing(kind_e kind);
    dtau_xing_t info = random_xing();
    make_plan(kind);
    $fdisplay(dump, "X %0d %0d %0d %0d %0d %h %0d %0d", kind, info.tag.bx, info.tag.bc0,
              info.tag.bank, info.tag.lut_ready, info.link_valid, info.pu_sec, info.pu_ded);
    for (int row = 0; row < CoreRows; row++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (plan[row][slot].valid) begin
          $fdisplay(dump, "J %0d %0d %0d %0d %0d", plan[row][slot].et, row, plan[row][slot].eta,
                    plan[row][slot].bin, plan[row][slot].q_window);
        end
      end
    end
    driven++;

    for (int phase = 0; phase < CyclesPerBx; phase++) begin
      @(negedge clk);
      row_valid = (phase < CoreRows);
      row_index = 3'(phase);
      xing = info;
      jets = '0;
      if (phase < CoreRows) begin
        for (int slot = 0; slot < Slots; slot++) begin
          jets[slot] = '0;
          if ($urandom_range(3) == 0) jets[slot] = dtau_jet_t'(JetBits'({$urandom, $urandom}));  // noise under valid 0
          jets[slot].valid = plan[phase][slot].valid;
          if (plan[phase][slot].valid) begin
            jets[slot].et = plan[phase][slot].et;
            jets[slot].comp = dtau_cand_pkg::compress_jet_et(plan[phase][slot].et);
            jets[slot].eta = EtaIdxBits'(plan[phase][slot].eta);
            jets[slot].phi = PhiIdxBits'(phase);
            jets[slot].ieta_bin = plan[phase][slot].bin;
            jets[slot].q_window = plan[phase][slot].q_window;
          end
        end
      end
    end
  endtask

  task automatic idle_slot();
    repeat (CyclesPerBx) begin
      @(negedge clk);
      row_valid = 1'b0;
      row_index = '0;
      jets = '0;
    end
  endtask

  // MAIN
  initial begin
    open_dump(DumpName);

    rst_n = 1'b0;
    active_bank = 1'b0;
    row_valid = 1'b0;
    row_index = '0;
    jets = '0;
    xing = '0;
    win_req = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Init pass, then both banks
    fork
      wait (lut_report.init_done);
      repeat (20000) @(posedge clk);
    join_any
    disable fork;
    if (!lut_report.init_done) fail("LUT init pass did not finish");
    load_bank();
    @(negedge clk);
    active_bank = 1'b1;
    load_bank();
    for (int bank = 0; bank < 2; bank++) begin
      for (int addr = 0; addr < LutWords; addr++) $fdisplay(dump, "L %0d %0d %h", bank, addr, lut_ref[bank][addr]);
    end
    repeat (5) @(negedge clk);

    // Directed kinds, then random
    for (int kind = KindEmpty; kind <= KindRandom; kind++) begin
      repeat (4) drive_crossing(kind_e'(kind));
    end
    for (int index = 0; index < Crossings; index++) begin
      if ($urandom_range(9) == 0) idle_slot();
      drive_crossing(kind_e'($urandom_range(KindRandom)));
    end
    repeat (8) idle_slot();

    if (frames_seen[0] != driven || frames_seen[1] != driven)
      fail($sformatf("%0d crossings driven, frames seen %0d and %0d", driven, frames_seen[0],
                     frames_seen[1]));
    if (drops_seen != driven) fail($sformatf("%0d crossings driven, %0d drop reports", driven, drops_seen));
    $display("tb_jet_path: %0d crossings driven", driven);
    end_test("jet_path");
  end

endmodule

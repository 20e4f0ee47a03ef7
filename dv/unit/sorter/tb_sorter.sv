module tb_sorter;

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned Keep = Cfg.RowKeep;
  localparam int unsigned NumOut = Cfg.NumOut;
  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned CoreCols = core_cols(Cfg);
  localparam int unsigned NumCand = num_cand(Cfg);
  localparam int unsigned SortLatency = 10;  // row 0 in to sorted out
  localparam int unsigned JetSlots = jet_slots(Cfg);
  localparam int unsigned JetCand = CoreRows * JetSlots;
  // The overflow output has five bits, so no more jets than NumOut + 31
  localparam int unsigned JetDrawMax = (JetCand < NumOut + 31) ? JetCand : NumOut + 31;

  typedef struct {
    dtau_cand_t [NumOut-1:0]    sorted;
    logic [4:0]                 overflow;
    dtau_eg_cand_t [NumOut-1:0] eg_sorted;
    logic [4:0]                 eg_overflow;
    logic                       eg_side;
    dtau_jet_t [NumOut-1:0]     jet_sorted;
    logic [4:0]                 jet_overflow;
    dtau_xing_t                 jet_xing;
    dtau_xing_t                 xing;
    logic                       cal_sec;
    logic                       cal_ded;
    int                         due;
  } expect_t;

  // DUT
  logic                       clk;
  logic                       rst_n;
  logic                       row_valid;
  logic          [       2:0] row_index;
  dtau_cand_t    [  Keep-1:0] cand;
  dtau_xing_t                 xing;
  logic                       cal_sec;
  logic                       cal_ded;
  logic                       sorted_valid;
  dtau_cand_t    [NumOut-1:0] sorted;
  logic          [       4:0] sort_overflow;
  dtau_xing_t                 sorted_xing;
  logic                       sorted_sec;
  logic                       sorted_ded;
  dtau_eg_cand_t [  Keep-1:0] eg_cand;
  logic                       eg_side;
  logic                       eg_sorted_valid;
  dtau_eg_cand_t [NumOut-1:0] eg_sorted;
  logic          [       4:0] eg_overflow;
  dtau_xing_t                 eg_xing;
  logic                       eg_sorted_side;
  dtau_jet_t     [JetSlots-1:0] jet_cand;
  dtau_xing_t                   jet_xing;
  logic                         jet_sorted_valid;
  dtau_jet_t     [  NumOut-1:0] jet_sorted;
  logic          [         4:0] jet_overflow;
  dtau_xing_t                   jet_sorted_xing;
  logic                         jet_sorted_side;

  dtau_sorter #(
      .Cfg   (Cfg),
      .cand_t(dtau_cand_t),
      .side_t(logic [1:0])
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .row_valid_i    (row_valid),
      .row_index_i    (row_index),
      .cand_i         (cand),
      .xing_i         (xing),
      .side_i         ({cal_sec, cal_ded}),
      .sorted_valid_o (sorted_valid),
      .sorted_o       (sorted),
      .sort_overflow_o(sort_overflow),
      .xing_o         (sorted_xing),
      .side_o         ({sorted_sec, sorted_ded})
  );

  // The e/gamma sorter sees the same rows with its own candidates.
  dtau_sorter #(
      .Cfg   (Cfg),
      .cand_t(dtau_eg_cand_t),
      .side_t(logic)
  ) u_eg_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .row_valid_i    (row_valid),
      .row_index_i    (row_index),
      .cand_i         (eg_cand),
      .xing_i         (xing),
      .side_i         (eg_side),
      .sorted_valid_o (eg_sorted_valid),
      .sorted_o       (eg_sorted),
      .sort_overflow_o(eg_overflow),
      .xing_o         (eg_xing),
      .side_o         (eg_sorted_side)
  );

  // The jet sorter takes rows of jet_slots(Cfg) jets in the same cycles.
  dtau_sorter #(
      .Cfg     (Cfg),
      .cand_t  (dtau_jet_t),
      .side_t  (logic),
      .RowSlots(JetSlots)
  ) u_jet_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .row_valid_i    (row_valid),
      .row_index_i    (row_index),
      .cand_i         (jet_cand),
      .xing_i         (jet_xing),
      .side_i         (1'b0),
      .sorted_valid_o (jet_sorted_valid),
      .sorted_o       (jet_sorted),
      .sort_overflow_o(jet_overflow),
      .xing_o         (jet_sorted_xing),
      .side_o         (jet_sorted_side)
  );

  // CLOCK AND CYCLE COUNT
  int cycle;
  int errors;
  int checked;
  int held_checked;
  int jets_checked;
  int jet_overflows;
  expect_t expected[$];
  expect_t held;
  bit listed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // REFERENCE
  function automatic bit outranks(dtau_cand_t a, dtau_cand_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.phi != b.phi) return a.phi < b.phi;
    return a.eta < b.eta;
  endfunction

  function automatic bit eg_outranks(dtau_eg_cand_t a, dtau_eg_cand_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.phi != b.phi) return a.phi < b.phi;
    return a.eta < b.eta;
  endfunction

  function automatic void eg_reference(input dtau_eg_cand_t slots[NumCand], inout expect_t result);
    dtau_eg_cand_t list[$];
    foreach (slots[slot]) begin
      if (slots[slot].valid) begin
        int place;
        place = 0;
        while (place < list.size() && eg_outranks(list[place], slots[slot])) place++;
        list.insert(place, slots[slot]);
      end
    end
    result.eg_sorted = '0;
    for (int rank = 0; rank < NumOut && rank < list.size(); rank++) begin
      result.eg_sorted[rank] = list[rank];
    end
    result.eg_overflow = (list.size() > NumOut) ? 5'(list.size() - NumOut) : 5'd0;
  endfunction

  function automatic bit jet_outranks(dtau_jet_t a, dtau_jet_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.phi != b.phi) return a.phi < b.phi;
    return a.eta < b.eta;
  endfunction

  function automatic void jet_reference(input dtau_jet_t slots[JetCand], inout expect_t result);
    dtau_jet_t list[$];
    foreach (slots[slot]) begin
      if (slots[slot].valid) begin
        int place;
        place = 0;
        while (place < list.size() && jet_outranks(list[place], slots[slot])) place++;
        list.insert(place, slots[slot]);
      end
    end
    result.jet_sorted = '0;
    for (int rank = 0; rank < NumOut && rank < list.size(); rank++) begin
      result.jet_sorted[rank] = list[rank];
    end
    result.jet_overflow = (list.size() > NumOut) ? 5'(list.size() - NumOut) : 5'd0;
  endfunction

  function automatic void reference(input dtau_cand_t slots[NumCand], output expect_t result);
    dtau_cand_t list[$];
    int kept;
    foreach (slots[slot]) begin
      if (slots[slot].valid) begin
        int place;
        place = 0;
        while (place < list.size() && outranks(list[place], slots[slot])) place++;
        list.insert(place, slots[slot]);
      end
    end
    kept = list.size();
    result.sorted = '0;
    for (int rank = 0; rank < NumOut && rank < kept; rank++) result.sorted[rank] = list[rank];
    result.overflow = (kept > NumOut) ? 5'(kept - NumOut) : 5'd0;
  endfunction

  // STIMULUS
  function automatic dtau_cand_t random_cand(int et_max);
    dtau_cand_t value;
    value          = '0;
    value.valid    = 1'b1;
    value.et       = CalEtBits'($urandom_range(et_max));
    value.ieta_bin = 4'($urandom);
    value.iso      = IsoBits'($urandom);
    value.q_lut    = 1'($urandom);
    value.q_merged = 1'($urandom);
    value.q_window = 1'($urandom);
    value.q_core   = 1'($urandom);
    return value;
  endfunction

  // An e/gamma candidate on the tower of a tau slot. Its ET is drawn afresh
  // half of the time, so the two lists rank differently.
  function automatic dtau_eg_cand_t eg_of(dtau_cand_t slot);
    dtau_eg_cand_t value;
    value       = dtau_eg_cand_t'({$urandom, $urandom});
    value.valid = slot.valid;
    value.eta   = slot.eta;
    value.phi   = slot.phi;
    value.et    = ($urandom_range(1) == 1) ? slot.et : RawEtBits'($urandom_range(4095));
    return value;
  endfunction

  // Places every slot on its own core tower, anywhere in the core.
  function automatic void place(ref dtau_cand_t slots[NumCand]);
    bit used[CoreRows][CoreCols];
    foreach (slots[slot]) begin
      int phi;
      int eta;
      do begin
        phi = $urandom_range(CoreRows - 1);
        eta = $urandom_range(CoreCols - 1);
      end while (used[phi][eta]);
      used[phi][eta]  = 1'b1;
      slots[slot].phi = PhiIdxBits'(phi);
      slots[slot].eta = EtaIdxBits'(eta);
    end
  endfunction

  // Jets on distinct core towers. The count and the ET spread vary from
  // crossing to crossing: ties everywhere, a narrow range, the top of the
  // 16 bits, or any value.
  function automatic void random_jets(ref dtau_jet_t slots[JetCand]);
    bit used[CoreRows][CoreCols];
    int count;
    int order[JetCand];
    int spread;
    case ($urandom_range(5))
      0: count = 0;
      1: count = NumOut - 1 + $urandom_range(2);
      2: count = jet_max(Cfg);
      3: count = JetDrawMax;
      default: count = $urandom_range(JetDrawMax);
    endcase
    spread = $urandom_range(3);
    foreach (slots[slot]) begin
      int phi;
      int eta;
      slots[slot] = dtau_jet_t'({$urandom, $urandom});
      order[slot] = slot;
      do begin
        phi = $urandom_range(CoreRows - 1);
        eta = $urandom_range(CoreCols - 1);
      end while (used[phi][eta]);
      used[phi][eta] = 1'b1;
      slots[slot].phi = PhiIdxBits'(phi);
      slots[slot].eta = EtaIdxBits'(eta);
      case (spread)
        0: slots[slot].et = 16'd300;
        1: slots[slot].et = JetEtBits'($urandom_range(15));
        2: slots[slot].et = ($urandom_range(3) == 0) ? '1 : JetEtBits'($urandom_range(65535, 65500));
        default: slots[slot].et = JetEtBits'($urandom);
      endcase
    end
    order.shuffle();
    foreach (order[index]) slots[order[index]].valid = (index < count);
  endfunction

  task automatic drive_crossing(input dtau_cand_t slots[NumCand], input int gap);
    expect_t result;
    int kept;
    int jets;
    dtau_xing_t info;
    dtau_xing_t jet_info;
    dtau_eg_cand_t eg_slots[NumCand];
    dtau_jet_t jet_slots_drawn[JetCand];

    foreach (slots[slot]) eg_slots[slot] = eg_of(slots[slot]);
    random_jets(jet_slots_drawn);
    reference(slots, result);
    eg_reference(eg_slots, result);
    jet_reference(jet_slots_drawn, result);
    kept = 0;
    foreach (slots[slot]) kept += int'(slots[slot].valid);
    info = '0;
    info.tag.bx = BxBits'($urandom);
    info.tag.orbit = $urandom;
    info.tag.bank = 1'($urandom);
    info.tag.lut_ready = 1'($urandom);
    info.ntt = NttBits'($urandom);
    info.presort_overflow = SeedCountBits'($urandom_range(20));
    info.seeds = SeedCountBits'(kept) + info.presort_overflow;
    info.unmerged = SeedCountBits'($urandom);
    info.link_valid = {$urandom, $urandom};
    result.xing = info;
    // The jet path gives the sorter its jet count in place of the seed count.
    jets = 0;
    foreach (jet_slots_drawn[slot]) jets += int'(jet_slots_drawn[slot].valid);
    jet_info = info;
    jet_info.seeds = SeedCountBits'(jets);
    jet_info.presort_overflow = '0;
    result.jet_xing = jet_info;
    result.cal_sec = 1'($urandom);
    result.cal_ded = 1'($urandom);

    for (int row = 0; row < CoreRows; row++) begin
      @(negedge clk);
      if (row == 0) begin
        result.due = cycle + SortLatency;
        expected.push_back(result);
      end
      row_valid = 1'b1;
      row_index = 3'(row);
      for (int slot = 0; slot < Keep; slot++) begin
        cand[slot] = slots[row*Keep+slot];
        if (!cand[slot].valid) cand[slot] = random_cand(4095) & ~('1 << ($bits(dtau_cand_t) - 1));
        eg_cand[slot] = eg_slots[row*Keep+slot];
      end
      for (int slot = 0; slot < JetSlots; slot++) begin
        jet_cand[slot] = jet_slots_drawn[row*JetSlots+slot];
      end
      eg_side = 1'($urandom);
      if (row == CoreRows - 1) expected[$].eg_side = eg_side;
      // counts and events are final in the last row only
      xing = (row == CoreRows - 1) ? info : dtau_xing_t'({$urandom, $urandom, $urandom, $urandom});
      jet_xing = (row == CoreRows - 1) ? jet_info :
          dtau_xing_t'({$urandom, $urandom, $urandom, $urandom});
      cal_sec = (row == CoreRows - 1) ? result.cal_sec : 1'($urandom);
      cal_ded = (row == CoreRows - 1) ? result.cal_ded : 1'($urandom);
    end
    for (int idle = 0; idle < 10 - CoreRows + gap; idle++) begin
      @(negedge clk);
      row_valid = 1'b0;
      row_index = 3'($urandom);
      cand = {Keep{random_cand(4095)}};
      eg_cand = {Keep{eg_of(random_cand(4095))}};
      jet_cand = {JetSlots{dtau_jet_t'({$urandom, $urandom})}};
    end
  endtask

  task automatic crossing_of(int count, int et_max, int gap);
    dtau_cand_t slots[NumCand];
    int order[NumCand];
    foreach (slots[slot]) begin
      slots[slot] = random_cand(et_max);
      order[slot] = slot;
    end
    order.shuffle();
    for (int slot = count; slot < NumCand; slot++) slots[order[slot]].valid = 1'b0;
    place(slots);
    drive_crossing(slots, gap);
  endtask

  // CHECK
  always @(posedge clk) begin
    if (rst_n && (eg_sorted_valid !== sorted_valid || jet_sorted_valid !== sorted_valid)) begin
      $error("MISMATCH cycle %0d: e/gamma list valid %0d, jet list valid %0d, tau list valid %0d",
             cycle, eg_sorted_valid, jet_sorted_valid, sorted_valid);
      errors++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && sorted_valid) begin
      expect_t want;
      if (expected.size() == 0) begin
        $error("MISMATCH cycle %0d: sorted output with no crossing pending", cycle);
        errors++;
      end else begin
        want   = expected.pop_front();
        held   = want;
        listed = 1'b1;
        checked++;
        if (cycle != want.due) begin
          $error("MISMATCH cycle %0d: sorted output expected at cycle %0d", cycle, want.due);
          errors++;
        end
        for (int rank = 0; rank < NumOut; rank++) begin
          if (sorted[rank] !== want.sorted[rank]) begin
            $error("MISMATCH cycle %0d rank %0d: expected %h seen %h", cycle, rank,
                   want.sorted[rank], sorted[rank]);
            errors++;
          end
        end
        if (sort_overflow !== want.overflow) begin
          $error("MISMATCH cycle %0d sort overflow: expected %0d seen %0d", cycle, want.overflow,
                 sort_overflow);
          errors++;
        end
        if (sorted_xing !== want.xing || sorted_sec !== want.cal_sec ||
            sorted_ded !== want.cal_ded) begin
          $error("MISMATCH cycle %0d crossing summary: expected %h seen %h", cycle, want.xing,
                 sorted_xing);
          errors++;
        end
        if (!eg_sorted_valid || eg_xing !== want.xing || eg_sorted_side !== want.eg_side) begin
          $error("MISMATCH cycle %0d e/gamma list valid %0d, crossing %h", cycle, eg_sorted_valid,
                 eg_xing);
          errors++;
        end
        for (int rank = 0; rank < NumOut; rank++) begin
          if (eg_sorted[rank] !== want.eg_sorted[rank]) begin
            $error("MISMATCH cycle %0d e/gamma rank %0d: expected %h seen %h", cycle, rank,
                   want.eg_sorted[rank], eg_sorted[rank]);
            errors++;
          end
        end
        if (eg_overflow !== want.eg_overflow) begin
          $error("MISMATCH cycle %0d e/gamma sort overflow: expected %0d seen %0d", cycle,
                 want.eg_overflow, eg_overflow);
          errors++;
        end
        if (!jet_sorted_valid || jet_sorted_xing !== want.jet_xing) begin
          $error("MISMATCH cycle %0d jet list valid %0d, crossing %h", cycle, jet_sorted_valid,
                 jet_sorted_xing);
          errors++;
        end
        for (int rank = 0; rank < NumOut; rank++) begin
          if (jet_sorted[rank] !== want.jet_sorted[rank]) begin
            $error("MISMATCH cycle %0d jet rank %0d: expected %h seen %h", cycle, rank,
                   want.jet_sorted[rank], jet_sorted[rank]);
            errors++;
          end
        end
        if (jet_overflow !== want.jet_overflow) begin
          $error("MISMATCH cycle %0d jet sort overflow: expected %0d seen %0d", cycle,
                 want.jet_overflow, jet_overflow);
          errors++;
        end
        jets_checked++;
        if (want.jet_overflow != 0) jet_overflows++;
      end
    end
  end

  // HELD LISTS
  // The decisions read both lists and the crossing summary for several cycles
  // after the valid cycle, so every output must hold between lists. Before the
  // first list no candidate may be valid.
  always @(posedge clk) begin
    if (rst_n && !sorted_valid) begin
      held_checked++;
      if (!listed) begin
        for (int rank = 0; rank < NumOut; rank++) begin
          if (sorted[rank].valid !== 1'b0 || eg_sorted[rank].valid !== 1'b0 ||
              jet_sorted[rank].valid !== 1'b0) begin
            $error("MISMATCH cycle %0d rank %0d: valid candidate before the first list", cycle,
                   rank);
            errors++;
          end
        end
      end else begin
        if (sorted !== held.sorted || sort_overflow !== held.overflow ||
            sorted_xing !== held.xing || sorted_sec !== held.cal_sec ||
            sorted_ded !== held.cal_ded) begin
          $error("MISMATCH cycle %0d: tau list not held since the last crossing", cycle);
          errors++;
        end
        if (eg_sorted !== held.eg_sorted || eg_overflow !== held.eg_overflow ||
            eg_xing !== held.xing || eg_sorted_side !== held.eg_side) begin
          $error("MISMATCH cycle %0d: e/gamma list not held since the last crossing", cycle);
          errors++;
        end
        if (jet_sorted !== held.jet_sorted || jet_overflow !== held.jet_overflow ||
            jet_sorted_xing !== held.jet_xing) begin
          $error("MISMATCH cycle %0d: jet list not held since the last crossing", cycle);
          errors++;
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    checked = 0;
    held_checked = 0;
    jets_checked = 0;
    jet_overflows = 0;
    listed = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    row_valid = 1'b0;
    row_index = '0;
    cand = '0;
    xing = '0;
    cal_sec = 1'b0;
    cal_ded = 1'b0;
    eg_cand = '0;
    eg_side = 1'b0;
    jet_cand = '0;
    jet_xing = '0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // equal ET everywhere, order from phi then eta
    crossing_of(NumCand, 0, 0);
    for (int et = 0; et < 3; et++) begin
      dtau_cand_t slots[NumCand];
      foreach (slots[slot]) begin
        slots[slot] = random_cand(0);
        slots[slot].et = (et == 0) ? '0 : (et == 1) ? '1 : 12'd300;
      end
      place(slots);
      drive_crossing(slots, 0);
    end

    // more and fewer than NumOut, none at all
    crossing_of(NumOut + 1, 4095, 0);
    crossing_of(NumCand - 1, 4095, 0);
    crossing_of(NumOut, 4095, 0);
    crossing_of(NumOut - 1, 4095, 0);
    crossing_of(1, 4095, 0);
    crossing_of(0, 4095, 0);

    // random streams, back to back and with gaps
    for (int crossing = 0; crossing < 300; crossing++) begin
      crossing_of($urandom_range(NumCand), ($urandom_range(1) == 1) ? 15 : 4095, ($urandom_range(7
                  ) == 0) ? $urandom_range(25) : 0);
    end

    repeat (30) @(negedge clk);
    if (expected.size() != 0) begin
      $error("MISMATCH cycle %0d: %0d crossings never sorted", cycle, expected.size());
      errors++;
    end
    $display("sorter: %0d crossings checked, %0d jet lists with %0d slots a row, %0d with overflow",
             checked, jets_checked, JetSlots, jet_overflows);
    $display("sorter: lists held in %0d cycles", held_checked);
    if (errors == 0 && checked > 300 && jets_checked == checked && jet_overflows > 10 &&
        held_checked > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "sorter: %0d errors", errors);
    end
    $finish;
  end

endmodule

module tb_pileup;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam bit HasLut = Cfg.HasPileup;
  localparam int Rows = Cfg.GridRows;
  localparam int Cols = Cfg.GridCols;
  localparam int EtBits = Cfg.EtBits;
  localparam int EtMax = (1 << EtBits) - 1;
  localparam int Entries = Cols / 2;
  localparam int EventBits = $clog2(Entries + 3);
  localparam int Bins = PileupBins;
  localparam int CodeBits = 13;
  localparam int Stages = 3;  // crossing in to crossing out
  localparam int ScrubPass = 2 * Bins * Entries;  // one pair every other cycle per bank
  localparam int WinWaitMax = 64;
  localparam int Slots = 4;

  // DUT
  logic                                                 clk = 1'b0;
  logic                                                 rst_n;
  logic                                                 active_bank;
  logic          [     Rows-1:0][Cols-1:0][ EtBits-1:0] et_in;
  logic          [     Rows-1:0][Cols-1:0][HoeBits-1:0] hoe_in;
  logic          [     Rows-1:0][Cols-1:0]              fg_in;
  logic          [     Rows-1:0][Cols-1:0]              valid_in;
  logic                                                 xing_valid_in;
  dtau_xing_t                                           xing_in;
  logic          [     Rows-1:0][Cols-1:0][ EtBits-1:0] et_out;
  logic          [     Rows-1:0][Cols-1:0][ EtBits-1:0] raw_out;
  logic          [     Rows-1:0][Cols-1:0][HoeBits-1:0] hoe_out;
  logic          [     Rows-1:0][Cols-1:0]              fg_out;
  logic          [     Rows-1:0][Cols-1:0]              valid_out;
  logic                                                 xing_valid_out;
  dtau_xing_t                                           xing_out;
  dtau_win_req_t                                        win_req;
  dtau_win_rsp_t                                        win_rsp;
  logic                                                 init_done;
  logic          [EventBits-1:0]                        sec_count;
  logic          [EventBits-1:0]                        ded_count;
  logic                                                 cap_valid;
  logic                                                 cap_bank;
  logic          [         10:0]                        cap_addr;

  always #5 clk = ~clk;

  dtau_pileup #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .active_bank_i(active_bank),
      .et_i         (et_in),
      .hoe_i        (hoe_in),
      .fg_i         (fg_in),
      .valid_i      (valid_in),
      .xing_valid_i (xing_valid_in),
      .xing_i       (xing_in),
      .et_o         (et_out),
      .raw_et_o     (raw_out),
      .hoe_o        (hoe_out),
      .fg_o         (fg_out),
      .valid_o      (valid_out),
      .xing_valid_o (xing_valid_out),
      .xing_o       (xing_out),
      .win_req_i    (win_req),
      .win_rsp_o    (win_rsp),
      .init_done_o  (init_done),
      .sec_count_o  (sec_count),
      .ded_count_o  (ded_count),
      .cap_valid_o  (cap_valid),
      .cap_bank_o   (cap_bank),
      .cap_addr_o   (cap_addr)
  );

  // BOOKKEEPING
  int tick = 0;
  int errors = 0;
  int towers_checked = 0;
  int crossings_checked = 0;
  int lookup_sec_events = 0;
  int lookup_ded_events = 0;
  int scrub_fixes = 0;
  int sec_seen = 0;
  int ded_seen = 0;
  int captures = 0;
  int race_hits = 0;
  int saturated_hits = 0;
  int floor_hits = 0;
  bit [1:0][Bins-1:0] combos_seen;

  always @(posedge clk) tick <= tick + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("MISMATCH cycle %0d: %s", tick, text);
  endfunction

  // REFERENCE CODE
  // Bit 0 is even parity over the word, bit p >= 1 is Hamming position p with
  // check bits at the powers of two and data in ascending order elsewhere.
  function automatic logic [CodeBits-1:0] reference_code(int value);
    logic [CodeBits-1:0] word;
    int                  next;
    word = '0;
    next = 0;
    for (int position = 1; position < CodeBits; position++) begin
      if ($countones(position) != 1) begin
        word[position] = 1'((value >> next) & 1);
        next++;
      end
    end
    for (int check = 1; check < CodeBits; check *= 2) begin
      for (int position = 1; position < CodeBits; position++) begin
        if ((position & check) != 0 && position != check) word[check] ^= word[position];
      end
    end
    word[0] = ^word;
    return word;
  endfunction

  // |ieta| bin of a grid column, from the tower mapping of the specification
  function automatic int ieta_bin(int col);
    int ieta;
    ieta = (col < Cols / 2) ? col - Cols / 2 : col - Cols / 2 + 1;
    return (ieta < 0 ? -ieta : ieta) - 1;
  endfunction

  // LUT CONTENTS AND BACKDOOR
  int ref_value[2][Bins][Entries];  // reference data per bank
  logic [1:0][Bins-1:0][Entries-1:0][CodeBits-1:0] stored;
  logic [1:0] scrub_start_seen;
  logic [1:0] scrub_check_seen;
  logic [1:0][2:0] scrub_bin_seen;
  logic [1:0][4:0] scrub_entry_seen;
  int upset_kind[int];  // bits flipped by the testbench
  int upset_ones[int];  // flipped bits seen now
  int poke_bank;
  int poke_bin;
  int poke_entry;
  logic [CodeBits-1:0] poke_mask;
  event poke_event;

  function automatic int key_of(int bank, int bin, int entry);
    return (bank * Bins + bin) * Entries + entry;
  endfunction

  if (HasLut) begin : gen_door
    assign stored = dut.gen_lut.u_lut.code_q;
    assign scrub_start_seen = dut.gen_lut.u_lut.scrub_start;
    assign scrub_check_seen = dut.gen_lut.u_lut.scrub_check_q;

    always_comb begin
      for (int bank = 0; bank < 2; bank++) begin
        scrub_bin_seen[bank]   = 3'(dut.gen_lut.u_lut.scrub_bin_q[bank]);
        scrub_entry_seen[bank] = 5'(dut.gen_lut.u_lut.scrub_entry_q[bank]);
      end
    end

    always @(poke_event) begin
      dut.gen_lut.u_lut.code_q[poke_bank][poke_bin][poke_entry] ^= poke_mask;
    end
  end else begin : gen_no_door
    assign stored = '0;
    assign scrub_start_seen = '0;
    assign scrub_check_seen = '0;
    assign scrub_bin_seen = '0;
    assign scrub_entry_seen = '0;
  end

  function automatic int flips_of(int bank, int bin, int entry);
    return $countones(stored[bank][bin][entry] ^ reference_code(ref_value[bank][bin][entry]));
  endfunction

  task automatic upset(int bank, int bin, int entry, int flips);
    logic [CodeBits-1:0] mask;
    int key;
    mask = '0;
    while ($countones(mask) < flips) mask[$urandom_range(CodeBits-1)] = 1'b1;
    @(negedge clk);
    key = key_of(bank, bin, entry);
    if (!upset_kind.exists(key)) begin
      upset_kind[key] = 0;
      upset_ones[key] = 0;
    end
    upset_kind[key] += flips;
    poke_bank  = bank;
    poke_bin   = bin;
    poke_entry = entry;
    poke_mask  = mask;
    ->poke_event;
    @(posedge clk);
  endtask

  function automatic void forget(int bank, int bin, int entry);
    int key;
    key = key_of(bank, bin, entry);
    if (upset_kind.exists(key)) begin
      upset_kind.delete(key);
      upset_ones.delete(key);
    end
  endfunction

  function automatic bit is_upset(int bank, int bin, int entry);
    return upset_kind.exists(key_of(bank, bin, entry));
  endfunction

  // A single flip that turns back into the stored word is a scrub fix.
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (upset_kind[key]) begin
        int ones;
        ones = flips_of(key / (Bins * Entries), (key / Entries) % Bins, key % Entries);
        if (upset_ones[key] == 1 && ones == 0) scrub_fixes++;
        upset_ones[key] = ones;
      end
    end
  end

  // CROSSINGS
  // A crossing holds its grid for ten cycles from the cycle of its summary,
  // and leaves three cycles later with the values of its bin subtracted.
  typedef struct {
    bit bank;
    bit ready;
    int bin;
    int mode;   // 0 random, 1 edges around the values, 2 saturated, 3 all invalid
  } plan_t;

  plan_t plans[$];
  bit driving = 1'b0;
  int slot_start[Slots];
  bit slot_used[Slots];
  int slot_et[Slots][Rows][Cols];
  int slot_hoe[Slots][Rows][Cols];
  bit slot_fg[Slots][Rows][Cols];
  bit slot_valid[Slots][Rows][Cols];
  int slot_pileup[Slots][Entries];
  bit slot_sec[Slots];
  bit slot_ded[Slots];
  dtau_xing_t slot_xing[Slots];
  int next_slot = 0;
  int drive_slot = -1;
  int drive_left = 0;

  function automatic int pick_et(int value, int mode);
    int et;
    case (mode)
      2: et = ($urandom_range(3) == 0) ? $urandom_range(EtMax) : EtMax;
      1: begin
        case ($urandom_range(
            5
        ))
          0: et = value - 1;
          1: et = value;
          2: et = value + 1;
          3: et = 0;
          4: et = EtMax;
          default: et = $urandom_range(EtMax);
        endcase
      end
      default: et = ($urandom_range(4) == 0) ? 0 : $urandom_range(EtMax);
    endcase
    if (et < 0) et = 0;
    if (et > EtMax) et = EtMax;
    return et;
  endfunction

  task automatic start_crossing(plan_t plan);
    int slot;
    slot = next_slot;
    next_slot = (next_slot + 1) % Slots;
    if (slot_used[slot]) fail("crossing slots overrun in the testbench");
    slot_used[slot] = 1'b1;
    slot_start[slot] = tick;
    slot_xing[slot] = dtau_xing_t'({$urandom, $urandom, $urandom, $urandom});
    slot_xing[slot].tag.bank = plan.bank;
    slot_xing[slot].tag.lut_ready = plan.ready;
    slot_xing[slot].ntt_comp = CompNttBits'(plan.bin);
    for (int row = 0; row < Rows; row++) begin
      for (int col = 0; col < Cols; col++) begin
        slot_valid[slot][row][col] = (plan.mode != 3) && ($urandom_range(9) != 0);
        slot_et[slot][row][col] = slot_valid[slot][row][col] ?
            pick_et(ref_value[plan.bank][plan.bin][ieta_bin(col)], plan.mode) : 0;
        slot_hoe[slot][row][col] = slot_valid[slot][row][col] ? $urandom_range(7) : 0;
        slot_fg[slot][row][col] = slot_valid[slot][row][col] ? 1'($urandom) : 1'b0;
      end
    end
    combos_seen[plan.bank][plan.bin] |= plan.ready;
    drive_slot = slot;
    drive_left = CyclesPerBx;
  endtask

  always @(negedge clk) begin
    check_outputs();
    if (drive_left == 0 && plans.size() > 0 && rst_n) begin
      start_crossing(plans.pop_front());
    end
    xing_valid_in = 1'b0;
    if (drive_left > 0) begin
      xing_valid_in = (drive_left == CyclesPerBx);
      xing_in = xing_valid_in ? slot_xing[drive_slot] : dtau_xing_t'({$urandom, $urandom});
      for (int row = 0; row < Rows; row++) begin
        for (int col = 0; col < Cols; col++) begin
          et_in[row][col]    = EtBits'(slot_et[drive_slot][row][col]);
          hoe_in[row][col]   = HoeBits'(slot_hoe[drive_slot][row][col]);
          fg_in[row][col]    = slot_fg[drive_slot][row][col];
          valid_in[row][col] = slot_valid[drive_slot][row][col];
        end
      end
      drive_left--;
    end else begin
      et_in    = {Rows{{Cols{EtBits'($urandom)}}}};
      hoe_in   = {Rows{{Cols{HoeBits'($urandom)}}}};
      fg_in    = {Rows{Cols'($urandom)}};
      valid_in = {Rows{Cols'($urandom)}};
      xing_in  = dtau_xing_t'({$urandom, $urandom});
    end
    driving = (drive_left > 0) || (plans.size() > 0);
  end

  // Expected values, taken at the edge where the LUT reads its bin
  always @(posedge clk) begin
    if (rst_n && xing_valid_in) begin
      int slot;
      int bank;
      int bin;
      slot = drive_slot;
      bank = int'(xing_in.tag.bank);
      bin = int'(xing_in.ntt_comp);
      slot_sec[slot] = 1'b0;
      slot_ded[slot] = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        int flips;
        slot_pileup[slot][entry] = 0;
        if (HasLut && xing_in.tag.lut_ready) begin
          flips = flips_of(bank, bin, entry);
          if (flips == 1) slot_sec[slot] = 1'b1;
          if (flips == 2) slot_ded[slot] = 1'b1;
          if (flips == 1) lookup_sec_events++;
          if (flips == 2) lookup_ded_events++;
          if (flips > 2) fail("more than two flips in one entry");
          slot_pileup[slot][entry] = (flips == 2) ? 0 : ref_value[bank][bin][entry];
        end
      end
    end
  end

  task automatic check_outputs();
    for (int slot = 0; slot < Slots; slot++) begin
      int age;
      if (!slot_used[slot]) continue;
      age = tick - slot_start[slot];
      if (age == Stages) begin
        dtau_xing_t want;
        want = slot_xing[slot];
        want.pu_sec = slot_sec[slot];
        want.pu_ded = slot_ded[slot];
        crossings_checked++;
        if (xing_valid_out !== 1'b1 || xing_out !== want) begin
          fail($sformatf(
               "crossing out: valid %0d sec %0d ded %0d, expected sec %0d ded %0d",
               xing_valid_out,
               xing_out.pu_sec,
               xing_out.pu_ded,
               want.pu_sec,
               want.pu_ded
               ));
        end
      end else if (age > Stages && age < Stages + CyclesPerBx && xing_valid_out !== 1'b0) begin
        fail("crossing out valid twice");
      end
      if (age >= Stages && age < Stages + CyclesPerBx) begin
        for (int row = 0; row < Rows; row++) begin
          for (int col = 0; col < Cols; col++) begin
            int want;
            want = slot_et[slot][row][col] - slot_pileup[slot][ieta_bin(col)];
            if (want < 0) want = 0;
            if (age == Stages && slot_valid[slot][row][col]) begin
              if (slot_et[slot][row][col] == EtMax && slot_pileup[slot][ieta_bin(col)] == 255) begin
                saturated_hits++;
              end
              if (slot_et[slot][row][col] > 0 && want == 0) floor_hits++;
            end
            towers_checked++;
            if (int'(et_out[row][col]) != want || valid_out[row][col] !== slot_valid[slot][row][col]
                || int'(raw_out[row][col]) != slot_et[slot][row][col]
                || hoe_out[row][col] !== HoeBits'(slot_hoe[slot][row][col])
                || fg_out[row][col] !== slot_fg[slot][row][col])
            begin
              fail($sformatf(
                   "tower %0d %0d: in %0d valid %0d, P %0d, out %0d raw %0d valid %0d, H/E %0d fg %0d, out %0d %0d",
                   row,
                   col,
                   slot_et[slot][row][col],
                   slot_valid[slot][row][col],
                   slot_pileup[slot][ieta_bin(
                       col
                   )],
                   et_out[row][col],
                   raw_out[row][col],
                   valid_out[row][col],
                   slot_hoe[slot][row][col],
                   slot_fg[slot][row][col],
                   hoe_out[row][col],
                   fg_out[row][col]
                   ));
            end
          end
        end
      end
      if (age == Stages + CyclesPerBx - 1) slot_used[slot] = 1'b0;
    end
  endtask

  task automatic run_plan(int count, int bank, bit ready, int bin, int mode);
    for (int index = 0; index < count; index++) begin
      plan_t plan;
      plan.bank  = (bank < 0) ? 1'($urandom) : 1'(bank);
      plan.ready = ready;
      plan.bin   = (bin < 0) ? $urandom_range(Bins - 1) : bin;
      plan.mode  = (mode < 0) ? $urandom_range(3) : mode;
      if (plan.mode == 3 && mode < 0 && $urandom_range(3) != 0) plan.mode = 0;
      plans.push_back(plan);
    end
  endtask

  task automatic drain();
    do @(negedge clk); while (driving);
    repeat (Stages + CyclesPerBx + 2) @(negedge clk);
  endtask

  // EVENTS AND CAPTURE
  always @(posedge clk) begin
    if (rst_n) begin
      sec_seen += int'(sec_count);
      ded_seen += int'(ded_count);
      if (cap_valid) begin
        int bin;
        int entry;
        captures++;
        bin   = int'(cap_addr) / 32;
        entry = int'(cap_addr) % 32;
        if (ded_count == 0) fail("capture without an uncorrectable count");
        if (cap_addr > 11'(32 * Bins) || entry >= Entries || !upset_kind.exists(
                key_of(int'(cap_bank), bin, entry)
            ) || upset_kind[key_of(
                int'(cap_bank), bin, entry
            )] != 2) begin
          fail($sformatf(
               "capture of bank %0d address %0d, no double upset there", cap_bank, cap_addr));
        end
      end
    end
  end

  // WINDOW ACCESS
  task automatic win_access(input bit write, input bit active, input int addr, input int wdata,
                            output int rdata, output bit error);
    int waited;
    bit ready;
    @(negedge clk);
    win_req = '{valid: 1'b1, write: write, active: active, addr: 16'(addr), wdata: wdata};
    ready   = init_done;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!win_rsp.done && waited < 10000);
    if (ready && waited > WinWaitMax) fail($sformatf("window waited %0d cycles", waited));
    if (!win_rsp.done) fail("window access never answered");
    rdata = win_rsp.rdata;
    error = win_rsp.error;
    @(negedge clk);
    win_req = '0;
  endtask

  task automatic win_write(int bin, int entry, int data);
    int rdata;
    bit error;
    // A scrub pair may still report an upset of this entry until the write
    // is answered, so the upset is dropped only then.
    win_access(1'b1, 1'b0, 32 * bin + entry, data, rdata, error);
    forget(int'(!active_bank), bin, entry);
    if (error != !HasLut)
      fail($sformatf("window write to bin %0d entry %0d: error %0d", bin, entry, error));
    if (HasLut) ref_value[!active_bank][bin][entry] = data & 8'hFF;
  endtask

  task automatic win_check(int bin, int entry, bit active);
    int rdata;
    bit error;
    int bank;
    int want;
    bit want_error;
    bank = active ? int'(active_bank) : int'(!active_bank);
    // A build without pile-up refuses every window access.
    want_error = !HasLut || (flips_of(bank, bin, entry) == 2);
    want = want_error ? 0 : ref_value[bank][bin][entry];
    win_access(1'b0, active, 32 * bin + entry, 0, rdata, error);
    if (error !== want_error || rdata != want) begin
      fail($sformatf(
           "window read bin %0d entry %0d active %0d: expected %0h error %0d, seen %0h error %0d",
           bin,
           entry,
           active,
           want,
           want_error,
           rdata,
           error
           ));
    end
  endtask

  task automatic expect_refused(bit write, bit active, int addr, string what);
    int rdata;
    bit error;
    win_access(write, active, addr, 1, rdata, error);
    if (!error || rdata != 0) fail($sformatf("%s accepted", what));
  endtask

  // Values crowd 0 and 255 so both ends of the subtraction are hit
  task automatic program_shadow(bit all_max);
    for (int bin = 0; bin < Bins; bin++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        int value;
        case ($urandom_range(
            5
        ))
          0: value = 0;
          1: value = 255;
          2: value = $urandom_range(8);
          default: value = $urandom_range(255);
        endcase
        if (all_max && bin == Bins - 1) value = 255;
        win_write(bin, entry, value | (int'($urandom_range(1)) << 12));
      end
    end
  endtask

  // SCRUB PAIR AGAINST A WINDOW WRITE
  // The write is raised in the cycle after the scrubber read the entry, so it
  // meets the write-back of the pair and must land after it.
  task automatic scrub_race();
    int bin;
    int entry;
    int data;
    int rdata;
    bit error;
    bit shadow;
    shadow = !active_bank;
    do begin
      bin   = $urandom_range(Bins - 1);
      entry = $urandom_range(Entries - 1);
    end while (is_upset(
        shadow, bin, entry
    ));
    upset(shadow, bin, entry, 1);
    do
      @(negedge clk);
    while (!(scrub_start_seen[shadow] && scrub_bin_seen[shadow] == 3'(bin) &&
             scrub_entry_seen[shadow] == 5'(entry)));
    data = (ref_value[shadow][bin][entry] + 1 + $urandom_range(253)) % 256;
    @(posedge clk);
    // The upset stays tracked until the write is done, so that the fix of
    // the pair is counted.
    fork
      win_access(1'b1, 1'b0, 32 * bin + entry, data, rdata, error);
      begin
        @(posedge clk);
        if (scrub_check_seen[shadow] && win_req.valid && win_req.write) race_hits++;
      end
    join
    if (error) fail("window write in the scrub race refused");
    forget(shadow, bin, entry);
    ref_value[shadow][bin][entry] = data;
    if (flips_of(shadow, bin, entry) != 0) fail("scrub write-back undid the window write");
    win_check(bin, entry, 1'b0);
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int rdata;
    bit error;
    int singles[$];
    int doubles[$];
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    active_bank = 1'b0;
    win_req = '0;
    xing_valid_in = 1'b0;
    xing_in = '0;
    et_in = '0;
    hoe_in = '0;
    fg_in = '0;
    valid_in = '0;
    combos_seen = '0;
    foreach (ref_value[bank, bin, entry]) ref_value[bank][bin][entry] = 0;
    foreach (slot_used[slot]) slot_used[slot] = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Crossings released before init subtract nothing, and a window read
    // waits for the pass
    run_plan(3, -1, 1'b0, -1, 0);
    win_check(0, 0, 1'b0);
    if (!init_done) fail("window read answered before init done");
    drain();

    // Every entry of both banks reads 0 after init
    for (int bin = 0; bin < Bins; bin++) begin
      for (int entry = 0; entry < Entries; entry++) begin
        win_check(bin, entry, 1'b0);
        win_check(bin, entry, 1'b1);
      end
    end

    // Both banks programmed while crossings use the active one, then swapped
    // as after a commit
    fork
      program_shadow(1'b1);
      run_plan(Bins * Entries / 2, 0, 1'b1, -1, -1);
    join
    drain();
    active_bank = 1'b1;
    fork
      program_shadow(1'b0);
      run_plan(Bins * Entries / 2, 1, 1'b1, -1, -1);
    join
    drain();
    for (int sample = 0; sample < 32; sample ++) begin
      win_check($urandom_range(Bins - 1), $urandom_range(Entries - 1), 1'(sample % 2));
    end

    // Every bank and nTT bin, with edges around the values and saturated
    // towers, and crossings before init done on programmed values
    for (int bank = 0; bank < 2; bank++) begin
      for (int bin = 0; bin < Bins; bin++) begin
        run_plan(1, bank, 1'b1, bin, 1);
        run_plan(1, bank, 1'b1, bin, 2);
        run_plan(1, bank, 1'b1, bin, 0);
      end
    end
    run_plan(4, -1, 1'b0, -1, 2);
    run_plan(2, -1, 1'b1, -1, 3);
    run_plan(40, -1, 1'b1, -1, -1);
    drain();
    if (sec_seen != scrub_fixes || ded_seen != 0) begin
      fail($sformatf("%0d corrected and %0d uncorrectable events without upsets", sec_seen, ded_seen
           ));
    end

    // Single and double upsets in both banks, looked up by crossings and
    // then left to one scrub pass
    if (HasLut) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int count = 0; count < 6; count++) begin
          int bin;
          int entry;
          do begin
            bin   = (count < 3) ? 2 * bank + 1 : $urandom_range(Bins - 1);
            entry = $urandom_range(Entries - 1);
          end while (is_upset(
              bank, bin, entry
          ));
          upset(bank, bin, entry, (count % 3 == 0) ? 2 : 1);
          if (count % 3 == 0) doubles.push_back(key_of(bank, bin, entry));
          else singles.push_back(key_of(bank, bin, entry));
        end
        run_plan(2, bank, 1'b1, 2 * bank + 1, 0);
      end
      run_plan(4, -1, 1'b0, -1, 0);
      run_plan(ScrubPass / CyclesPerBx + 4, -1, 1'b1, -1, -1);
      drain();
      foreach (singles[index]) begin
        if (upset_ones[singles[index]] != 0) begin
          fail($sformatf("single upset %0d not rewritten within one pass", singles[index]));
        end
      end
      foreach (doubles[index]) begin
        if (upset_ones[doubles[index]] != 2) begin
          fail($sformatf("double upset %0d was written back", doubles[index]));
        end
      end
      if (ded_seen < lookup_ded_events + doubles.size()) begin
        fail($sformatf(
             "%0d uncorrectable events, at least %0d expected",
             ded_seen,
             lookup_ded_events + doubles.size()
             ));
      end
      if (captures == 0) fail("no capture of an uncorrectable entry");
      if (lookup_sec_events == 0 || lookup_ded_events == 0) fail("lookups met no upset");

      // Window reads: corrected on a single upset, refused on a double one,
      // then the double upsets cleared by writes
      foreach (doubles[index]) begin
        int bank;
        int bin;
        int entry;
        bank  = doubles[index] / (Bins * Entries);
        bin   = (doubles[index] / Entries) % Bins;
        entry = doubles[index] % Entries;
        if (bank != int'(active_bank)) begin
          win_check(bin, entry, 1'b0);
          win_write(bin, entry, $urandom_range(255));
          win_check(bin, entry, 1'b0);
        end else begin
          win_check(bin, entry, 1'b1);
        end
      end
      begin
        int bin;
        int entry;
        do begin
          bin   = $urandom_range(Bins - 1);
          entry = $urandom_range(Entries - 1);
        end while (is_upset(
            active_bank, bin, entry
        ));
        upset(int'(active_bank), bin, entry, 1);
        win_check(bin, entry, 1'b1);
      end

      // Scrub pairs against window writes in both banks
      for (int trial = 0; trial < 4; trial++) begin
        scrub_race();
        if (trial == 1) active_bank = !active_bank;
      end
      if (race_hits != 4) begin
        fail($sformatf("window write met the scrub pair %0d of 4 times", race_hits));
      end

      // Remaining double upsets in what is now the shadow bank are cleared
      foreach (doubles[index]) begin
        int bank;
        bank = doubles[index] / (Bins * Entries);
        if (bank != int'(active_bank) && is_upset(
                bank, (doubles[index] / Entries) % Bins, doubles[index] % Entries
            )) begin
          win_write((doubles[index] / Entries) % Bins, doubles[index] % Entries, 7);
        end
      end
      run_plan(20, -1, 1'b1, -1, -1);
      drain();
    end

    // Refused window accesses
    expect_refused(1'b1, 1'b1, 0, "window write to the active bank");
    expect_refused(1'b0, 1'b0, Entries, "window read beyond the entries of a bin");
    expect_refused(1'b1, 1'b0, 32 * Bins, "window write beyond the last bin");

    // Event totals
    repeat (4) @(negedge clk);
    if (sec_seen != lookup_sec_events + scrub_fixes) begin
      fail($sformatf(
           "%0d corrected events, expected %0d lookups plus %0d scrub fixes",
           sec_seen,
           lookup_sec_events,
           scrub_fixes
           ));
    end
    if (HasLut && (combos_seen != '1 || saturated_hits == 0 || floor_hits == 0)) begin
      fail($sformatf(
           "cases not exercised: bins %b, %0d saturated, %0d floored",
           combos_seen,
           saturated_hits,
           floor_hits
           ));
    end
    if (crossings_checked == 0) fail("no crossing checked");

    $display(
        "pileup: %0d crossings, %0d towers, %0d corrected (%0d by lookups, %0d scrub fixes), %0d uncorrectable, %0d captures, %0d saturated, %0d floored",
        crossings_checked, towers_checked, sec_seen, lookup_sec_events, scrub_fixes, ded_seen,
        captures, saturated_hits, floor_hits);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "pileup: %0d errors", errors);
    end
  end

endmodule

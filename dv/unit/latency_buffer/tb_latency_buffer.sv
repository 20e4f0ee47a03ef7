module tb_latency_buffer;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int D = Cfg.ReadoutXings;
  localparam int SlotBits = $clog2(Cfg.ReadoutXings);
  localparam int NumLinks = ReadoutLinks;
  localparam int NumRows = ReadoutRows;
  localparam int NumLocks = 4;
  localparam int LockXings = D + 24;
  localparam int MaxXings = NumLocks * LockXings;
  localparam int MaxCycles = NumLocks * (10 * LockXings + 200) + 200;
  localparam int OrbitLen = 13;  // BX differs from the slot
  localparam int ResetCycles = 4;

  // Offsets from the release, and from the L1A for the rows
  localparam int GroupAt = 53;
  localparam int RowsBy = 20;
  localparam int StoredAt = 65;

  localparam int RamNone = 0;
  localparam int RamWrite = 1;
  localparam int RamRead = 2;

  // DUT
  logic                               clk = 1'b0;
  logic                               rst_n = 1'b1;
  dtau_timing_status_t                timing;
  dtau_rel_t                          rel;
  dtau_link_t          [NumLinks-1:0] link_tx;
  logic                [NumLinks-1:0] replaced;
  logic                               read;
  logic                [SlotBits-1:0] read_slot;
  logic                               row_valid;
  logic                [         2:0] row_index;
  dtau_readout_row_t                  row;

  always #5 clk = ~clk;

  dtau_latency_buffer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .timing_i   (timing),
      .rel_i      (rel),
      .link_tx_i  (link_tx),
      .replaced_i (replaced),
      .read_i     (read),
      .read_slot_i(read_slot),
      .row_valid_o(row_valid),
      .row_index_o(row_index),
      .row_o      (row)
  );

  // PLAN
  int lock_t0[NumLocks];
  int lock_lat[NumLocks];
  int lock_first[NumLocks];
  int lock_drop[NumLocks];
  int xing_release[MaxXings];
  int xing_slot[MaxXings];
  logic [31:0] frame[MaxXings][NumLinks][10];
  logic [NumLinks-1:0] test_bits[MaxXings];  // a word 0 to 8 of the link replaced
  int num_xings;

  // Read requests: L1A cycle, crossing, group start, newest and oldest held
  int read_c[$];
  int read_xing[$];
  int read_group[$];
  int read_kind[$];  // 1 oldest, 2 newest, 0 between

  // PER CYCLE
  bit locked_at[MaxCycles];
  bit bx_start_at[MaxCycles];
  dtau_rel_t rel_at[MaxCycles];
  logic [31:0] pin_data[NumLinks][MaxCycles];
  bit pin_valid[NumLinks][MaxCycles];
  bit pin_sof[NumLinks][MaxCycles];
  bit pin_replaced[NumLinks][MaxCycles];
  bit read_at[MaxCycles];
  int read_of[MaxCycles];
  int ram_op[MaxCycles];
  int ram_addr[MaxCycles];
  int stored_at[MaxCycles];

  int last_cycle;
  int errors;
  int checks;
  int rows_seen;

  // COVERAGE
  int cover_oldest;
  int cover_newest;
  int cover_after_drop;  // rows of the crossing read written after the lock dropped
  int cover_new_lock;  // rows handed on after the next lock
  int cover_offset[10];  // group start minus c + 2
  int cover_replaced_word0;
  int cover_replaced_word8;
  int cover_replaced_word9;  // only the CRC word, no test bit
  int cover_test_read;  // a row 4 handed on with test bits

  `include "link_frame.svh"
  `include "readout_code.svh"

  function automatic int frame_at(input int k);
    return k < 6 ? 46 : (k == 6 ? 51 : 54);
  endfunction

  function automatic int write_at(input int p);
    return p < 4 ? 55 + 2 * p : 62;
  endfunction

  function automatic int read_at_row(input int p);
    return p == 0 ? 0 : 2 * p - 1;
  endfunction

  function automatic int lock_latency(input int l);
    case (l)
      0: return 64;
      1: return 8;
      2: return 1;
      default: return 9;
    endcase
  endfunction

  // The second relock follows the drop at once, so the next lock starts
  // while the last read group of the one before is running
  function automatic int lock_gap(input int l);
    case (l)
      0: return 25;
      1: return 1;
      default: return 17;
    endcase
  endfunction

  function automatic logic [63:0] pair_data(input int x, input int k, input int p);
    if (p < 4) return {frame[x][k][2*p+1], frame[x][k][2*p]};
    if (k == 0) return {24'h0, test_bits[x], frame[x][k][8]};
    return {32'h0, frame[x][k][8]};
  endfunction

  function automatic dtau_readout_row_t row_code(input int x, input int p);
    dtau_readout_row_t value;
    for (int k = 0; k < NumLinks; k++)
    value[PairBits*k+:PairBits] = pair_encode(pair_data(x, k, p));
    return value;
  endfunction

  function automatic void fail(input int c, input string text);
    errors++;
    if (errors <= 30) $display("MISMATCH cycle %0d: %s", c, text);
  endfunction

  task automatic plan_ram(input int c, input int op, input int addr);
    if (c >= MaxCycles) $fatal(1, "plan longer than the cycle arrays");
    if (ram_op[c] != RamNone) $fatal(1, "plan puts two RAM accesses in cycle %0d", c);
    ram_op[c]   = op;
    ram_addr[c] = addr;
  endtask

  // PLAN BUILDER
  task automatic build_plan();
    int t0;
    t0 = 10;
    num_xings = 0;
    for (int l = 0; l < NumLocks; l++) begin
      int lat;
      int q;
      int first_release;
      int drop;
      dtau_tag_t tag;

      lat = lock_latency(l);
      q = (lat + 1) / 10;
      lock_t0[l] = t0;
      lock_lat[l] = lat;
      lock_first[l] = num_xings;
      first_release = t0 + lat;

      // Crossings, their frames, writes and stored rows
      for (int n = 0; n < LockXings; n++) begin
        int x;
        int r;
        x = num_xings++;
        r = first_release + 10 * n;
        xing_release[x] = r;
        xing_slot[x] = n % D;
        test_bits[x] = '0;
        for (int k = 0; k < NumLinks; k++) begin
          logic [31:0] words[9];
          frame_words_t words10;
          logic [9:0] marks;
          int mode;
          for (int w = 0; w < 9; w++) words[w] = $urandom();
          words10 = frame_of(words);

          // Words that did not leave the pins: none, one, the first, the
          // last stored, the CRC word alone, or all
          marks = '0;
          mode = $urandom_range(9);
          case (mode)
            0: marks[$urandom_range(9)] = 1'b1;
            1: marks[0] = 1'b1;
            2: marks[8] = 1'b1;
            3: marks[9] = 1'b1;
            4: marks = '1;
            default: ;
          endcase
          if (marks == 10'h001) cover_replaced_word0++;
          if (marks == 10'h100) cover_replaced_word8++;
          if (marks == 10'h200) cover_replaced_word9++;
          test_bits[x][k] = |marks[8:0];

          for (int w = 0; w < 10; w++) begin
            frame[x][k][w] = words10[w];
            pin_data[k][r+frame_at(k)+w] = words10[w];
            pin_valid[k][r+frame_at(k)+w] = 1'b1;
            pin_sof[k][r+frame_at(k)+w] = w == 0;
            pin_replaced[k][r+frame_at(k)+w] = marks[w];
          end
        end
        for (int p = 0; p < NumRows; p++) plan_ram(r + write_at(p), RamWrite, p * D + n % D);
        stored_at[r+StoredAt] = x;

        tag = '0;
        tag.bx = BxBits'(n % OrbitLen);
        tag.bc0 = n % OrbitLen == 0;
        tag.orbit = n / OrbitLen;
        tag.region_id = RegionIdBits'(l + 5);
        for (int ph = 0; ph < 10; ph++) begin
          rel_at[r+ph].active = 1'b1;
          rel_at[r+ph].start = ph == 0;
          rel_at[r+ph].phase = 4'(ph);
          rel_at[r+ph].tag = tag;
        end
      end
      drop = first_release + 10 * (LockXings - 1) + 9;
      lock_drop[l] = drop;
      for (int c = t0 + 1; c <= drop; c++) begin
        locked_at[c]   = 1'b1;
        bx_start_at[c] = (c - t0) % 10 == 0;
      end

      // L1As in local phase 0, the last one before the drop always reading
      // the newest crossing held
      for (int c = t0 + 10; c <= drop; c += 10) begin
        int m;
        int k;
        int oldest;
        int newest;
        int n;
        int kind;
        int pick;
        int group;
        m = (c - t0) / 10;
        k = m - 5 - q;
        newest = k - 1;
        oldest = k - D < 0 ? 0 : k - D;
        if (newest < 0) continue;
        group = first_release + 10 * k + GroupAt;
        if (group < c + 2 || group > c + 11 || (group - first_release) % 10 != 3) begin
          $fatal(1, "read group of cycle %0d at %0d", c, group);
        end
        pick = $urandom_range(19);
        if (c + 10 <= drop && pick >= 9) continue;
        if (c + 10 > drop || pick < 2) n = newest;
        else if (pick < 4) n = oldest;
        else if (pick == 4) n = oldest + 1 > newest ? newest : oldest + 1;
        else if (pick == 5) n = newest - 1 < oldest ? oldest : newest - 1;
        else n = $urandom_range(newest, oldest);
        kind = (n == k - D) ? 1 : (n == newest ? 2 : 0);

        read_c.push_back(c);
        read_xing.push_back(lock_first[l] + n);
        read_group.push_back(group);
        read_kind.push_back(kind);
        read_at[c+1] = 1'b1;
        read_of[c+1] = read_c.size() - 1;
        for (int p = 0; p < NumRows; p++) begin
          plan_ram(group + read_at_row(p), RamRead, p * D + n % D);
        end
        cover_offset[group-c-2]++;
        if (kind == 1) cover_oldest++;
        if (kind == 2) cover_newest++;
        if (xing_release[lock_first[l]+n] + write_at(NumRows - 1) > drop) cover_after_drop++;
        if (l + 1 < NumLocks && c + RowsBy > drop + lock_gap(l)) cover_new_lock++;
      end
      t0 = drop + lock_gap(l);
    end
    last_cycle = xing_release[num_xings-1] + StoredAt + 5;
    if (last_cycle >= MaxCycles) $fatal(1, "plan longer than the cycle arrays");
  endtask

  // CHECKS
  int pending[$];  // read * NumRows + row, in the order due

  task automatic check_cycle(input int c);
    logic req;
    logic we;
    int   addr;

    // RAM port schedule
    req  = u_dut.u_ram.req_i;
    we   = u_dut.u_ram.we_i;
    addr = int'(u_dut.u_ram.addr_i);
    checks++;
    if (ram_op[c] == RamWrite) begin
      if (req !== 1'b1 || we !== 1'b1 || addr != ram_addr[c]) begin
        fail(c, $sformatf(
             "RAM write of address %0d expected, req %b we %b address %0d",
             ram_addr[c],
             req,
             we,
             addr
             ));
      end
    end else if (ram_op[c] == RamRead) begin
      if (req !== 1'b1 || we !== 1'b0 || addr != ram_addr[c]) begin
        fail(
            c, $sformatf(
            "RAM read of address %0d expected, req %b we %b address %0d", ram_addr[c], req, we, addr
            ));
      end
    end else if (req !== 1'b0 && we !== 1'b0) begin
      fail(c, $sformatf("RAM write outside the schedule, req %b we %b address %0d", req, we, addr));
    end

    // Rows of a crossing by backdoor, pair p at p * D + slot
    if (stored_at[c] >= 0) begin
      int x;
      x = stored_at[c];
      for (int p = 0; p < NumRows; p++) begin
        checks++;
        if (u_dut.u_ram.mem[p*D+xing_slot[x]] !== row_code(x, p)) begin
          fail(c, $sformatf(
               "crossing %0d row %0d not at RAM address %0d", x, p, p * D + xing_slot[x]));
        end
      end
    end

    // Rows handed on, in order, by c + 20
    if (read_at[c]) begin
      for (int p = 0; p < NumRows; p++) pending.push_back(read_of[c] * NumRows + p);
    end
    while (pending.size() > 0 && read_c[pending[0]/NumRows] + RowsBy < c) begin
      fail(c, $sformatf(
           "read %0d row %0d not handed on by c + %0d",
           pending[0] / NumRows,
           pending[0] % NumRows,
           RowsBy
           ));
      void'(pending.pop_front());
    end
    checks++;
    if (row_valid === 1'b1) begin
      rows_seen++;
      if (pending.size() == 0) begin
        fail(c, $sformatf("row %0d with no read pending", row_index));
      end else begin
        int j;
        int p;
        int x;
        dtau_readout_row_t expected;
        j = pending[0] / NumRows;
        p = pending[0] % NumRows;
        x = read_xing[j];
        void'(pending.pop_front());
        expected = row_code(x, p);
        if (p == NumRows - 1 && test_bits[x] != '0) cover_test_read++;
        if (row_index !== 3'(p)) begin
          fail(c, $sformatf("read %0d: row index %0d, expected %0d", j, row_index, p));
        end else if (row !== expected) begin
          fail(c, $sformatf("read %0d of crossing %0d: row %0d data differs", j, x, p));
          for (int k = 0; k < NumLinks; k++) begin
            if (row[PairBits*k+:PairBits] !== expected[PairBits*k+:PairBits]) begin
              $display("  link %0d: expected %h seen %h", k, expected[PairBits*k+:PairBits],
                       row[PairBits*k+:PairBits]);
            end
          end
        end
        if (c <= read_group[j] + read_at_row(p)) begin
          fail(c, $sformatf(
               "read %0d row %0d handed on before its read in cycle %0d",
               j,
               p,
               read_group[j] + read_at_row(
                   p
               )
               ));
        end
      end
    end else if (row_valid !== 1'b0) begin
      fail(c, "row valid unknown");
    end
  endtask

  `include "unit_require.svh"

  // WATCHDOG
  initial begin
    repeat (MaxCycles + 10) @(posedge clk);
    $display("watchdog: no verdict after %0d cycles", MaxCycles + 10);
    $display("TEST FAILED");
    $fatal(1);
  end

  // RUN
  initial begin
    int seed;
    int last_writer[D];
    int offsets;

    errors = 0;
    checks = 0;
    rows_seen = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (readout_code_selftest() != 0) begin
      errors++;
      $display("reference SECDED or CRC wrong");
    end

    for (int c = 0; c < MaxCycles; c++) begin
      locked_at[c] = 1'b0;
      bx_start_at[c] = 1'b0;
      rel_at[c] = '0;
      read_at[c] = 1'b0;
      read_of[c] = -1;
      ram_op[c] = RamNone;
      ram_addr[c] = 0;
      stored_at[c] = -1;
      for (int k = 0; k < NumLinks; k++) begin
        pin_data[k][c] = $urandom();
        pin_valid[k][c] = 1'b0;
        pin_sof[k][c] = 1'b0;
        // Between frames the flag is free, as it is under test
        pin_replaced[k][c] = $urandom_range(9) == 0;
      end
    end
    build_plan();

    // A stopped timeline shows the last tag
    for (int c = 1; c < MaxCycles; c++) begin
      if (!rel_at[c].active) rel_at[c].tag = rel_at[c-1].tag;
    end

    // The DUT runs in two states in the team simulator, where rst_n going
    // from x to 0 at time 0 is no edge. Reset falls from 1 after time 0, so
    // it acts before the first clock edge.
    #1 rst_n = 1'b0;
    timing = '0;
    rel = '0;
    link_tx = '0;
    replaced = '0;
    read = 1'b0;
    read_slot = '0;

    for (int c = 0; c <= last_cycle; c++) begin
      @(posedge clk);
      #1;
      rst_n = c >= ResetCycles;
      timing = '0;
      timing.locked = locked_at[c];
      timing.bx_start = bx_start_at[c];
      timing.running = rel_at[c].active;
      rel = rel_at[c];
      for (int k = 0; k < NumLinks; k++) begin
        link_tx[k]  = on_pins(link_tx[k], pin_data[k][c], pin_valid[k][c], pin_sof[k][c]);
        replaced[k] = pin_replaced[k][c];
      end
      read = read_at[c];
      read_slot = read_at[c] ? SlotBits'(xing_slot[read_xing[read_of[c]]]) : SlotBits'($urandom());
      #6;
      if (c >= ResetCycles) check_cycle(c);
    end
    if (pending.size() != 0) begin
      fail(last_cycle, $sformatf("%0d rows never handed on", pending.size()));
    end

    // Every slot holds the last crossing written to it
    foreach (last_writer[s]) last_writer[s] = -1;
    for (int x = 0; x < num_xings; x++) last_writer[xing_slot[x]] = x;
    foreach (last_writer[s]) begin
      if (last_writer[s] < 0) continue;
      for (int p = 0; p < NumRows; p++) begin
        checks++;
        if (u_dut.u_ram.mem[p*D+s] !== row_code(last_writer[s], p)) begin
          fail(last_cycle, $sformatf(
               "slot %0d row %0d at the end differs from crossing %0d", s, p, last_writer[s]));
        end
      end
    end

    require(cover_oldest, "read of the oldest crossing held");
    require(cover_newest, "read of the newest crossing held");
    require(cover_after_drop, "read of a crossing written after the drop");
    require(cover_new_lock, "rows handed on after the next lock");
    require(cover_replaced_word0, "word 0 alone replaced");
    require(cover_replaced_word8, "word 8 alone replaced");
    require(cover_replaced_word9, "CRC word alone replaced");
    require(cover_test_read, "row 4 with test bits handed on");
    offsets = 0;
    foreach (cover_offset[i]) offsets += cover_offset[i] != 0;
    if (offsets < 4) require(0, "four read group offsets");

    $display("%0d crossings in %0d locks, %0d reads, %0d rows, %0d checks, %0d mismatches",
             num_xings, NumLocks, read_c.size(), rows_seen, checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule

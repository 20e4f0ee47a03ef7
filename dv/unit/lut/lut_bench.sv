module lut_bench #(
    parameter string Name = "cal",
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 10,
    parameter int unsigned Ports = 4,
    parameter logic [Width-1:0] Default = '0,
    parameter int unsigned Busy = 8  // lookup cycles in each crossing of ten
) (
    input  logic clk,
    input  logic rst_n,
    output bit   done_o,
    output int   errors_o
);

  import dtau_pkg::*;

  localparam int unsigned AddrBits = $clog2(Words);
  localparam int unsigned CodeBits = (Width == 32) ? 39 : (Width == 18) ? 24 :
      (Width == 16) ? 22 : (Width == 10) ? 15 : 13;
  localparam logic [31:0] DataMask = 32'((64'd1 << Width) - 1);
  localparam int unsigned ReplicaBits = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned EventBits = $clog2(3 * Ports + 1);
  localparam int unsigned CrossingCycles = 10;
  localparam int unsigned WinWaitMax = 64;

  typedef struct {
    logic [Width-1:0] data;
    bit               sec;
    bit               ded;
  } result_t;

  // DUT
  logic                                          active_bank;
  logic          [      Ports-1:0]               lookup_valid;
  logic          [      Ports-1:0]               lookup_bank;
  logic          [      Ports-1:0][AddrBits-1:0] lookup_addr;
  logic          [      Ports-1:0]               lookup_cand;
  logic          [            1:0]               lookup_next;
  logic          [      Ports-1:0]               result_valid;
  logic          [      Ports-1:0][   Width-1:0] result_data;
  logic          [      Ports-1:0]               result_sec;
  logic          [      Ports-1:0]               result_ded;
  dtau_win_req_t                                 win_req;
  dtau_win_rsp_t                                 win_rsp;
  logic                                          init_done;
  logic          [  EventBits-1:0]               sec_count;
  logic          [  EventBits-1:0]               ded_count;
  logic                                          cap_valid;
  logic                                          cap_bank;
  logic          [ReplicaBits-1:0]               cap_replica;
  logic          [   AddrBits-1:0]               cap_addr;

  dtau_lut #(
      .Words  (Words),
      .Width  (Width),
      .Ports  (Ports),
      .Default(Default)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .active_bank_i (active_bank),
      .lookup_valid_i(lookup_valid),
      .lookup_bank_i (lookup_bank),
      .lookup_addr_i (lookup_addr),
      .lookup_cand_i (lookup_cand),
      .lookup_next_i (lookup_next),
      .lookup_valid_o(result_valid),
      .lookup_data_o (result_data),
      .lookup_sec_o  (result_sec),
      .lookup_ded_o  (result_ded),
      .win_req_i     (win_req),
      .win_rsp_o     (win_rsp),
      .init_done_o   (init_done),
      .sec_count_o   (sec_count),
      .ded_count_o   (ded_count),
      .cap_valid_o   (cap_valid),
      .cap_bank_o    (cap_bank),
      .cap_replica_o (cap_replica),
      .cap_addr_o    (cap_addr)
  );

  // BOOKKEEPING
  int cycle;
  int contents[2][Words];  // reference data per bank
  logic [CodeBits-1:0] upset_orig[int];  // stored word before the upset
  int upset_ones[int];  // flipped bits seen now
  int upset_kind[int];  // bits flipped by the testbench
  result_t expected[Ports][$];
  int lookups_checked;
  int lookup_sec_events;
  int lookup_ded_events;
  int scrub_fixes;
  int sec_seen;
  int ded_seen;
  int captures;
  int race_hits;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors_o++;
    $error("MISMATCH %s cycle %0d: %s", Name, cycle, text);
  endfunction

  function automatic int key_of(int bank, int replica, int addr);
    return (bank * Ports + replica) * Words + addr;
  endfunction

  // RAM BACKDOOR
  // Upsets are flipped straight into the replica arrays. Each replica's
  // block also predicts the lookups it serves and follows its upset words,
  // counting a single flip that turns back into the stored word as a scrub.
  int          poke_bank;
  int          poke_replica;
  int          poke_addr;
  logic [63:0] poke_mask;
  event        poke_event;

  for (genvar bank = 0; bank < 2; bank++) begin : gen_door_bank
    for (genvar replica = 0; replica < Ports; replica++) begin : gen_door_replica
      always @(poke_event) begin
        if (poke_bank == bank && poke_replica == replica) begin
          int key;
          key = key_of(bank, replica, poke_addr);
          if (!upset_orig.exists(key)) begin
            upset_orig[key] = u_dut.gen_bank[bank].gen_replica[replica].u_ram.mem[poke_addr];
            upset_kind[key] = 0;
            upset_ones[key] = 0;
          end
          u_dut.gen_bank[bank].gen_replica[replica].u_ram.mem[poke_addr] ^= poke_mask[CodeBits-1:0];
          upset_kind[key] += $countones(poke_mask[CodeBits-1:0]);
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
          if (lookup_valid[replica] && lookup_bank[replica] == 1'(bank)) begin
            result_t want;
            int      key;
            int      ones;
            key  = key_of(bank, replica, int'(lookup_addr[replica]));
            ones = 0;
            if (upset_orig.exists(key)) begin
              ones = $countones(u_dut.gen_bank[bank].gen_replica[replica].u_ram.mem[lookup_addr[replica]] ^
                  upset_orig[key]);
            end
            if (!init_done) ones = 0;
            want.sec = (ones == 1);
            want.ded = (ones == 2);
            want.data = (!init_done || want.ded) ? Default :
                Width'(contents[bank][lookup_addr[replica]]);
            expected[replica].push_back(want);
            if (lookup_cand[replica] && want.sec) lookup_sec_events++;
            if (lookup_cand[replica] && want.ded) lookup_ded_events++;
          end

          foreach (upset_orig[key]) begin
            if (key / Words == bank * Ports + replica) begin
              int ones;
              ones = $countones(
                  u_dut.gen_bank[bank].gen_replica[replica].u_ram.mem[key%Words] ^ upset_orig[key]);
              if (upset_ones[key] == 1 && ones == 0) scrub_fixes++;
              upset_ones[key] = ones;
            end
          end
        end
      end
    end
  end

  task automatic upset(int bank, int replica, int addr, int flips);
    logic [63:0] mask;
    mask = '0;
    while ($countones(mask) < flips) mask[$urandom_range(CodeBits-1)] = 1'b1;
    @(negedge clk);
    poke_bank    = bank;
    poke_replica = replica;
    poke_addr    = addr;
    poke_mask    = mask;
    ->poke_event;
    @(posedge clk);
  endtask

  // An address of the replica without an upset, in use or repaired.
  function automatic int free_addr(int bank, int replica);
    int addr;
    do addr = $urandom_range(Words - 1); while (upset_orig.exists(key_of(bank, replica, addr)));
    return addr;
  endfunction

  // Upsets of a word end with a window write to it.
  function automatic void forget(int bank, int addr);
    for (int replica = 0; replica < Ports; replica++) begin
      int key;
      key = key_of(bank, replica, addr);
      if (upset_orig.exists(key)) begin
        upset_orig.delete(key);
        upset_ones.delete(key);
        upset_kind.delete(key);
      end
    end
  endfunction

  // LOOKUP SCHEDULE
  // Crossings of ten cycles look up in their first Busy cycles, all ports
  // together on the bank of the crossing, as calibration and isolation do.
  // Half the addresses go to words with an upset when there are some.
  bit                             crossings_on;
  bit                             random_banks;
  int                             phase;
  bit                             plan_bank;
  logic [Ports-1:0][AddrBits-1:0] plan_addr;
  logic [Ports-1:0]               plan_cand;
  bit                             plan_valid;

  function automatic int pick_addr(int bank, int replica);
    int keys[$];
    foreach (upset_orig[key]) begin
      if (key / Words == bank * Ports + replica) keys.push_back(key % Words);
    end
    if (keys.size() > 0 && $urandom_range(1) == 1) return keys[$urandom_range(keys.size()-1)];
    return $urandom_range(Words - 1);
  endfunction

  always @(negedge clk) begin
    bit next_valid;
    bit next_bank;
    lookup_valid = plan_valid ? '1 : '0;
    lookup_bank  = plan_valid ? {Ports{plan_bank}} : Ports'($urandom);
    lookup_addr  = plan_addr;
    lookup_cand  = plan_cand;

    phase        = (phase + 1) % CrossingCycles;
    next_valid   = crossings_on && phase < Busy;
    next_bank    = plan_bank;
    if (phase == 0) next_bank = random_banks ? 1'($urandom) : active_bank;
    plan_valid = next_valid;
    plan_bank  = next_bank;
    for (int port = 0; port < Ports; port++) begin
      plan_addr[port] = AddrBits'(pick_addr(next_bank, port));
      plan_cand[port] = ($urandom_range(9) < 8);
    end
    lookup_next = next_valid ? (2'b01 << next_bank) : 2'b00;
  end

  // RESULT AND EVENT MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < Ports; port++) begin
        if (result_valid[port]) begin
          result_t want;
          if (expected[port].size() == 0) begin
            fail($sformatf("port %0d result without a lookup", port));
          end else begin
            want = expected[port].pop_front();
            if (result_data[port] !== want.data || result_sec[port] !== want.sec ||
                result_ded[port] !== want.ded) begin
              fail($sformatf(
                   "port %0d expected %h sec %0d ded %0d, seen %h sec %0d ded %0d",
                   port,
                   want.data,
                   want.sec,
                   want.ded,
                   result_data[port],
                   result_sec[port],
                   result_ded[port]
                   ));
            end
            lookups_checked++;
          end
        end
      end

      sec_seen += int'(sec_count);
      ded_seen += int'(ded_count);
      if (cap_valid) begin
        int key;
        captures++;
        key = key_of(int'(cap_bank), int'(cap_replica), int'(cap_addr));
        if (ded_count == 0) fail("capture without an uncorrectable count");
        if (!upset_kind.exists(key) || upset_kind[key] != 2) begin
          fail($sformatf(
               "capture of bank %0d replica %0d address %0d, no double upset there",
               cap_bank,
               cap_replica,
               cap_addr
               ));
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
    rdata = win_rsp.rdata;
    error = win_rsp.error;
    @(negedge clk);
    win_req = '0;
  endtask

  task automatic win_write(int addr, int data);
    int rdata;
    bit error;
    win_access(1'b1, 1'b0, addr, data, rdata, error);
    if (error) fail($sformatf("window write to %0d refused", addr));
    contents[!active_bank][addr] = data & DataMask;
    forget(int'(!active_bank), addr);
  endtask

  task automatic win_check(int addr, bit active, bit want_error = 1'b0);
    int rdata;
    bit error;
    int want;
    want = want_error ? 0 : contents[active?active_bank : !active_bank][addr];
    win_access(1'b0, active, addr, 0, rdata, error);
    if (error !== want_error || rdata != want) begin
      fail($sformatf(
           "window read %0d active %0d expected %h error %0d, seen %h error %0d",
           addr,
           active,
           want,
           want_error,
           rdata,
           error
           ));
    end
  endtask

  task automatic program_shadow();
    for (int addr = 0; addr < Words; addr++) begin
      win_write(addr, $urandom_range(DataMask) | (int'($urandom_range(1)) << 20));
    end
  endtask

  // SCRUB PAIR AGAINST A WINDOW WRITE
  // The write is raised in the cycle after the scrubber read the word, so it
  // meets the write-back of the pair and must land after it.
  task automatic scrub_race();
    int addr;
    bit shadow;
    int data;
    int rdata;
    bit error;
    shadow = !active_bank;
    addr   = free_addr(int'(shadow), 0);
    upset(int'(shadow), 0, addr, 1);
    do
      @(negedge clk);
    while (!(u_dut.scrub_start[shadow] && u_dut.scrub_addr_q[shadow] == AddrBits'(addr)));
    data = $urandom_range(DataMask);
    @(posedge clk);
    fork
      win_access(1'b1, 1'b0, addr, data, rdata, error);
      begin
        @(posedge clk);
        if (u_dut.scrub_check_q[shadow] && win_req.valid && win_req.write) race_hits++;
      end
    join
    if (error) fail("window write in the scrub race refused");
    contents[shadow][addr] = data;
    forget(int'(shadow), addr);
    win_check(addr, 1'b0);
  endtask

  // SEQUENCE
  initial begin
    int rdata;
    bit error;
    int singles[$];
    int doubles[$];
    int init_cycles;

    done_o = 1'b0;
    errors_o = 0;
    cycle = 0;
    phase = 0;
    active_bank = 1'b0;
    crossings_on = 1'b0;
    random_banks = 1'b0;
    plan_valid = 1'b0;
    plan_bank = 1'b0;
    plan_addr = '0;
    plan_cand = '0;
    win_req = '0;
    lookups_checked = 0;
    lookup_sec_events = 0;
    lookup_ded_events = 0;
    scrub_fixes = 0;
    sec_seen = 0;
    ded_seen = 0;
    captures = 0;
    race_hits = 0;
    foreach (contents[bank, addr]) contents[bank][addr] = int'(Default);

    // Init pass, with lookups running and a window read waiting for it
    @(posedge rst_n);
    crossings_on = 1'b1;
    init_cycles  = cycle;
    win_check(3, 1'b0);
    init_cycles = cycle - init_cycles;
    if (!init_done || init_cycles < Words)
      fail($sformatf("init done after %0d cycles", init_cycles));
    win_check(Words - 1, 1'b1);

    // Both banks programmed, the bank swapped between them as after a commit
    program_shadow();
    @(negedge clk);
    active_bank = 1'b1;
    program_shadow();
    for (int sample = 0; sample < 32; sample ++) begin
      win_check($urandom_range(Words - 1), 1'(sample % 2));
    end

    // Lookups on both banks
    random_banks = 1'b1;
    repeat (200 * CrossingCycles) @(negedge clk);

    // Single and double upsets in every replica of both banks, then one
    // scrub pass with lookups running
    for (int bank = 0; bank < 2; bank++) begin
      for (int replica = 0; replica < Ports; replica++) begin
        for (int count = 0; count < 5; count++) begin
          int addr;
          addr = free_addr(bank, replica);
          upset(bank, replica, addr, (count == 0) ? 2 : 1);
          if (count == 0) doubles.push_back(key_of(bank, replica, addr));
          else singles.push_back(key_of(bank, replica, addr));
        end
      end
    end
    repeat ((Words + 2) * CrossingCycles) @(negedge clk);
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
    if (captures == 0) fail("no capture of an uncorrectable word");

    // Window reads of replica 0: corrected on a single upset, refused on a
    // double one, then a double upset cleared by a write
    crossings_on = 1'b0;
    repeat (CrossingCycles) @(negedge clk);
    begin
      int addr;
      addr = free_addr(int'(!active_bank), 0);
      upset(int'(!active_bank), 0, addr, 2);
      win_check(addr, 1'b0, 1'b1);
      win_write(addr, 5);
      win_check(addr, 1'b0);
      addr = free_addr(int'(active_bank), 0);
      upset(int'(active_bank), 0, addr, 1);
      win_check(addr, 1'b1);
    end

    // Scrub pairs against window writes in the shadow bank
    for (int trial = 0; trial < 4; trial++) begin
      scrub_race();
    end
    if (race_hits != 4)
      fail($sformatf("window write met the scrub pair %0d of 4 times", race_hits));

    // A write to the active bank and an address beyond the LUT are refused
    win_access(1'b1, 1'b1, 0, 1, rdata, error);
    if (!error) fail("window write to the active bank accepted");
    win_access(1'b0, 1'b0, Words, 0, rdata, error);
    if (!error || rdata != 0) fail("window read beyond the LUT accepted");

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
    foreach (expected[port]) begin
      if (expected[port].size() != 0)
        fail($sformatf("port %0d lost %0d results", port, expected[port].size()));
    end
    $display(
        "%s: %0d lookups, %0d corrected (%0d by lookups, %0d scrub fixes), %0d uncorrectable, %0d captures",
        Name, lookups_checked, sec_seen, lookup_sec_events, scrub_fixes, ded_seen, captures);
    if (lookups_checked == 0 || scrub_fixes == 0 || lookup_sec_events == 0 ||
        lookup_ded_events == 0) begin
      fail("a case was not exercised");
    end
    done_o = 1'b1;
  end

endmodule

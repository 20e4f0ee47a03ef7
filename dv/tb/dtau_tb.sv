module dtau_tb #(
    parameter int Region = -1  // 0 and up: one region of dtau_ring_tb, files from +ring=DIR
);
  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int NumLinks = int'(Cfg.NumLinks);
  localparam int NumTx = int'(NumTxLinks);  // tau 0 and 1, e/gamma 2 and 3, jets 4 and 5, sums 6, di-tau 7
  localparam int NumExch = int'(NumExchLanes);
  localparam int ResetCycles = 10;
  localparam int ResetIdle = 2;  // cycles from rst_ni rising to the first VALID the slave sees
  localparam int WatchdogCycles = 1000;
  localparam int MaxMismatches = 20;
  localparam int LatencyTarget = int'(OutputLatency);
  localparam int SumsLatencyTarget = int'(SumsLatency);
  localparam int SumsDelay = int'(SumsOffset) - int'(OutputOffset);  // link 6 after the others
  localparam int DitauLatencyTarget = int'(DitauLatency);
  localparam int DitauDelay = int'(DitauOffset) - int'(OutputOffset);  // link 7 after link 6
  localparam int LatencyLimit = 48;
  localparam int MatchWindow = 100;  // cycles searched around the expected word 0

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------

  typedef string token_q_t[$];

  typedef struct {
    int          cycle;
    int          link;
    logic [31:0] data;
    logic        valid;
    logic        sof;
  } link_word_t;

  typedef struct {
    int cycle;
    int count;
  } reset_pulse_t;

  typedef enum {
    AxiWrite,
    AxiRead,
    AxiPoll,
    AxiRange,
    AxiTimed
  } axi_kind_e;

  typedef struct {
    axi_kind_e   kind;
    int          cycle;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [1:0]  resp;
    int          tries;
    int          first;  // timed read: AR handshake cycle of its first table entry, write: its
                         // AW handshake cycle, or -1 when any is allowed
    int          entry;  // timed read: index of its first table entry
  } axi_cmd_t;

  typedef struct {
    int bx;
    int ref_cycle;
    int cycle;
  } crossing_t;

  typedef struct {
    int cycle;
    int bx;
  } frame_start_t;

  typedef struct {
    int          cycle;
    int          lut;
    int          bank;
    int          replica;
    int          addr;
    logic [63:0] mask;
    logic [63:0] injected;
    bit          applied;
    bit          every_cycle;
    int          gone;       // edge by which the word was rewritten, -1 while in place
  } upset_t;

  typedef struct {
    int          cycle;
    int          lut;
    int          bank;
    int          replica;
    int          addr;
    logic [63:0] code;
  } word_check_t;

  typedef struct {
    int   cycle;
    logic value;
  } irq_check_t;

  typedef struct {
    int   cycle;
    logic value;
  } level_t;  // a pin level from a cycle on

  typedef struct {
    int          cycle;
    int          link;
    bit          clear;      // PZ: clear the receiver, PX: check it
    logic        locked;
    int unsigned errors;
    int unsigned losses;
  } prbs_check_t;  // far-end receiver of an output link

  typedef struct {
    int cycle;
    int ram;    // 0 latency buffer, 1 derandomizer
    int addr;
    int first;  // first of its bits in ram_bits
    int count;
  } ram_upset_t;

  typedef struct {
    int first;
    int last;
    int addr;
    int bits;    // first of its bits in ram_bits
    int count;
    int writes;  // writes of the row flipped so far
  } write_upset_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic           clk;
  logic           rst_ni;
  logic           bc0;
  dtau_link_t     link_rx        [NumLinks];
  dtau_link_t     exch_rx        [NumExch];
  dtau_link_t     link_tx        [NumTx];
  dtau_axil_req_t axil_req;
  dtau_axil_rsp_t axil_rsp;
  logic           irq;
  logic           l1a;
  logic           ecr;
  dtau_daq_t      daq_tx;
  logic           daq_ready;
  logic           busy;
  dtau_link_t     ring_rx        [NumExchLanes];  // driven by dtau_ring_tb
  dtau_link_t     dut_exch       [NumExch];
  logic           region_done;
  logic           region_failed;

  // In a ring the benches of the neighbours feed the exchange inputs, so E lines are ignored.
  for (genvar l = 0; l < NumExch; l++) begin : g_exch
    assign dut_exch[l] = (Region >= 0) ? ring_rx[l] : exch_rx[l];
  end

  dtau_top #(
      .Cfg(dtau_pkg::CfgBuild)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .bc0_i     (bc0),
      .link_rx_i (link_rx),
      .exch_rx_i (dut_exch),
      .link_tx_o (link_tx),
      .axil_req_i(axil_req),
      .axil_rsp_o (axil_rsp),
      .irq_o      (irq),
      .l1a_i      (l1a),
      .ecr_i      (ecr),
      .daq_tx_o   (daq_tx),
      .daq_ready_i(daq_ready),
      .busy_o     (busy)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  int          cycle;  // edge being sampled at posedge, edge being driven at negedge
  logic        armed;
  int unsigned assert_failures;

  dtau_tb_props props (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .armed_i   (armed),
      .cycle_i   (cycle),
      .link_tx_i (link_tx),
      .axil_req_i(axil_req),
      .axil_rsp_i(axil_rsp),
      .irq_i     (irq),
      .failures_o(assert_failures)
  );

  int unsigned daq_failures;

  dtau_tb_daq sink (
      .clk_i     (clk),
      .rst_ni    (rst_ni),
      .armed_i   (armed),
      .cycle_i   (cycle),
      .daq_i     (daq_tx),
      .ready_i   (daq_ready),
      .busy_i    (busy),
      .failures_o(daq_failures)
  );

  logic        prbs_clear [NumTx];
  logic        prbs_locked[NumTx];
  int unsigned prbs_errors[NumTx];
  int unsigned prbs_words [NumTx];
  int unsigned prbs_losses[NumTx];

  for (genvar j = 0; j < NumTx; j++) begin : g_prbs_rx
    dtau_tb_prbs_rx rx (
        .clk_i   (clk),
        .clear_i (prbs_clear[j]),
        .link_i  (link_tx[j]),
        .locked_o(prbs_locked[j]),
        .errors_o(prbs_errors[j]),
        .words_o (prbs_words[j]),
        .losses_o(prbs_losses[j])
    );
  end

  // ---------------------------------------------------------------------------
  // STIMULUS AND EXPECTED DATA
  // ---------------------------------------------------------------------------

  link_word_t   link_words [$];
  link_word_t   exch_words [$];  // link field holds the exchange lane
  int           bc0_cycles [$];
  reset_pulse_t resets     [$];
  axi_cmd_t     axi_cmds   [$];
  logic [31:0]  timed_data [$];  // expected data of timed reads by AR handshake cycle
  logic [31:0]  timed_mask [$];
  int           end_cycle;
  int           quiet_cycle;  // block idle from here, so the run may end before END
  upset_t       upsets     [$];
  word_check_t  word_checks[$];
  irq_check_t   irq_checks [$];
  int           l1a_cycles [$];
  int           ecr_cycles [$];
  level_t       ready_levels[$];
  ram_upset_t   ram_upsets [$];
  write_upset_t write_upsets[$];
  int           write_flips[$];  // write upsets whose row the clock edge just wrote
  int           ram_bits   [$];
  prbs_check_t  prbs_checks[$];
  int           prbs_index;

  logic [32:0]  expected   [longint];  // {sof, data} by cycle * NumTx + link
  logic [31:0]  open_mask  [longint];  // bits that may differ unless the proof holds
  int           proof_first[longint];
  int           proof_count[longint];
  int           proof_ids  [$];
  bit           crc_word   [longint];
  crossing_t    crossings  [$];
  frame_start_t frame_starts[NumTx][$];
  logic [33:0]  daq_expected[int];  // {sof, eof, data} by cycle
  logic [31:0]  daq_mask   [int];
  bit           daq_crc    [int];  // CRC word of the fragment, rebuilt from the words taken
  int           fragment_l1a[int];  // cycle of the L1A by cycle of word 0
  level_t       busy_levels[$];

  int           errors;
  int           mismatches;
  int           expected_words;
  int           checked_words;
  logic [31:0]  rng_state;
  int           axi_done_count;
  int           axi_held_cycles;
  int           axi_finish_cycle;
  logic         axi_idle;
  int           upset_index;
  int           word_check_index;
  int           irq_check_index;
  int           open_words;
  int           proved_words;
  int           crc_words;
  logic [31:0]  tx_frame   [NumTx][FrameWords];
  int           tx_index   [NumTx];
  int           l1a_index;
  int           ecr_index;
  int           ready_index;
  int           ram_upset_index;
  int           busy_index;
  logic         busy_expect;
  logic [31:0]  daq_words  [$];  // words of the fragment taken so far
  int           daq_expected_words;
  int           daq_checked_words;
  int           daq_fragments;
  int           daq_taken_words;
  int           daq_first_start;
  int           daq_last_end;
  int           daq_words_done;  // words taken up to the last word of the last whole fragment
  int           daq_latency_count;
  int           daq_latency_min;
  int           daq_latency_max;
  int           daq_latency_free;
  int           busy_rises;
  logic         busy_seen;

  // ---------------------------------------------------------------------------
  // REPORTING
  // ---------------------------------------------------------------------------

  function automatic void report_mismatch(int at_cycle, string text);
    mismatches++;
    if (mismatches <= MaxMismatches) $display("MISMATCH cycle %0d %s", at_cycle, text);
  endfunction

  function automatic void report_error(string text);
    errors++;
    $display("ERROR %s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // FILE PARSING
  // ---------------------------------------------------------------------------

  function automatic token_q_t split_line(string line);
    token_q_t tokens;
    int start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      byte ch = (i < line.len()) ? line[i] : " ";
      bit  space = ch inside {" ", "\t", "\n", 8'h0D, "#"};  // 8'h0D: CR of DOS line ends
      if (space && start >= 0) begin
        tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!space && start < 0) begin
        start = i;
      end
      if (ch == "#") break;
    end
    return tokens;
  endfunction

  function automatic bit parse_dec(string text, output int value);
    value = 0;
    if (text.len() == 0 || text.len() > 9) return 0;
    for (int i = 0; i < text.len(); i++) if (!(text[i] inside {["0" : "9"]})) return 0;
    value = text.atoi();
    return 1;
  endfunction

  function automatic bit parse_hex(string text, output logic [31:0] value);
    int fields;
    value = '0;
    if (text.len() == 0 || text.len() > 8) return 0;
    for (int i = 0; i < text.len(); i++) begin
      if (!(text[i] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) return 0;
    end
    fields = $sscanf(text, "%h", value);
    return fields == 1;
  endfunction

  function automatic bit parse_hex64(string text, output logic [63:0] value);
    int fields;
    value = '0;
    if (text.len() == 0 || text.len() > 16) return 0;
    for (int i = 0; i < text.len(); i++) begin
      if (!(text[i] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) return 0;
    end
    fields = $sscanf(text, "%h", value);
    return fields == 1;
  endfunction

  function automatic bit parse_drive_line(token_q_t tokens, int prev_cycle, output string why);
    int          at;
    int          link;
    int          valid;
    int          sof;
    int          count;
    int          resp;
    int          tries;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [63:0] code;
    int          lut;
    int          bank;
    int          replica;
    int          word;
    int          value;
    int          first;
    why = "";
    if (tokens.size() < 2 || !parse_dec(tokens[0], at)) begin
      why = "expected <cycle> <kind>";
      return 0;
    end
    if (at < prev_cycle) begin
      why = "cycles must ascend";
      return 0;
    end
    if (end_cycle >= 0) begin
      why = "line after END";
      return 0;
    end

    case (tokens[1])
      "L": begin
        if (tokens.size() != 6 || !parse_dec(tokens[2], link) || !parse_hex(tokens[3], data) ||
            !parse_dec(tokens[4], valid) || !parse_dec(tokens[5], sof) || link >= NumLinks ||
            valid > 1 || sof > 1) begin
          why = "bad link line";
          return 0;
        end
        link_words.push_back('{at, link, data, valid[0], sof[0]});
      end
      "E": begin
        if (tokens.size() != 6 || !parse_dec(tokens[2], link) || !parse_hex(tokens[3], data) ||
            !parse_dec(tokens[4], valid) || !parse_dec(tokens[5], sof) || link >= NumExch ||
            valid > 1 || sof > 1) begin
          why = "bad exchange line";
          return 0;
        end
        exch_words.push_back('{at, link, data, valid[0], sof[0]});
      end
      "B": begin
        if (tokens.size() != 2) begin
          why = "bad bc0 line";
          return 0;
        end
        bc0_cycles.push_back(at);
      end
      "RST": begin
        if (tokens.size() != 3 || !parse_dec(tokens[2], count)) begin
          why = "bad reset line";
          return 0;
        end
        resets.push_back('{at, count});
      end
      "W": begin
        // Parse the optional handshake cycle on its own, because Verilator ran parse_dec
        // behind a false && term and overwrote the default.
        if (tokens.size() < 5 || tokens.size() > 6 || !parse_hex(tokens[2], addr) ||
            !parse_hex(tokens[3], data) || !parse_dec(tokens[4], resp) || resp > 3) begin
          why = "bad write line";
          return 0;
        end
        first = -1;
        if (tokens.size() == 6) begin
          if (!parse_dec(tokens[5], first)) begin
            why = "bad write line";
            return 0;
          end
        end
        axi_cmds.push_back('{AxiWrite, at, addr, data, '1, resp[1:0], 1, first, 0});
      end
      "R": begin
        if (tokens.size() != 6 || !parse_hex(tokens[2], addr) || !parse_hex(tokens[3], data) ||
            !parse_hex(tokens[4], mask) || !parse_dec(tokens[5], resp) || resp > 3) begin
          why = "bad read line";
          return 0;
        end
        axi_cmds.push_back('{AxiRead, at, addr, data, mask, resp[1:0], 1, 0, 0});
      end
      "P": begin
        if (tokens.size() != 6 || !parse_hex(tokens[2], addr) || !parse_hex(tokens[3], data) ||
            !parse_hex(tokens[4], mask) || !parse_dec(tokens[5], tries) || tries < 1) begin
          why = "bad poll line";
          return 0;
        end
        axi_cmds.push_back('{AxiPoll, at, addr, data, mask, AxiOkay, tries, 0, 0});
      end
      "N": begin
        if (tokens.size() != 6 || !parse_hex(tokens[2], addr) || !parse_hex(tokens[3], data) ||
            !parse_hex(tokens[4], mask) || !parse_dec(tokens[5], resp) || resp > 3) begin
          why = "bad range read line";
          return 0;
        end
        axi_cmds.push_back('{AxiRange, at, addr, data, mask, resp[1:0], 1, 0, 0});
      end
      "T": begin
        if (tokens.size() < 6 || !parse_hex(tokens[2], addr) || !parse_dec(tokens[3], resp) ||
            resp > 3 || !parse_dec(tokens[4], first) || !parse_dec(tokens[5], count) ||
            count < 1 || tokens.size() != 6 + 2 * count) begin
          why = "bad timed read line";
          return 0;
        end
        axi_cmds.push_back('{AxiTimed, at, addr, '0, '0, resp[1:0], count, first,
                             timed_data.size()});
        for (int i = 0; i < count; i++) begin
          if (!parse_hex(tokens[6+2*i], data) || !parse_hex(tokens[7+2*i], mask)) begin
            why = "bad timed read line";
            return 0;
          end
          timed_data.push_back(data);
          timed_mask.push_back(mask);
        end
      end
      "U", "K": begin
        if (tokens.size() != 7 || !parse_dec(tokens[2], lut) || !parse_dec(tokens[3], bank) ||
            !parse_dec(tokens[4], replica) || !parse_dec(tokens[5], word) ||
            !parse_hex64(tokens[6], code) || !lut_word_exists(lut, bank, replica, word)) begin
          why = {"bad LUT word line or word out of reach of this build: ", tokens[1]};
          return 0;
        end
        if (tokens[1] == "U") begin
          upsets.push_back('{at, lut, bank, replica, word, code, '0, 0, 0, -1});
        end else begin
          word_checks.push_back('{at, lut, bank, replica, word, code});
        end
      end
      "IRQ": begin
        if (tokens.size() != 3 || !parse_dec(tokens[2], value) || value > 1) begin
          why = "bad irq line";
          return 0;
        end
        irq_checks.push_back('{at, value[0]});
      end
      "L1A", "ECR": begin
        if (tokens.size() != 2) begin
          why = "bad strobe line";
          return 0;
        end
        if (tokens[1] == "L1A") l1a_cycles.push_back(at);
        else ecr_cycles.push_back(at);
      end
      "DR": begin
        if (tokens.size() != 3 || !parse_dec(tokens[2], value) || value > 1) begin
          why = "bad DAQ ready line";
          return 0;
        end
        ready_levels.push_back('{at, value[0]});
      end
      "V": begin
        int ram;
        int addr_index;
        if (tokens.size() < 5 || !parse_dec(tokens[2], ram) || !parse_dec(tokens[3], addr_index) ||
            ram > 1 || addr_index >= ram_depth(ram)) begin
          why = "bad RAM upset line or row out of reach of this build";
          return 0;
        end
        ram_upsets.push_back('{at, ram, addr_index, ram_bits.size(), tokens.size() - 4});
        for (int i = 4; i < tokens.size(); i++) begin
          if (!parse_dec(tokens[i], word) || word >= int'(ReadoutRowBits)) begin
            why = "bad RAM upset bit";
            return 0;
          end
          ram_bits.push_back(word);
        end
      end
      "PX", "PZ": begin
        int locked;
        int losses;
        if (tokens[1] == "PZ") begin
          if (tokens.size() != 3 || !parse_dec(tokens[2], link) || link >= NumTx) begin
            why = "bad receiver clear line";
            return 0;
          end
          prbs_checks.push_back('{at, link, 1, 1'b0, 0, 0});
        end else begin
          if (tokens.size() != 6 || !parse_dec(tokens[2], link) || link >= NumTx ||
              !parse_dec(tokens[3], locked) || locked > 1 || !parse_dec(tokens[4], value) ||
              !parse_dec(tokens[5], losses)) begin
            why = "bad receiver check line";
            return 0;
          end
          prbs_checks.push_back('{at, link, 0, locked[0], value, losses});
        end
      end
      "VW": begin
        int addr_index;
        int last;
        if (tokens.size() < 5 || !parse_dec(tokens[2], addr_index) || !parse_dec(tokens[3], last) ||
            last < at || addr_index >= ram_depth(1)) begin
          why = "bad RAM write upset line or row out of reach of this build";
          return 0;
        end
        write_upsets.push_back('{at, last, addr_index, ram_bits.size(), tokens.size() - 4, 0});
        for (int i = 4; i < tokens.size(); i++) begin
          if (!parse_dec(tokens[i], word) || word >= int'(ReadoutRowBits)) begin
            why = "bad RAM upset bit";
            return 0;
          end
          ram_bits.push_back(word);
        end
      end
      "QUIET": begin
        if (tokens.size() != 2 || quiet_cycle >= 0) begin
          why = "bad or second QUIET line";
          return 0;
        end
        quiet_cycle = at;
      end
      "END": begin
        if (tokens.size() != 2 || at < 1) begin
          why = "bad END line";
          return 0;
        end
        end_cycle = at;
      end
      default: begin
        why = {"unknown kind ", tokens[1]};
        return 0;
      end
    endcase
    return 1;
  endfunction

  task automatic load_drive(string path);
    int       fd;
    int       line_number = 0;
    int       prev_cycle = 0;
    string    line;
    string    why;
    token_q_t tokens;
    bit       initial_reset = 0;

    end_cycle = -1;
    quiet_cycle = -1;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error({"cannot open drive file ", path});
      return;
    end
    while ($fgets(line, fd) != 0) begin
      line_number++;
      tokens = split_line(line);
      if (tokens.size() == 0) continue;
      if (!parse_drive_line(tokens, prev_cycle, why)) begin
        report_error($sformatf("%s line %0d: %s", path, line_number, why));
        if (errors >= MaxMismatches) break;
        continue;
      end
      void'(parse_dec(tokens[0], prev_cycle));
    end
    $fclose(fd);

    if (end_cycle < 0) report_error({path, " has no END line"});
    foreach (resets[i]) if (resets[i].cycle == 0) initial_reset = 1;
    if (!initial_reset) resets.push_front('{0, ResetCycles});
  endtask

  task automatic load_expect(string path);
    int          fd;
    int          line_number = 0;
    int          at;
    int          link;
    int          sof;
    int          bx;
    int          ref_cycle;
    logic [31:0] data;
    logic [31:0] mask;
    string       line;
    token_q_t    tokens;
    bit          ok;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error({"cannot open expect file ", path});
      return;
    end
    while ($fgets(line, fd) != 0) begin
      line_number++;
      tokens = split_line(line);
      if (tokens.size() == 0) continue;
      ok = tokens.size() >= 2 && parse_dec(tokens[0], at) && at <= end_cycle &&
          (at >= 1 || tokens[1] == "Y");
      if (ok && tokens[1] == "O") begin
        ok = tokens.size() == 5 && parse_dec(tokens[2], link) && parse_hex(tokens[3], data) &&
            parse_dec(tokens[4], sof) && link < NumTx && sof <= 1 &&
            !expected.exists(longint'(at) * NumTx + longint'(link));
        if (ok) begin
          expected[longint'(at)*NumTx+longint'(link)] = {sof[0], data};
          expected_words++;
        end
      end else if (ok && tokens[1] == "M") begin
        ok = tokens.size() >= 6 && parse_dec(tokens[2], link) && parse_hex(tokens[3], data) &&
            parse_hex(tokens[4], mask) && parse_dec(tokens[5], sof) && link < NumTx && sof <= 1 &&
            !expected.exists(longint'(at) * NumTx + longint'(link));
        if (ok) begin
          longint key = longint'(at) * NumTx + longint'(link);
          expected[key]    = {sof[0], data};
          open_mask[key]   = mask;
          proof_first[key] = proof_ids.size();
          proof_count[key] = tokens.size() - 6;
          for (int i = 6; i < tokens.size(); i++) begin
            int number;
            ok &= parse_dec(tokens[i], number) && number < upsets.size();
            proof_ids.push_back(number);
            if (ok) upsets[number].every_cycle = 1;
          end
          expected_words++;
        end
      end else if (ok && tokens[1] == "C") begin
        ok = tokens.size() == 4 && parse_dec(tokens[2], link) && parse_dec(tokens[3], sof) &&
            link < NumTx && sof == 0 && !expected.exists(longint'(at) * NumTx + longint'(link));
        if (ok) begin
          expected[longint'(at)*NumTx+longint'(link)] = '0;
          crc_word[longint'(at)*NumTx+longint'(link)] = 1;
          expected_words++;
        end
      end else if (ok && tokens[1] == "X") begin
        ok = tokens.size() == 4 && parse_dec(tokens[2], bx) && parse_dec(tokens[3], ref_cycle);
        if (ok) crossings.push_back('{bx, ref_cycle, at});
      end else if (ok && (tokens[1] == "D" || tokens[1] == "DM" || tokens[1] == "DC")) begin
        int field = 2;
        int eof;
        mask = '1;
        data = '0;
        ok = !daq_expected.exists(at) &&
            tokens.size() == ((tokens[1] == "D") ? 5 : (tokens[1] == "DM") ? 6 : 4);
        if (ok && tokens[1] != "DC") ok = parse_hex(tokens[field++], data);
        if (ok && tokens[1] == "DM") ok = parse_hex(tokens[field++], mask);
        ok = ok && parse_dec(tokens[field], sof) && parse_dec(tokens[field+1], eof) && sof <= 1 &&
            eof <= 1;
        if (ok) begin
          daq_expected[at] = {sof[0], eof[0], data};
          if (tokens[1] == "DM") daq_mask[at] = mask;
          if (tokens[1] == "DC") daq_crc[at] = 1;
          daq_expected_words++;
        end
      end else if (ok && tokens[1] == "F") begin
        ok = tokens.size() == 3 && parse_dec(tokens[2], ref_cycle) && !fragment_l1a.exists(at);
        if (ok) fragment_l1a[at] = ref_cycle;
      end else if (ok && tokens[1] == "Y") begin
        ok = tokens.size() == 3 && parse_dec(tokens[2], bx) && bx <= 1;
        if (ok) busy_levels.push_back('{at, bx[0]});
      end else begin
        ok = 0;
      end
      if (!ok) begin
        report_error($sformatf("%s line %0d: bad, duplicate or out-of-range line", path, line_number));
        if (errors >= MaxMismatches) break;
      end
    end
    $fclose(fd);
    crossings.sort() with (item.cycle);
  endtask


  // ---------------------------------------------------------------------------
  // LUT BACKDOOR
  // ---------------------------------------------------------------------------

  // Generate scopes take constant indices only, so every bank and replica has its own line.
`define DTAU_TB_CAL(b, r) dut.u_cand_path.u_cal_lut.gen_bank[b].gen_replica[r].u_ram.mem
`define DTAU_TB_ISO(b, r) dut.u_cand_path.u_iso_lut.gen_bank[b].gen_replica[r].u_ram.mem
`define DTAU_TB_SHAPE(b, r) dut.u_cand_path.u_eg_shape_lut.gen_bank[b].gen_replica[r].u_ram.mem
`define DTAU_TB_HOE(b, r) dut.u_cand_path.u_eg_hoe_lut.gen_bank[b].gen_replica[r].u_ram.mem
`define DTAU_TB_JET(b, r) dut.u_jet_path.u_jet_lut.gen_bank[b].gen_replica[r].u_ram.mem
`ifndef DTAU_BUILD_MIN
`define DTAU_TB_PILEUP dut.u_pileup.gen_lut.u_lut.code_q
`endif

  localparam int LutCal = 0;
  localparam int LutIso = 1;
  localparam int LutPileup = 2;
  localparam int LutShape = 3;
  localparam int LutHoe = 4;
  localparam int LutJet = 5;
  localparam int NumLuts = 6;
  localparam int CalCodeBits = 15;
  localparam int IsoCodeBits = 24;
  localparam int PileupCodeBits = 13;
  localparam int ShapeCodeBits = 39;
  localparam int HoeCodeBits = 22;
  localparam int JetCodeBits = 26;
  localparam int PileupBins = 8;
  localparam int PileupEntries = int'(Cfg.GridCols) / 2;
  localparam int PileupStride = 32;  // window index of entry i in bin b is 32b + i

  function automatic int lut_replicas(int lut);
    case (lut)
      LutCal:    return 4;
      LutIso:    return 2;
      LutPileup: return 1;
      LutShape:  return 2;
      LutHoe:    return 2;
      LutJet:    return 2;
      default:   return 0;
    endcase
  endfunction

  // A netlist keeps no RTL names, so the backdoor is left out at gate level and any
  // case that needs it fails there.
`ifndef DTAU_GATE
  function automatic int lut_depth(int lut);
    case (lut)
      LutCal: return $size(`DTAU_TB_CAL(0, 0));
      LutIso: return $size(`DTAU_TB_ISO(0, 0));
      LutShape: return $size(`DTAU_TB_SHAPE(0, 0));
      LutHoe: return $size(`DTAU_TB_HOE(0, 0));
      LutJet: return $size(`DTAU_TB_JET(0, 0));
      default: return 0;
    endcase
  endfunction
`else
  function automatic int lut_depth(int lut);
    return 0;
  endfunction
`endif

  function automatic bit lut_word_exists(int lut, int bank, int replica, int addr);
    if (bank < 0 || bank > 1 || replica < 0 || replica >= lut_replicas(lut) || addr < 0) return 0;
    if (lut != LutPileup) return addr < lut_depth(lut);
`ifndef DTAU_BUILD_MIN
    return addr / PileupStride < PileupBins && addr % PileupStride < PileupEntries;
`else
    return 0;
`endif
  endfunction

`ifndef DTAU_GATE
  function automatic logic [63:0] lut_peek(int lut, int bank, int replica, int addr);
    case (lut * 8 + bank * 4 + replica)
      0:  return 64'(`DTAU_TB_CAL(0, 0)[addr]);
      1:  return 64'(`DTAU_TB_CAL(0, 1)[addr]);
      2:  return 64'(`DTAU_TB_CAL(0, 2)[addr]);
      3:  return 64'(`DTAU_TB_CAL(0, 3)[addr]);
      4:  return 64'(`DTAU_TB_CAL(1, 0)[addr]);
      5:  return 64'(`DTAU_TB_CAL(1, 1)[addr]);
      6:  return 64'(`DTAU_TB_CAL(1, 2)[addr]);
      7:  return 64'(`DTAU_TB_CAL(1, 3)[addr]);
      8:  return 64'(`DTAU_TB_ISO(0, 0)[addr]);
      9:  return 64'(`DTAU_TB_ISO(0, 1)[addr]);
      12: return 64'(`DTAU_TB_ISO(1, 0)[addr]);
      13: return 64'(`DTAU_TB_ISO(1, 1)[addr]);
`ifndef DTAU_BUILD_MIN
      16: return 64'(`DTAU_TB_PILEUP[0][addr/PileupStride][addr%PileupStride]);
      20: return 64'(`DTAU_TB_PILEUP[1][addr/PileupStride][addr%PileupStride]);
`endif
      24: return 64'(`DTAU_TB_SHAPE(0, 0)[addr]);
      25: return 64'(`DTAU_TB_SHAPE(0, 1)[addr]);
      28: return 64'(`DTAU_TB_SHAPE(1, 0)[addr]);
      29: return 64'(`DTAU_TB_SHAPE(1, 1)[addr]);
      32: return 64'(`DTAU_TB_HOE(0, 0)[addr]);
      33: return 64'(`DTAU_TB_HOE(0, 1)[addr]);
      36: return 64'(`DTAU_TB_HOE(1, 0)[addr]);
      37: return 64'(`DTAU_TB_HOE(1, 1)[addr]);
      40: return 64'(`DTAU_TB_JET(0, 0)[addr]);
      41: return 64'(`DTAU_TB_JET(0, 1)[addr]);
      44: return 64'(`DTAU_TB_JET(1, 0)[addr]);
      45: return 64'(`DTAU_TB_JET(1, 1)[addr]);
      default: return 'x;
    endcase
  endfunction

  function automatic void lut_poke(int lut, int bank, int replica, int addr, logic [63:0] code);
    case (lut * 8 + bank * 4 + replica)
      0:  `DTAU_TB_CAL(0, 0)[addr] = CalCodeBits'(code);
      1:  `DTAU_TB_CAL(0, 1)[addr] = CalCodeBits'(code);
      2:  `DTAU_TB_CAL(0, 2)[addr] = CalCodeBits'(code);
      3:  `DTAU_TB_CAL(0, 3)[addr] = CalCodeBits'(code);
      4:  `DTAU_TB_CAL(1, 0)[addr] = CalCodeBits'(code);
      5:  `DTAU_TB_CAL(1, 1)[addr] = CalCodeBits'(code);
      6:  `DTAU_TB_CAL(1, 2)[addr] = CalCodeBits'(code);
      7:  `DTAU_TB_CAL(1, 3)[addr] = CalCodeBits'(code);
      8:  `DTAU_TB_ISO(0, 0)[addr] = IsoCodeBits'(code);
      9:  `DTAU_TB_ISO(0, 1)[addr] = IsoCodeBits'(code);
      12: `DTAU_TB_ISO(1, 0)[addr] = IsoCodeBits'(code);
      13: `DTAU_TB_ISO(1, 1)[addr] = IsoCodeBits'(code);
`ifndef DTAU_BUILD_MIN
      16: `DTAU_TB_PILEUP[0][addr/PileupStride][addr%PileupStride] = PileupCodeBits'(code);
      20: `DTAU_TB_PILEUP[1][addr/PileupStride][addr%PileupStride] = PileupCodeBits'(code);
`endif
      24: `DTAU_TB_SHAPE(0, 0)[addr] = ShapeCodeBits'(code);
      25: `DTAU_TB_SHAPE(0, 1)[addr] = ShapeCodeBits'(code);
      28: `DTAU_TB_SHAPE(1, 0)[addr] = ShapeCodeBits'(code);
      29: `DTAU_TB_SHAPE(1, 1)[addr] = ShapeCodeBits'(code);
      32: `DTAU_TB_HOE(0, 0)[addr] = HoeCodeBits'(code);
      33: `DTAU_TB_HOE(0, 1)[addr] = HoeCodeBits'(code);
      36: `DTAU_TB_HOE(1, 0)[addr] = HoeCodeBits'(code);
      37: `DTAU_TB_HOE(1, 1)[addr] = HoeCodeBits'(code);
      40: `DTAU_TB_JET(0, 0)[addr] = JetCodeBits'(code);
      41: `DTAU_TB_JET(0, 1)[addr] = JetCodeBits'(code);
      44: `DTAU_TB_JET(1, 0)[addr] = JetCodeBits'(code);
      45: `DTAU_TB_JET(1, 1)[addr] = JetCodeBits'(code);
      default: report_error($sformatf("LUT %0d bank %0d replica %0d out of reach", lut, bank,
                                      replica));
    endcase
  endfunction
`else
  function automatic logic [63:0] lut_peek(int lut, int bank, int replica, int addr);
    report_error("the LUT backdoor has no RTL names to reach in a netlist");
    return 'x;
  endfunction

  function automatic void lut_poke(int lut, int bank, int replica, int addr, logic [63:0] code);
    report_error("the LUT backdoor has no RTL names to reach in a netlist");
  endfunction
`endif

  // Word checks come before the upsets of the same cycle, so a check can see the word that
  // an upset is about to hit.
  function automatic void lut_backdoor(int at);
    while (word_check_index < word_checks.size() && word_checks[word_check_index].cycle <= at) begin
      word_check_t check = word_checks[word_check_index];
      logic [63:0] seen = lut_peek(check.lut, check.bank, check.replica, check.addr);
      word_check_index++;
      if (seen !== check.code) begin
        report_mismatch(at, $sformatf(
                        "LUT %0d bank %0d replica %0d word %0d: expected code %0h, seen %0h",
                        check.lut,
                        check.bank,
                        check.replica,
                        check.addr,
                        check.code,
                        seen
                        ));
      end
    end
    while (upset_index < upsets.size() && upsets[upset_index].cycle <= at) begin
      upset_t item = upsets[upset_index];
      item.injected = lut_peek(item.lut, item.bank, item.replica, item.addr) ^ item.mask;
      item.applied = 1;
      lut_poke(item.lut, item.bank, item.replica, item.addr, item.injected);
      upsets[upset_index] = item;
      upset_index++;
    end
  endfunction

  // An upset is gone once its word no longer holds the injected code. Proofs of masked
  // output words need the exact edge, the pass length only the crossing, so other upsets
  // are sampled once every ten cycles, each time after the edge that ends a crossing
  // counted from their own injection.
  function automatic void watch_upsets(int at);
    for (int i = 0; i < upset_index; i++) begin
      if (upsets[i].gone >= 0) continue;
      if (!upsets[i].every_cycle && (at - upsets[i].cycle) % CyclesPerBx != 1) continue;
      if (lut_peek(upsets[i].lut, upsets[i].bank, upsets[i].replica, upsets[i].addr) !==
          upsets[i].injected) begin
        upsets[i].gone = at - 1;
        if ($countones(upsets[i].mask) > 1) begin
          $display("upset %0d: double-bit word of LUT %0d bank %0d replica %0d address %0d rewritten by edge %0d",
                   i, upsets[i].lut, upsets[i].bank, upsets[i].replica, upsets[i].addr, at - 1);
        end
      end
    end
  endfunction

  function automatic void report_scrub();
    for (int lut = 0; lut < NumLuts; lut++) begin
      for (int bank = 0; bank < 2; bank++) begin
        int singles = 0;
        int rewritten = 0;
        int longest = 0;
        int doubles = 0;
        int kept = 0;
        foreach (upsets[i]) begin
          upset_t item = upsets[i];
          if (item.lut != lut || item.bank != bank || !item.applied) continue;
          if ($countones(item.mask) == 1) begin
            singles++;
            if (item.gone >= 0) begin
              int crossings = (item.gone - item.cycle + CyclesPerBx - 1) / CyclesPerBx;
              rewritten++;
              if (crossings > longest) longest = crossings;
            end
          end else begin
            doubles++;
            if (item.gone < 0) kept++;
          end
        end
        if (singles + doubles > 0) begin
          $display("scrub: LUT %0d bank %0d: %0d of %0d single-bit upsets rewritten, longest %0d crossings; %0d of %0d double-bit upsets left in place",
                   lut, bank, rewritten, singles, longest, kept, doubles);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // READOUT RAM BACKDOOR
  // ---------------------------------------------------------------------------

`ifndef DTAU_GATE
`define DTAU_TB_BUFFER dut.u_readout.u_latency_buffer.u_ram.mem
`define DTAU_TB_DERAND dut.u_readout.u_derand.u_ram.mem
`define DTAU_TB_DERAND_PORT dut.u_readout.u_derand.u_ram

  function automatic int ram_depth(int ram);
    return (ram == 0) ? $size(`DTAU_TB_BUFFER) : $size(`DTAU_TB_DERAND);
  endfunction

  function automatic void ram_flip(int ram, int addr, int bit_index);
    if (ram == 0) `DTAU_TB_BUFFER[addr][bit_index] = ~`DTAU_TB_BUFFER[addr][bit_index];
    else `DTAU_TB_DERAND[addr][bit_index] = ~`DTAU_TB_DERAND[addr][bit_index];
  endfunction

  // Called at the clock edge, before the RAM takes the word, so the port still shows the
  // write of the cycle that the edge ends.
  function automatic void watch_derand_writes(int at);
    if (!(`DTAU_TB_DERAND_PORT.req_i === 1'b1 && `DTAU_TB_DERAND_PORT.we_i === 1'b1)) return;
    foreach (write_upsets[i]) begin
      if (at >= write_upsets[i].first && at <= write_upsets[i].last &&
          int'(`DTAU_TB_DERAND_PORT.addr_i) == write_upsets[i].addr) begin
        write_flips.push_back(i);
      end
    end
  endfunction
`else
  function automatic int ram_depth(int ram);
    return 0;
  endfunction

  function automatic void ram_flip(int ram, int addr, int bit_index);
    report_error("the readout RAM backdoor has no RTL names to reach in a netlist");
  endfunction

  function automatic void watch_derand_writes(int at);
  endfunction
`endif

  function automatic void ram_backdoor(int at);
    while (ram_upset_index < ram_upsets.size() && ram_upsets[ram_upset_index].cycle <= at) begin
      ram_upset_t item = ram_upsets[ram_upset_index];
      for (int i = 0; i < item.count; i++) ram_flip(item.ram, item.addr, ram_bits[item.first+i]);
      ram_upset_index++;
    end

    // rows written on the edge before this drive step
    foreach (write_flips[n]) begin
      write_upset_t item = write_upsets[write_flips[n]];
      for (int i = 0; i < item.count; i++) ram_flip(1, item.addr, ram_bits[item.bits+i]);
      write_upsets[write_flips[n]].writes++;
    end
    write_flips.delete();
  endfunction

  function automatic logic [31:0] crc32_words(logic [31:0] words[FrameWords], int count);
    logic [31:0] crc = '1;
    for (int w = 0; w < count; w++) crc = dtau_tb_crc_pkg::crc_step(crc, words[w]);
    return ~crc;
  endfunction

  // ---------------------------------------------------------------------------
  // LINK AND CONTROL DRIVER
  // ---------------------------------------------------------------------------

  function automatic bit reset_low(int at);
    foreach (resets[i]) begin
      if (at >= resets[i].cycle && at < resets[i].cycle + resets[i].count) return 1;
    end
    return 0;
  endfunction

  int link_index;
  int exch_index;
  int bc0_index;

  function automatic void drive_cycle(int at);
    bit in_reset = reset_low(at);
    watch_upsets(at);
    lut_backdoor(at);
    rst_ni = !in_reset;
    bc0    = 1'b0;
    while (bc0_index < bc0_cycles.size() && bc0_cycles[bc0_index] <= at) begin
      bc0 = bc0_cycles[bc0_index] == at;
      bc0_index++;
    end
    for (int k = 0; k < NumLinks; k++) link_rx[k] = '0;
    while (link_index < link_words.size() && link_words[link_index].cycle <= at) begin
      link_word_t word = link_words[link_index];
      if (word.cycle == at && !in_reset) begin
        link_rx[word.link] = '{data: word.data, valid: word.valid, sof: word.sof};
      end
      link_index++;
    end
    for (int l = 0; l < NumExch; l++) exch_rx[l] = '0;
    while (exch_index < exch_words.size() && exch_words[exch_index].cycle <= at) begin
      link_word_t word = exch_words[exch_index];
      if (word.cycle == at && !in_reset) begin
        exch_rx[word.link] = '{data: word.data, valid: word.valid, sof: word.sof};
      end
      exch_index++;
    end

    far_end(at);

    // Strobes and the ready pattern are driven in reset too, where the block ignores them.
    ram_backdoor(at);
    l1a = 1'b0;
    while (l1a_index < l1a_cycles.size() && l1a_cycles[l1a_index] <= at) begin
      l1a = l1a_cycles[l1a_index] == at;
      l1a_index++;
    end
    ecr = 1'b0;
    while (ecr_index < ecr_cycles.size() && ecr_cycles[ecr_index] <= at) begin
      ecr = ecr_cycles[ecr_index] == at;
      ecr_index++;
    end
    while (ready_index < ready_levels.size() && ready_levels[ready_index].cycle <= at) begin
      daq_ready = ready_levels[ready_index].value;
      ready_index++;
    end
  endfunction

  // A check at cycle c sees every word up to that of cycle c, and a clear at cycle c drops
  // the word of cycle c.
  function automatic void far_end(int at);
    for (int j = 0; j < NumTx; j++) prbs_clear[j] = 1'b0;
    while (prbs_index < prbs_checks.size() && prbs_checks[prbs_index].cycle <= at) begin
      prbs_check_t check = prbs_checks[prbs_index];
      if (!check.clear && check.cycle >= at) break;
      prbs_index++;
      if (check.clear && check.cycle < at) begin
        report_error($sformatf("far-end receiver clear at cycle %0d came late", check.cycle));
      end else if (check.clear) begin
        prbs_clear[check.link] = 1'b1;
      end else begin
        $display("far end link %0d at cycle %0d: locked %b, %0d bit errors in %0d words, %0d lock losses",
                 check.link, check.cycle, prbs_locked[check.link], prbs_errors[check.link],
                 prbs_words[check.link], prbs_losses[check.link]);
        if (prbs_locked[check.link] !== check.locked || prbs_errors[check.link] != check.errors ||
            prbs_losses[check.link] != check.losses) begin
          report_mismatch(check.cycle, $sformatf(
                          "far end link %0d: expected locked %b, %0d bit errors, %0d lock losses, seen locked %b, %0d, %0d",
                          check.link,
                          check.locked,
                          check.errors,
                          check.losses,
                          prbs_locked[check.link],
                          prbs_errors[check.link],
                          prbs_losses[check.link]
                          ));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-LITE MASTER
  // ---------------------------------------------------------------------------

  // xorshift32, so the backpressure pattern of a seed is the same in every simulator
  function automatic int unsigned draw_hold();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state % 4;
  endfunction

  function automatic void axil_idle_request();
    axil_req = '0;
  endfunction

  // Every command raises VALID after the previous response, so an idle channel sees it
  // at once unless the block is still in reset.
  function automatic int ready_cycle(int valid_at);
    int seen = valid_at;
    foreach (resets[i]) begin
      if (resets[i].cycle <= valid_at && resets[i].cycle + resets[i].count + ResetIdle > seen) begin
        seen = resets[i].cycle + resets[i].count + ResetIdle;
      end
    end
    return seen + 1;
  endfunction

  function automatic void check_ready(string channel, logic [31:0] addr, int valid_at);
    if (cycle != ready_cycle(valid_at)) begin
      report_mismatch(cycle, $sformatf(
                      "AXI %s %08h: VALID in cycle %0d, expected handshake in cycle %0d, seen in cycle %0d",
                      channel,
                      addr,
                      valid_at,
                      ready_cycle(valid_at),
                      cycle
                      ));
    end
  endfunction

  task automatic write_transfer(input logic [31:0] addr, input logic [31:0] data,
                                output logic [1:0] resp, output int aw_cycle, output bit done);
    bit          aw_done = 0;
    bit          w_done = 0;
    int unsigned hold = draw_hold();
    int unsigned waited = 0;
    int          valid_at = cycle;

    done     = 0;
    resp     = '0;
    aw_cycle = -1;
    axil_req.awaddr  = addr;
    axil_req.awprot  = '0;
    axil_req.awvalid = 1'b1;
    axil_req.wdata   = data;
    axil_req.wstrb   = 4'hF;
    axil_req.wvalid  = 1'b1;
    axil_req.bready  = 1'b0;
    forever begin
      @(posedge clk);
      if (axil_req.bready && axil_rsp.bvalid === 1'b1) begin
        resp = axil_rsp.bresp;
        done = 1;
        axi_finish_cycle = cycle;
      end else if (aw_done && w_done && axil_rsp.bvalid === 1'b1) begin
        waited++;
        axi_held_cycles++;
      end
      if (axil_req.awvalid && axil_rsp.awready === 1'b1) begin
        aw_done  = 1;
        aw_cycle = cycle;
        check_ready("write", addr, valid_at);
      end
      if (axil_req.wvalid && axil_rsp.wready === 1'b1) w_done = 1;

      @(negedge clk);
      if (aw_done) axil_req.awvalid = 1'b0;
      if (w_done) axil_req.wvalid = 1'b0;
      axil_req.bready = !done && aw_done && w_done && waited >= hold;
      if (done) return;
      if (reset_low(cycle)) begin
        axil_idle_request();
        report_mismatch(cycle, $sformatf("AXI write %08h: interrupted by reset", addr));
        return;
      end
    end
  endtask

  task automatic read_transfer(input logic [31:0] addr, output logic [31:0] data,
                               output logic [1:0] resp, output int ar_cycle, output bit done);
    bit          ar_done = 0;
    int unsigned hold = draw_hold();
    int unsigned waited = 0;
    int          valid_at = cycle;

    done     = 0;
    data     = '0;
    resp     = '0;
    ar_cycle = -1;
    axil_req.araddr  = addr;
    axil_req.arprot  = '0;
    axil_req.arvalid = 1'b1;
    axil_req.rready  = 1'b0;
    forever begin
      @(posedge clk);
      if (axil_req.rready && axil_rsp.rvalid === 1'b1) begin
        data = axil_rsp.rdata;
        resp = axil_rsp.rresp;
        done = 1;
        axi_finish_cycle = cycle;
      end else if (ar_done && axil_rsp.rvalid === 1'b1) begin
        waited++;
        axi_held_cycles++;
      end
      if (axil_req.arvalid && axil_rsp.arready === 1'b1) begin
        ar_done  = 1;
        ar_cycle = cycle;
        check_ready("read", addr, valid_at);
      end

      @(negedge clk);
      if (ar_done) axil_req.arvalid = 1'b0;
      axil_req.rready = !done && ar_done && waited >= hold;
      if (done) return;
      if (reset_low(cycle)) begin
        axil_idle_request();
        report_mismatch(cycle, $sformatf("AXI read %08h: interrupted by reset", addr));
        return;
      end
    end
  endtask

  task automatic axil_write(input logic [31:0] addr, input logic [31:0] data,
                            input logic [1:0] exp_resp, input int taken_at);
    logic [1:0] resp;
    int         aw_cycle;
    bit         done;
    write_transfer(addr, data, resp, aw_cycle, done);
    if (done && taken_at >= 0 && aw_cycle != taken_at) begin
      report_mismatch(aw_cycle, $sformatf(
                      "AXI write %08h: expected AW handshake in cycle %0d, seen in cycle %0d",
                      addr,
                      taken_at,
                      aw_cycle
                      ));
    end
    if (done && resp !== exp_resp) begin
      report_mismatch(axi_finish_cycle, $sformatf(
                      "AXI write %08h data %08h: expected resp %0d, seen resp %0d",
                      addr,
                      data,
                      exp_resp,
                      resp
                      ));
    end
  endtask

  task automatic axil_read(input logic [31:0] addr, input logic [31:0] exp_data,
                           input logic [31:0] mask, input logic [1:0] exp_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    int          ar_cycle;
    bit          done;
    read_transfer(addr, data, resp, ar_cycle, done);
    if (done && ((data & mask) !== exp_data || resp !== exp_resp)) begin
      report_mismatch(axi_finish_cycle, $sformatf(
                      "AXI read %08h: expected data %08h mask %08h resp %0d, seen data %08h resp %0d",
                      addr,
                      exp_data,
                      mask,
                      exp_resp,
                      data,
                      resp
                      ));
    end
  endtask

  task automatic axil_poll(input logic [31:0] addr, input logic [31:0] exp_data,
                           input logic [31:0] mask, input int tries);
    logic [31:0] data;
    logic [ 1:0] resp;
    int          ar_cycle;
    bit          done;
    for (int i = 0; i < tries; i++) begin
      read_transfer(addr, data, resp, ar_cycle, done);
      if (!done) return;
      if (resp !== AxiOkay) begin
        report_mismatch(axi_finish_cycle, $sformatf(
                        "AXI poll %08h: expected resp 0, seen resp %0d", addr, resp));
        return;
      end
      if ((data & mask) === exp_data) return;
    end
    report_mismatch(axi_finish_cycle, $sformatf(
                    "AXI poll %08h: expected data %08h mask %08h within %0d reads, seen data %08h",
                    addr,
                    exp_data,
                    mask,
                    tries,
                    data
                    ));
  endtask

  task automatic axil_range(input logic [31:0] addr, input logic [31:0] low,
                            input logic [31:0] high, input logic [1:0] exp_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    int          ar_cycle;
    bit          done;
    read_transfer(addr, data, resp, ar_cycle, done);
    if (done && (resp !== exp_resp || data[15:0] < low[15:0] || data[15:0] > high[15:0] ||
                 data[31:16] < low[31:16] || data[31:16] > high[31:16])) begin
      report_mismatch(axi_finish_cycle, $sformatf(
                      "AXI read %08h: expected halves from %08h to %08h resp %0d, seen data %08h resp %0d",
                      addr,
                      low,
                      high,
                      exp_resp,
                      data,
                      resp
                      ));
    end
  endtask

  // The count and capture registers can change in any cycle, so their reads may come with
  // one expected value per AR handshake cycle the model allows.
  task automatic axil_timed(input axi_cmd_t cmd);
    logic [31:0] data;
    logic [ 1:0] resp;
    int          ar_cycle;
    bit          done;
    int          slot;
    read_transfer(cmd.addr, data, resp, ar_cycle, done);
    if (!done) return;
    slot = ar_cycle - cmd.first;
    if (slot < 0 || slot >= cmd.tries) begin
      report_mismatch(axi_finish_cycle, $sformatf(
                      "AXI read %08h: expected AR handshake in cycles %0d to %0d, seen in cycle %0d",
                      cmd.addr,
                      cmd.first,
                      cmd.first + cmd.tries - 1,
                      ar_cycle
                      ));
    end else if ((data & timed_mask[cmd.entry+slot]) !== timed_data[cmd.entry+slot] ||
                 resp !== cmd.resp) begin
      report_mismatch(axi_finish_cycle, $sformatf(
                      "AXI read %08h with AR handshake in cycle %0d: expected data %08h mask %08h resp %0d, seen data %08h resp %0d",
                      cmd.addr,
                      ar_cycle,
                      timed_data[cmd.entry+slot],
                      timed_mask[cmd.entry+slot],
                      cmd.resp,
                      data,
                      resp
                      ));
    end
  endtask

  task automatic axi_runner();
    foreach (axi_cmds[i]) begin
      axi_cmd_t cmd = axi_cmds[i];
      while (cycle < cmd.cycle || reset_low(cycle)) @(negedge clk);
      case (cmd.kind)
        AxiWrite: axil_write(cmd.addr, cmd.data, cmd.resp, cmd.first);
        AxiRead:  axil_read(cmd.addr, cmd.data, cmd.mask, cmd.resp);
        AxiRange: axil_range(cmd.addr, cmd.data, cmd.mask, cmd.resp);
        AxiTimed: axil_timed(cmd);
        default:  axil_poll(cmd.addr, cmd.data, cmd.mask, cmd.tries);
      endcase
      axi_done_count++;
    end
    axi_idle = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // OUTPUT CHECK
  // ---------------------------------------------------------------------------

  // An open word must match under its mask, and in full when every upset of its proof was
  // still in place at the edge before, because its lookups then met one of them.
  function automatic logic [31:0] care_mask(longint key, int at);
    bit proved = 1;
    if (!open_mask.exists(key)) return '1;
    open_words++;
    if (proof_count[key] == 0) return open_mask[key];
    for (int i = 0; i < proof_count[key]; i++) begin
      int gone = upsets[proof_ids[proof_first[key]+i]].gone;
      if (gone >= 0 && gone < at) proved = 0;
    end
    if (!proved) return open_mask[key];
    proved_words++;
    return '1;
  endfunction

  function automatic void check_outputs(int at);
    for (int j = 0; j < NumTx; j++) begin
      longint key = longint'(at) * NumTx + longint'(j);
      if (link_tx[j].valid === 1'b1 && link_tx[j].sof === 1'b1) tx_index[j] = 0;
      if (link_tx[j].valid === 1'b1 && tx_index[j] < FrameWords) begin
        tx_frame[j][tx_index[j]] = link_tx[j].data;
        tx_index[j]++;
      end else begin
        tx_index[j] = FrameWords;
      end
      if (crc_word.exists(key)) begin
        logic [31:0] crc = crc32_words(tx_frame[j], FrameWords - 1);
        checked_words++;
        crc_words++;
        if (link_tx[j].valid !== 1'b1 || tx_index[j] != FrameWords || link_tx[j].data !== crc ||
            link_tx[j].sof !== 1'b0) begin
          report_mismatch(at, $sformatf(
                          "link %0d: expected CRC word %08h of the frame, seen valid %b data %08h sof %b",
                          j,
                          crc,
                          link_tx[j].valid,
                          link_tx[j].data,
                          link_tx[j].sof
                          ));
        end
      end else if (expected.exists(key)) begin
        logic [32:0] word = expected[key];
        logic [31:0] care = care_mask(key, at);
        checked_words++;
        if (link_tx[j].valid !== 1'b1 || (link_tx[j].data & care) !== (word[31:0] & care) ||
            link_tx[j].sof !== word[32]) begin
          report_mismatch(at, $sformatf(
                          "link %0d: expected valid 1 data %08h sof %0d, seen valid %b data %08h sof %b",
                          j,
                          word[31:0],
                          word[32],
                          link_tx[j].valid,
                          link_tx[j].data,
                          link_tx[j].sof
                          ));
        end
      end else if (link_tx[j].valid !== 1'b0) begin
        report_mismatch(at, $sformatf(
                        "link %0d: expected valid 0, seen valid %b data %08h sof %b",
                        j,
                        link_tx[j].valid,
                        link_tx[j].data,
                        link_tx[j].sof
                        ));
      end
      if (link_tx[j].valid === 1'b1 && link_tx[j].sof === 1'b1) begin
        frame_starts[j].push_back('{at, int'(link_tx[j].data[BxBits-1:0])});
      end
    end
  endfunction

  // Word 0 of a crossing is matched by BX number to the nearest frame start of each link,
  // so a frame that leaves a few cycles early or late still gives a latency figure.
  // The X line gives word 0 of links 0 to 5, the sums link follows SumsDelay cycles later
  // and the di-tau link DitauDelay cycles later. A frame that would start after END is not
  // looked for.
  function automatic void measure_latency();
    for (int j = 0; j < NumTx; j++) begin
      int first = 0;
      int lowest = 0;
      int highest = 0;
      int measured = 0;
      int target = (j == SumsLink) ? SumsLatencyTarget :
          (j == DitauLink) ? DitauLatencyTarget : LatencyTarget;
      int delay = (j == SumsLink) ? SumsDelay : (j == DitauLink) ? DitauDelay : 0;
      foreach (crossings[i]) begin
        crossing_t xing = crossings[i];
        int best = -1;
        xing.cycle += delay;
        if (xing.cycle > end_cycle) continue;
        // A reset between word 0 of link 0 and that of a later link leaves no later frame,
        // and a link under test sends no frame.
        if (!expected.exists(longint'(xing.cycle) * NumTx + longint'(j))) continue;
        if (expected[longint'(xing.cycle)*NumTx+longint'(j)][32] !== 1'b1) continue;
        while (first < frame_starts[j].size() &&
               frame_starts[j][first].cycle < xing.cycle - MatchWindow)
          first++;
        for (int k = first; k < frame_starts[j].size(); k++) begin
          if (frame_starts[j][k].cycle > xing.cycle + MatchWindow) break;
          if (frame_starts[j][k].bx != xing.bx) continue;
          if (best < 0 || abs_diff(frame_starts[j][k].cycle, xing.cycle) <
              abs_diff(frame_starts[j][best].cycle, xing.cycle))
            best = k;
        end
        if (best < 0) begin
          report_mismatch(xing.cycle, $sformatf(
                          "link %0d latency of BX %0d: expected word 0, seen no frame within %0d cycles",
                          j,
                          xing.bx,
                          MatchWindow
                          ));
        end else begin
          int latency = frame_starts[j][best].cycle - xing.ref_cycle;
          if (measured == 0 || latency < lowest) lowest = latency;
          if (measured == 0 || latency > highest) highest = latency;
          measured++;
          if (latency != target || latency > LatencyLimit ||
              frame_starts[j][best].cycle != xing.cycle) begin
            report_mismatch(frame_starts[j][best].cycle, $sformatf(
                            "link %0d latency of BX %0d: expected %0d at cycle %0d, seen %0d",
                            j,
                            xing.bx,
                            target,
                            xing.cycle,
                            latency
                            ));
          end
        end
      end
      if (measured == 0) $display("latency link %0d: none", j);
      else $display("latency link %0d: min %0d max %0d over %0d crossings", j, lowest, highest,
                    measured);
    end
  endfunction

  function automatic logic [31:0] crc32_queue(logic [31:0] words[$]);
    logic [31:0] crc = '1;
    foreach (words[w]) crc = dtau_tb_crc_pkg::crc_step(crc, words[w]);
    return ~crc;
  endfunction

  // Every cycle of the DAQ port is checked: the expected word while valid, valid low
  // otherwise. A CRC word whose fragment holds masked words is rebuilt from the words taken.
  function automatic void check_daq(int at);
    logic taken = daq_tx.valid === 1'b1 && daq_ready === 1'b1;
    while (busy_index < busy_levels.size() && busy_levels[busy_index].cycle <= at) begin
      busy_expect = busy_levels[busy_index].value;
      busy_index++;
    end
    if (busy !== busy_expect) begin
      report_mismatch(at, $sformatf("busy_o: expected %b, seen %b", busy_expect, busy));
    end
    if (busy === 1'b1 && busy_seen === 1'b0) busy_rises++;
    busy_seen = busy;

    if (daq_expected.exists(at)) begin
      logic [33:0] word = daq_expected[at];
      logic [31:0] care = daq_mask.exists(at) ? daq_mask[at] : '1;
      if (daq_crc.exists(at)) word[31:0] = crc32_queue(daq_words);
      daq_checked_words++;
      if (daq_tx.valid !== 1'b1 || (daq_tx.data & care) !== (word[31:0] & care) ||
          daq_tx.sof !== word[33] || daq_tx.eof !== word[32]) begin
        report_mismatch(at, $sformatf(
                        "daq: expected valid 1 data %08h mask %08h sof %0d eof %0d, seen valid %b data %08h sof %b eof %b",
                        word[31:0],
                        care,
                        word[33],
                        word[32],
                        daq_tx.valid,
                        daq_tx.data,
                        daq_tx.sof,
                        daq_tx.eof
                        ));
      end
    end else if (daq_tx.valid !== 1'b0) begin
      report_mismatch(at, $sformatf("daq: expected valid 0, seen valid %b data %08h sof %b eof %b",
                                    daq_tx.valid, daq_tx.data, daq_tx.sof, daq_tx.eof));
    end

    if (fragment_l1a.exists(at) && daq_tx.valid === 1'b1 && daq_tx.sof === 1'b1) begin
      int latency = at - fragment_l1a[at];
      if (daq_latency_count == 0 || latency < daq_latency_min) daq_latency_min = latency;
      if (daq_latency_count == 0 || latency > daq_latency_max) daq_latency_max = latency;
      if (latency == int'(ReadoutLatency)) daq_latency_free++;
      daq_latency_count++;
      if (daq_first_start < 0) daq_first_start = at;
    end
    if (taken) begin
      if (daq_tx.sof === 1'b1) daq_words.delete();
      daq_words.push_back(daq_tx.data);
      daq_taken_words++;
      if (daq_tx.eof === 1'b1) begin
        daq_fragments++;
        daq_last_end = at;
        daq_words_done = daq_taken_words;
      end
    end
  endfunction

  function automatic void report_readout();
    if (daq_expected_words == 0 && l1a_cycles.size() == 0) return;
    $display("readout: %0d L1A strobes, %0d fragments and %0d words taken, %0d of %0d DAQ words checked, busy_o rose %0d times",
             l1a_cycles.size(), daq_fragments, daq_taken_words, daq_checked_words,
             daq_expected_words, busy_rises);
    if (daq_latency_count > 0) begin
      $display("readout latency: L1A to word 0 min %0d max %0d over %0d fragments, %0d of them at %0d",
               daq_latency_min, daq_latency_max, daq_latency_count, daq_latency_free,
               ReadoutLatency);
    end
    if (daq_fragments > 0 && daq_last_end > daq_first_start) begin
      $display("readout port: %0d words in %0d cycles from the first word 0 to the last word",
               daq_words_done, daq_last_end - daq_first_start + 1);
    end
  endfunction

  function automatic void check_irq(int at);
    while (irq_check_index < irq_checks.size() && irq_checks[irq_check_index].cycle <= at) begin
      irq_check_t check = irq_checks[irq_check_index];
      irq_check_index++;
      if (irq !== check.value) begin
        report_mismatch(at, $sformatf("irq: expected %b, seen %b", check.value, irq));
      end
    end
  endfunction

  function automatic int abs_diff(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  // ---------------------------------------------------------------------------
  // RUN
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic finish_test(bit measure);
    if (measure) measure_latency();
    report_scrub();
    report_readout();
    if (open_words + crc_words > 0) begin
      $display("open words: %0d masked, %0d of them proved in full, %0d CRC words rebuilt",
               open_words, proved_words, crc_words);
    end
    if (measure && checked_words != expected_words) begin
      report_error($sformatf("%0d of %0d expected words checked", checked_words, expected_words));
    end
    if (measure && daq_checked_words != daq_expected_words) begin
      report_error($sformatf("%0d of %0d expected DAQ words checked", daq_checked_words,
                             daq_expected_words));
    end
    if (ram_upset_index != ram_upsets.size()) begin
      report_error($sformatf("readout RAM upsets %0d of %0d done", ram_upset_index,
                             ram_upsets.size()));
    end
    if (prbs_index != prbs_checks.size()) begin
      report_error($sformatf("far-end receiver checks %0d of %0d done", prbs_index,
                             prbs_checks.size()));
    end
    foreach (write_upsets[i]) begin
      if (write_upsets[i].writes == 0) begin
        report_error($sformatf("derandomizer row %0d saw no write from cycle %0d to %0d",
                               write_upsets[i].addr, write_upsets[i].first,
                               write_upsets[i].last));
      end
    end
    if (write_upsets.size() > 0) begin
      int writes = 0;
      foreach (write_upsets[i]) writes += write_upsets[i].writes;
      $display("derandomizer write upsets: %0d rows, %0d writes flipped", write_upsets.size(),
               writes);
    end
    if (word_check_index != word_checks.size() || upset_index != upsets.size() ||
        irq_check_index != irq_checks.size()) begin
      report_error($sformatf("LUT word checks %0d of %0d, upsets %0d of %0d, irq checks %0d of %0d done",
                             word_check_index, word_checks.size(), upset_index, upsets.size(),
                             irq_check_index, irq_checks.size()));
    end
    $display("checked %0d of %0d expected words, %0d of %0d AXI commands done, %0d response cycles held",
             checked_words, expected_words, axi_done_count, axi_cmds.size(), axi_held_cycles);
    if (Region >= 0) begin
      region_failed = errors != 0 || mismatches != 0 || assert_failures + daq_failures != 0;
      $display("region %0d: %0d mismatches, %0d assertion failures, %0d other errors", Region,
               mismatches, assert_failures + daq_failures, errors);
      region_done = 1'b1;
    end else if (errors == 0 && mismatches == 0 && assert_failures + daq_failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d mismatches, %0d assertion failures, %0d other errors", mismatches,
               assert_failures + daq_failures, errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  endtask

  task automatic run_cycles(output bit complete);
    // Assert reset with a falling edge, so flops with a random start state are
    // cleared before the first clock edge.
    complete = 0;
    rst_ni   = 1'b1;
    #1;
    drive_cycle(0);
    fork
      axi_runner();
    join_none

    forever begin
      @(posedge clk);
      watch_derand_writes(cycle);
      if (cycle <= end_cycle && armed) begin
        check_outputs(cycle);
        check_daq(cycle);
      end
      check_irq(cycle);
      if (mismatches + int'(assert_failures + daq_failures) >= MaxMismatches) begin
        $display("stopping after %0d mismatches", MaxMismatches);
        return;
      end
      if (cycle > end_cycle && axi_idle) break;
      if (quiet_cycle >= 0 && cycle > quiet_cycle && axi_idle) break;
      if (cycle >= end_cycle + WatchdogCycles) begin
        report_error($sformatf("WATCHDOG at cycle %0d: %0d of %0d AXI commands done", cycle,
                               axi_done_count, axi_cmds.size()));
        return;
      end
      cycle <= cycle + 1;

      @(negedge clk);
      armed = 1'b1;
      drive_cycle(cycle);
    end

    if (axi_finish_cycle > end_cycle) begin
      report_mismatch(axi_finish_cycle, $sformatf("AXI queue: expected done by END at cycle %0d",
                                                  end_cycle));
    end
    if (cycle < end_cycle) begin
      $display("quiet from cycle %0d, run ended at cycle %0d of %0d", quiet_cycle, cycle,
               end_cycle);
    end
    complete = 1;
  endtask

  initial begin : main
    string drive_path;
    string expect_path;
    int    seed;
    bit    complete;

    seed             = 1;
    cycle            = 0;
    armed            = 1'b0;
    errors           = 0;
    mismatches       = 0;
    expected_words   = 0;
    checked_words    = 0;
    axi_done_count   = 0;
    axi_held_cycles  = 0;
    axi_finish_cycle = -1;
    axi_idle         = 1'b0;
    link_index       = 0;
    exch_index       = 0;
    bc0_index        = 0;
    upset_index      = 0;
    word_check_index = 0;
    irq_check_index  = 0;
    open_words       = 0;
    proved_words     = 0;
    crc_words        = 0;
    tx_index         = '{default: FrameWords};
    l1a_index        = 0;
    ecr_index        = 0;
    ready_index      = 0;
    ram_upset_index  = 0;
    prbs_index       = 0;
    prbs_clear       = '{default: 1'b0};
    busy_index       = 0;
    busy_expect      = 1'b1;
    busy_seen        = 1'b1;
    busy_rises       = 0;
    daq_ready        = 1'b1;
    l1a              = 1'b0;
    ecr              = 1'b0;
    daq_expected_words = 0;
    daq_checked_words  = 0;
    daq_fragments    = 0;
    daq_taken_words  = 0;
    daq_first_start  = -1;
    daq_last_end     = -1;
    daq_words_done   = 0;
    daq_latency_count = 0;
    daq_latency_min  = 0;
    daq_latency_max  = 0;
    daq_latency_free = 0;
    complete         = 0;
    axil_idle_request();

    // Plusargs and files
    region_done   = 1'b0;
    region_failed = 1'b0;
    if (Region >= 0) begin
      string ring_dir;
      if (!$value$plusargs("ring=%s", ring_dir)) report_error("missing +ring=DIR");
      drive_path  = $sformatf("%s/drive%0d.txt", ring_dir, Region);
      expect_path = $sformatf("%s/expect%0d.txt", ring_dir, Region);
    end else begin
      if (!$value$plusargs("drive=%s", drive_path)) report_error("missing +drive=FILE");
      if (!$value$plusargs("expect=%s", expect_path)) report_error("missing +expect=FILE");
    end
    if (errors == 0) load_drive(drive_path);
    if (errors == 0) load_expect(expect_path);
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'(seed) * 32'h9E37_79B9 ^ 32'h2545_F491;
    if (rng_state == 0) rng_state = 32'd1;

    // Run
    if (errors == 0) begin
      $display("drive %s: %0d link words, %0d exchange words, %0d AXI commands, %0d L1As, END at cycle %0d",
               drive_path, link_words.size(), exch_words.size(), axi_cmds.size(),
               l1a_cycles.size(), end_cycle);
      run_cycles(complete);
    end
    finish_test(complete);
  end

endmodule

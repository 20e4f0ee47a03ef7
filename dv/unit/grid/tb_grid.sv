module tb_grid;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int Rows = Cfg.GridRows;
  localparam int Cols = Cfg.GridCols;
  localparam int Links = Cfg.NumLinks;
  localparam int EtBits = Cfg.EtBits;
  localparam int TowersPerLink = Rows * Cols / Links;
  localparam int NumXings = 40;
  localparam int FirstRelease = 20;
  localparam int ShowCycles = 10;
  localparam int GridShown = GridPresent - 3;  // three pile-up stages follow the grid
  localparam logic [8:0] ThrBank0 = (EtBits > 4) ? 9'd20 : 9'd5;
  localparam logic [8:0] ThrBank1 = (EtBits > 4) ? 9'd100 : 9'd9;

  // DUT
  logic                                          clk = 1'b0;
  logic                                          rst_n;
  dtau_rel_t                                     rel;
  logic       [Links-1:0][    31:0]              word;
  logic                                          word_valid;
  logic       [      2:0]                        word_index;
  logic       [Links-1:0]                        col_valid;
  logic                                          col_valid_strobe;
  logic                                          playback;
  logic       [      1:0][     8:0]              ntt_thr;
  logic       [ Rows-1:0][Cols-1:0][ EtBits-1:0] et;
  logic       [ Rows-1:0][Cols-1:0][HoeBits-1:0] hoe;
  logic       [ Rows-1:0][Cols-1:0]              fg;
  logic       [ Rows-1:0][Cols-1:0]              valid;
  logic                                          xing_valid;
  dtau_xing_t                                    xing;

  always #5 clk = ~clk;

  dtau_grid #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .rel_i             (rel),
      .word_i            (word),
      .word_valid_i      (word_valid),
      .word_index_i      (word_index),
      .col_valid_i       (col_valid),
      .col_valid_strobe_i(col_valid_strobe),
      .playback_i        (playback),
      .ntt_thr_i         (ntt_thr),
      .et_o              (et),
      .hoe_o             (hoe),
      .fg_o              (fg),
      .valid_o           (valid),
      .xing_valid_o      (xing_valid),
      .xing_o            (xing)
  );

  // STIMULUS
  logic [31:0] payload[NumXings][Links][PayloadWords];
  bit link_ok[NumXings][Links];
  int errors = 0;
  int checks = 0;
  bit hoe_seen[1 << HoeBits];
  bit fg_seen[2];

  function automatic bit bank_of(input int n);
    return ((n / 4) % 2) == 1;
  endfunction

  function automatic int release_cycle(input int n);
    return FirstRelease + ShowCycles * n;
  endfunction

  function automatic bit playback_of(input int n);
    return (n % 3) == 1;
  endfunction

  function automatic dtau_tag_t tag_of(input int n);
    dtau_tag_t tag;
    tag           = '0;
    tag.bx        = BxBits'(n + 100);
    tag.bc0       = 1'b0;
    tag.orbit     = OrbitBits'(n * 7 + 3);
    tag.bank      = bank_of(n);
    tag.lut_ready = 1'b1;
    tag.playback  = playback_of(n);
    tag.region_id = RegionIdBits'(n * 5 + 1);
    tag.exch_mask = NumExchLanes'(n);
    return tag;
  endfunction

  // ET values crowd the two thresholds so both edges are hit
  function automatic logic [15:0] random_slot(input int n);
    logic [EtBits-1:0] value;
    logic [8:0] thr;
    thr = bank_of(n) ? ThrBank1 : ThrBank0;
    case ($urandom_range(
        0, 5
    ))
      0: value = '0;
      1: value = EtBits'(thr);
      2: value = EtBits'(thr + 1);
      3: value = EtBits'(thr - 1);
      default: value = EtBits'($urandom);
    endcase
    return (16'($urandom) & ~16'((1 << EtBits) - 1)) | 16'(value);
  endfunction

  task automatic build_stimulus();
    for (int n = 0; n < NumXings; n++) begin
      for (int k = 0; k < Links; k++) begin
        for (int w = 0; w < PayloadWords; w++) begin
          payload[n][k][w] = {random_slot(n), random_slot(n)};
        end
        link_ok[n][k] = $urandom_range(0, 4) != 0;
        if (n % 5 == 2 && k < 4) link_ok[n][k] = 1'b0;
        if (n == 7) link_ok[n][k] = 1'b1;
        if (n == 8) link_ok[n][k] = 1'b0;

        // Every tower above the threshold, then every tower at it
        if (n == 11 || n == 12) begin
          link_ok[n][k] = 1'b1;
          for (int w = 0; w < PayloadWords; w++) begin
            payload[n][k][w] = (n == 11) ? '1 : {2{16'(bank_of(n) ? ThrBank1 : ThrBank0)}};
          end
        end
      end
    end
  endtask

  // REFERENCE
  // Tower slot of a valid link, all zero for an invalid one
  function automatic logic [15:0] tower_slot(input int n, input int row, input int col);
    int t, k, s;
    t = col * Rows + row;
    k = t / TowersPerLink;
    s = t % TowersPerLink;
    if (!link_ok[n][k]) return '0;
    return payload[n][k][s/2][16*(s%2)+:16];
  endfunction

  function automatic int tower_et(input int n, input int row, input int col);
    logic [15:0] slot;
    slot = tower_slot(n, row, col);
    return int'(slot[EtBits-1:0]);
  endfunction

  function automatic int tower_hoe(input int n, input int row, input int col);
    logic [15:0] slot;
    slot = tower_slot(n, row, col);
    return int'(slot[11:9]);
  endfunction

  function automatic bit tower_fg(input int n, input int row, input int col);
    logic [15:0] slot;
    slot = tower_slot(n, row, col);
    return slot[12];
  endfunction

  function automatic bit tower_valid(input int n, input int row, input int col);
    return link_ok[n][(col*Rows+row)/TowersPerLink];
  endfunction

  function automatic int ref_ntt(input int n);
    int count;
    int thr;
    count = 0;
    thr   = bank_of(n) ? ThrBank1 : ThrBank0;
    for (int row = Cfg.HaloRows; row < Rows - Cfg.HaloRows; row++) begin
      for (int col = Cfg.HaloCols; col < Cols - Cfg.HaloCols; col++) begin
        if (tower_valid(n, row, col) && tower_et(n, row, col) > thr) count++;
      end
    end
    return count;
  endfunction

  // DRIVE AND CHECK
  task automatic mismatch(input int c, input string what, input int expected, input int seen);
    errors++;
    if (errors <= 20) begin
      $display("MISMATCH cycle %0d %s: expected %0h seen %0h", c, what, expected, seen);
    end
  endtask

  task automatic drive(input int c);
    int r, n, i;
    rel = '0;
    word_valid = 1'b0;
    word_index = '0;
    word = '0;
    col_valid = '0;
    col_valid_strobe = 1'b0;
    playback = 1'($urandom);
    r = c - FirstRelease;
    if (r >= 0 && r / ShowCycles < NumXings) begin
      n                = r / ShowCycles;
      rel.active       = 1'b1;
      rel.start        = (r % ShowCycles) == 0;
      rel.phase        = 4'(r % ShowCycles);
      rel.tag          = tag_of(n);
      // Only the spy's decision in the release cycle may reach the tag
      rel.tag.playback = !playback_of(n);
      if (rel.start) playback = playback_of(n);
    end
    // Payload word i at R + 2 + i
    if (r >= 2) begin
      n = (r - 2) / ShowCycles;
      i = (r - 2) % ShowCycles;
      if (n < NumXings && i < PayloadWords) begin
        word_valid = 1'b1;
        word_index = 3'(i);
        for (int k = 0; k < Links; k++) word[k] = payload[n][k][i];
      end
    end
    // Validity at R + 10
    if (r >= 10 && (r - 10) % ShowCycles == 0 && (r - 10) / ShowCycles < NumXings) begin
      n = (r - 10) / ShowCycles;
      col_valid_strobe = 1'b1;
      for (int k = 0; k < Links; k++) col_valid[k] = link_ok[n][k];
    end
  endtask

  task automatic check(input int c);
    int r, n, ntt, comp;
    dtau_xing_t want;
    r = c - FirstRelease - GridShown;
    n = (r >= 0) ? r / ShowCycles : -1;
    if (n >= 0 && n < NumXings) begin
      for (int row = 0; row < Rows; row++) begin
        for (int col = 0; col < Cols; col++) begin
          checks++;
          if (int'(et[row][col]) != tower_et(n, row, col)) begin
            mismatch(c, $sformatf("et[%0d][%0d] of crossing %0d", row, col, n), tower_et(n, row, col
                     ), et[row][col]);
          end
          if (valid[row][col] !== tower_valid(n, row, col)) begin
            mismatch(c, $sformatf("valid[%0d][%0d] of crossing %0d", row, col, n), tower_valid(
                     n, row, col), valid[row][col]);
          end
          if (hoe[row][col] !== HoeBits'(tower_hoe(n, row, col))) begin
            mismatch(c, $sformatf("hoe[%0d][%0d] of crossing %0d", row, col, n), tower_hoe(
                     n, row, col), hoe[row][col]);
          end
          if (fg[row][col] !== tower_fg(n, row, col)) begin
            mismatch(c, $sformatf("fg[%0d][%0d] of crossing %0d", row, col, n), tower_fg(n, row, col
                     ), fg[row][col]);
          end
          if (tower_valid(n, row, col)) begin
            hoe_seen[tower_hoe(n, row, col)] = 1'b1;
            fg_seen[tower_fg(n, row, col)]   = 1'b1;
          end
        end
      end
    end
    checks++;
    if (xing_valid !== (n >= 0 && n < NumXings && r % ShowCycles == 0)) begin
      mismatch(c, "xing_valid", !xing_valid, xing_valid);
    end
    if (xing_valid === 1'b1 && n >= 0 && n < NumXings) begin
      ntt = ref_ntt(n);
      comp = (ntt >> Cfg.NttShift) > 7 ? 7 : (ntt >> Cfg.NttShift);
      want = '0;
      want.tag = tag_of(n);
      want.ntt = NttBits'(ntt);
      want.ntt_comp = CompNttBits'(comp);
      for (int k = 0; k < Links; k++) want.link_valid[k] = link_ok[n][k];
      checks++;
      if (xing !== want) begin
        mismatch(c, $sformatf("xing of crossing %0d, ntt", n), ntt, xing.ntt);
        $display("  expected %h", want);
        $display("  seen     %h", xing);
      end
    end
  endtask

  int ntt_seen[2];

  initial begin
    int last;
    rst_n            = 1'b0;
    rel              = '0;
    word             = '0;
    word_valid       = 1'b0;
    word_index       = '0;
    col_valid        = '0;
    col_valid_strobe = 1'b0;
    playback         = 1'b0;
    ntt_thr[0]       = ThrBank0;
    ntt_thr[1]       = ThrBank1;
    build_stimulus();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    last  = release_cycle(NumXings) + GridShown + ShowCycles;
    for (int c = 1; c <= last; c++) begin
      drive(c);
      check(c);
      @(posedge clk);
      #1;
    end

    // The stimulus must reach nTT on both sides of the compressed steps
    for (int n = 0; n < NumXings; n++) begin
      if (ref_ntt(n) >> Cfg.NttShift > ntt_seen[bank_of(n)]) begin
        ntt_seen[bank_of(n)] = ref_ntt(n) >> Cfg.NttShift;
      end
    end
    $display("largest compressed nTT per bank: %0d %0d", ntt_seen[0], ntt_seen[1]);

    // Every H/E code and both fine-grain values must have been read from a valid
    // tower
    foreach (hoe_seen[code]) begin
      if (!hoe_seen[code]) mismatch(last, $sformatf("H/E code %0d never shown", code), 1, 0);
    end
    foreach (fg_seen[value]) begin
      if (!fg_seen[value]) mismatch(last, $sformatf("fine grain %0d never shown", value), 1, 0);
    end

    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule

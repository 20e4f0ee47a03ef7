module tb_cand_path;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned Keep = Cfg.RowKeep;
  localparam int unsigned NumOut = Cfg.NumOut;
  localparam int unsigned Pairs = NumOut / 2;
  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned CoreCols = core_cols(Cfg);
  localparam int unsigned CalWords = 1 << cal_addr_bits(Cfg);
  localparam int unsigned IsoWords = 1 << iso_addr_bits(Cfg);
  localparam int unsigned ShapeWords = 1 << eg_shape_addr_bits(Cfg);
  localparam int unsigned HoeWords = 1 << eg_hoe_addr_bits(Cfg);
  localparam int unsigned RowToWord0 = 18;
  localparam int unsigned RowToDrop = 14;
  localparam int unsigned WinWaitMax = 64;
  localparam int unsigned CalCodeBits = 15;
  localparam int unsigned IsoCodeBits = 24;
  localparam int unsigned ShapeCodeBits = 39;
  localparam int unsigned HoeCodeBits = 22;
  localparam int unsigned ScrubDistance = 64;  // words ahead of the scrubber
  localparam int unsigned PuEventMax = Cfg.GridCols / 2 + 2;  // pile-up events in one cycle
  localparam int unsigned PuEventBits = $clog2(PuEventMax + 1);

  // Compressed ET thresholds
  localparam int CompTable[15] = '{8, 16, 24, 30, 36, 44, 52, 64, 80, 100, 130, 180, 260, 360, 520};

  typedef struct {
    bit valid;
    int raw;
    int et;
    int eta;
    int phi;
    int bin;
    int shape;
    int iso;
    bit q_core;
    bit q_window;
    bit q_lut;
    int cal_upset;    // bits flipped in its calibration word
    int iso_upset;    // and in its isolation word
    int eg_et;
    int eg_shape;
    int hoe;
    bit fg;
    bit q_cluster;
    int shape_upset;  // bits flipped in its shape word
    int hoe_upset;    // and in its H/E word
  } ref_cand_t;

  typedef struct {
    logic [3:0][31:0] data;
    bit               sof;
  } out_word_t;

  typedef struct {
    int presort;
    int sort;
  } drop_t;

  // DUT
  logic                                             clk;
  logic                                             rst_n;
  logic                                             active_bank;
  logic                                             row_valid;
  logic                            [     2:0]       row_index;
  dtau_cluster_t                   [Keep-1:0]       clus;
  dtau_xing_t                                       xing;
  dtau_win_req_t                                    cal_req;
  dtau_win_rsp_t                                    cal_rsp;
  dtau_win_req_t                                    iso_req;
  dtau_win_rsp_t                                    iso_rsp;
  dtau_win_req_t                                    shape_req;
  dtau_win_rsp_t                                    shape_rsp;
  dtau_win_req_t                                    hoe_req;
  dtau_win_rsp_t                                    hoe_rsp;
  dtau_link_t                                       link_tx       [4];
  dtau_link_t                                       link_next     [4];
  dtau_lut_status_t                                 lut_status;
  dtau_drop_t                                       drop;
  dtau_drop_t                                       eg_drop;
  logic                                             pu_init_done;
  logic                            [     4:0]       pu_sec_count;
  logic                            [     4:0]       pu_ded_count;
  logic                                             pu_cap_valid;
  logic                                             pu_cap_bank;
  logic                            [    10:0]       pu_cap_addr;
  dtau_cand_pkg::dtau_lut_report_t                  jet_lut;
  logic                                             frame_start;
  dtau_xing_t                                       frame_xing;
  logic                            [     4:0]       sort_overflow;
  logic                                             tau_valid;
  logic                            [$clog2(Pairs)-1:0] tau_index;
  logic                            [     1:0][31:0] tau_word;

  dtau_cand_path #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .active_bank_i     (active_bank),
      .row_valid_i       (row_valid),
      .row_index_i       (row_index),
      .clus_i            (clus),
      .xing_i            (xing),
      .cal_win_req_i     (cal_req),
      .cal_win_rsp_o     (cal_rsp),
      .iso_win_req_i     (iso_req),
      .iso_win_rsp_o     (iso_rsp),
      .eg_shape_win_req_i(shape_req),
      .eg_shape_win_rsp_o(shape_rsp),
      .eg_hoe_win_req_i  (hoe_req),
      .eg_hoe_win_rsp_o  (hoe_rsp),
      .pu_init_done_i    (pu_init_done),
      .pu_sec_count_i    (pu_sec_count[PuEventBits-1:0]),
      .pu_ded_count_i    (pu_ded_count[PuEventBits-1:0]),
      .pu_cap_valid_i    (pu_cap_valid),
      .pu_cap_bank_i     (pu_cap_bank),
      .pu_cap_addr_i     (pu_cap_addr),
      .jet_lut_i         (jet_lut),
      .tx_next_o         (link_next),
      .lut_status_o      (lut_status),
      .drop_o            (drop),
      .eg_drop_o         (eg_drop),
      .frame_start_o     (frame_start),
      .frame_xing_o      (frame_xing),
      .sort_overflow_o   (sort_overflow),
      .tau_valid_o       (tau_valid),
      .tau_index_o       (tau_index),
      .tau_word_o        (tau_word)
  );

  // The framers hand out their next words, so the bench registers them as
  // the output stage does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < 4; link++) begin
        link_tx[link] <= '0;
      end
    end else begin
      for (int link = 0; link < 4; link++) begin
        link_tx[link] <= link_next[link];
      end
    end
  end

  // CLOCK AND BOOKKEEPING
  int cycle;
  int errors;
  int frames_checked;
  int words_checked;
  int crossings_sent;
  int win_accesses;
  out_word_t expected[int];
  drop_t expected_drop[int];
  drop_t expected_eg_drop[int];
  dtau_xing_t word0_xing[int];  // crossing info by the cycle its word 0 leaves
  int word0_sort[int];
  int exports_checked;
  int cal_ref[2][CalWords];  // per bank
  int iso_ref[2][IsoWords];
  int shape_ref[2][ShapeWords];
  int hoe_ref[2][HoeWords];
  ref_cand_t clusters[CoreRows][Keep];  // crossing being driven

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $error("MISMATCH cycle %0d: %s", cycle, text);
    if (errors >= 20) begin
      $display("TEST FAILED");
      $fatal(1, "cand_path: too many mismatches");
    end
  endfunction

  // REFERENCE MODEL
  function automatic int compress(int value);
    int count;
    count = 0;
    foreach (CompTable[step]) if (value >= CompTable[step]) count++;
    return count;
  endfunction

  function automatic int ieta_bin(int eta);
    int column;
    int ieta;
    column = eta + Cfg.HaloCols;
    ieta = (column < Cfg.GridCols / 2) ? column - Cfg.GridCols / 2 : column - Cfg.GridCols / 2 + 1;
    return ((ieta < 0) ? -ieta : ieta) - 1;
  endfunction

  function automatic int cal_addr(int bin, int raw, int shape);
    return (bin << (CompEtBits + ShapeBits)) | (compress(raw) << ShapeBits) | shape;
  endfunction

  function automatic int iso_addr(int bin, int et, int ntt_comp);
    return (bin << (CompEtBits + CompNttBits)) | (compress(et) << CompNttBits) | ntt_comp;
  endfunction

  function automatic int shape_addr(int bin, int et, int shape);
    return (bin << (CompEtBits + 3)) | (compress(et) << 3) | (shape >> 5);
  endfunction

  function automatic int hoe_addr(int bin, int et);
    return (bin << CompEtBits) | compress(et);
  endfunction

  function automatic bit eg_outranks(ref_cand_t a, ref_cand_t b);
    if (a.eg_et != b.eg_et) return a.eg_et > b.eg_et;
    if (a.phi != b.phi) return a.phi < b.phi;
    return a.eta < b.eta;
  endfunction

  function automatic bit outranks(ref_cand_t a, ref_cand_t b);
    if (a.et != b.et) return a.et > b.et;
    if (a.phi != b.phi) return a.phi < b.phi;
    return a.eta < b.eta;
  endfunction

  function automatic logic [31:0] crc32(logic [31:0] words[9]);
    logic [31:0] crc;
    crc = '1;
    foreach (words[index]) begin
      for (int octet = 0; octet < 4; octet++) begin
        crc = crc ^ 32'(words[index][8*octet+:8]);
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] cand_word(ref_cand_t cand, int ntt_comp, bit lut_ready, bit bank,
                                            bit pu_ded);
    logic [31:0] word;
    int          data;
    int          tight;
    int          loose;
    word = '0;
    if (!cand.valid) return word;
    data = lut_ready ? iso_ref[bank][iso_addr(cand.bin, cand.et, ntt_comp)] : 0;
    tight = (data >> 9) & 511;
    loose = data & 511;
    word[31] = 1'b1;
    word[30:19] = 12'(cand.et);
    word[18:14] = 5'(cand.eta);
    word[13:11] = 3'(cand.phi);
    word[10] = lut_ready && cand.iso_upset != 2 && (cand.iso <= tight);
    word[9] = lut_ready && cand.iso_upset != 2 && (cand.iso <= loose);
    word[8] = !lut_ready || cand.q_lut || cand.iso_upset == 2 || pu_ded;
    word[7] = cand.shape[1];
    word[6] = cand.q_window;
    word[5] = cand.q_core;
    return word;
  endfunction

  function automatic logic [31:0] eg_word(ref_cand_t cand, bit lut_ready, bit bank, bit pu_ded);
    logic [31:0] word;
    int          shape_data;
    int          hoe_data;
    bit          force_clear;
    word = '0;
    if (!cand.valid) return word;
    shape_data = lut_ready ? shape_ref[bank][shape_addr(cand.bin, cand.eg_et, cand.eg_shape)] : 0;
    hoe_data = lut_ready ? hoe_ref[bank][hoe_addr(cand.bin, cand.eg_et)] : 0;
    force_clear = !lut_ready || cand.shape_upset == 2 || cand.hoe_upset == 2;
    word[31] = 1'b1;
    word[30:19] = 12'(cand.eg_et);
    word[18:14] = 5'(cand.eta);
    word[13:11] = 3'(cand.phi);
    word[10] = !force_clear && shape_data[cand.eg_shape%32];
    word[9] = !force_clear && hoe_data[cand.hoe*2+int'(cand.fg)];
    word[8] = force_clear || pu_ded;
    word[7] = cand.shape[1];
    word[6] = cand.q_cluster;
    word[5] = cand.fg;
    return word;
  endfunction

  // Expected frames of one crossing whose row 0 is driven with the given cycle count.
  function automatic void predict(dtau_xing_t info, int row0_cycle);
    ref_cand_t        list         [$];
    int               kept;
    int               sort_over;
    int               invalid;
    logic      [35:0] link_valid;
    logic      [31:0] words        [4]                                                       [10];
    bit               flags        [6];  // SEC and DED of calibration, isolation and pile-up
    bit               eg_flags     [6];  // SEC and DED of shape, H/E and pile-up
    ref_cand_t        eg_list      [$];
    int               eg_sort_over;

    foreach (clusters[row, slot]) begin
      ref_cand_t cand;
      cand = clusters[row][slot];
      if (cand.valid) begin
        int factor;
        int place;
        factor = info.tag.lut_ready ?
            cal_ref[info.tag.bank][cal_addr(cand.bin, cand.raw, cand.shape)] : 256;
        if (cand.cal_upset == 2) factor = 256;
        cand.q_lut = (cand.cal_upset == 2);
        if (cand.cal_upset == 1) flags[0] = 1'b1;
        if (cand.cal_upset == 2) flags[1] = 1'b1;
        cand.et = (cand.raw * factor) >> 8;
        if (cand.et > 4095) cand.et = 4095;
        place = 0;
        while (place < list.size() && outranks(list[place], cand)) place++;
        list.insert(place, cand);
        place = 0;
        while (place < eg_list.size() && eg_outranks(eg_list[place], cand)) place++;
        eg_list.insert(place, cand);
      end
    end
    eg_sort_over = (eg_list.size() > NumOut) ? eg_list.size() - NumOut : 0;
    for (int rank = 0; rank < eg_list.size() && rank < NumOut; rank++) begin
      if (eg_list[rank].shape_upset == 1) eg_flags[0] = 1'b1;
      if (eg_list[rank].shape_upset == 2) eg_flags[1] = 1'b1;
      if (eg_list[rank].hoe_upset == 1) eg_flags[2] = 1'b1;
      if (eg_list[rank].hoe_upset == 2) eg_flags[3] = 1'b1;
    end
    eg_flags[4] = info.pu_sec;
    eg_flags[5] = info.pu_ded;
    kept = list.size();
    sort_over = (kept > NumOut) ? kept - NumOut : 0;
    for (int rank = 0; rank < kept && rank < NumOut; rank++) begin
      if (list[rank].iso_upset == 1) flags[2] = 1'b1;
      if (list[rank].iso_upset == 2) flags[3] = 1'b1;
    end
    flags[4] = info.pu_sec;
    flags[5] = info.pu_ded;
    link_valid = info.link_valid & ((36'd1 << Cfg.NumLinks) - 1);
    invalid = Cfg.NumLinks - $countones(link_valid);

    for (int link = 0; link < 4; link++) begin
      words[link][0] = '0;
      words[link][0][11:0] = info.tag.bx;
      words[link][0][12] = info.tag.bc0;
      words[link][0][13] = 1'(link % 2);
      words[link][0][17:14] = link_valid[35:32];
      words[link][0][18] = (info.presort_overflow != 0) || ((link < 2) ? sort_over : eg_sort_over) != 0;
      words[link][0][22] = (link >= 2);
      words[link][0][19] = info.tag.bank;
      words[link][0][20] = info.tag.lut_ready;
      words[link][0][21] = (invalid != 0);
      words[link][0][30:25] = info.tag.region_id;
      words[link][0][31] = info.tag.playback;
      words[link][1] = link_valid[31:0];
      for (int pair = 0; pair < 6; pair++) begin
        int rank;
        rank = (link % 2) * Pairs + pair;
        if (link < 2) begin
          words[link][2+pair] = (pair < Pairs && rank < kept) ? cand_word(
              list[rank], info.ntt_comp, info.tag.lut_ready, info.tag.bank, info.pu_ded) : '0;
        end else begin
          words[link][2+pair] = (pair < Pairs && rank < kept) ?
              eg_word(eg_list[rank], info.tag.lut_ready, info.tag.bank, info.pu_ded) : '0;
        end
      end
    end
    words[0][8] = '0;
    words[0][8][6:0] = info.seeds;
    words[0][8][13:7] = info.presort_overflow;
    words[0][8][18:14] = 5'(sort_over);
    words[0][8][26:19] = info.ntt;
    words[0][8][29:27] = info.ntt_comp;
    words[1][8] = '0;
    foreach (flags[index]) words[1][8][index] = flags[index];
    words[1][8][6] = info.tag.bank;
    words[1][8][12:7] = 6'(invalid);
    words[1][8][19:13] = info.unmerged;
    words[2][8] = '0;
    words[2][8][6:0] = info.seeds;
    words[2][8][13:7] = info.presort_overflow;
    words[2][8][18:14] = 5'(eg_sort_over);
    words[3][8] = '0;
    foreach (eg_flags[index]) words[3][8][index] = eg_flags[index];
    words[3][8][6] = info.tag.bank;
    words[3][8][12:7] = 6'(invalid);

    for (int link = 0; link < 4; link++) begin
      logic [31:0] body[9];
      foreach (body[index]) body[index] = words[link][index];
      words[link][9] = crc32(body);
    end

    for (int index = 0; index < 10; index++) begin
      out_word_t word;
      for (int link = 0; link < 4; link++) word.data[link] = words[link][index];
      word.sof = (index == 0);
      if (expected.exists(row0_cycle + RowToWord0 + index)) fail("frames overlap in the testbench");
      expected[row0_cycle+RowToWord0+index] = word;
    end
    expected_drop[row0_cycle+RowToDrop] = '{presort: info.presort_overflow, sort: sort_over};
    word0_xing[row0_cycle+RowToWord0] = info;
    word0_sort[row0_cycle+RowToWord0] = sort_over;
    expected_eg_drop[row0_cycle+RowToDrop] = '{
        presort: info.presort_overflow,
        sort: eg_sort_over
    };
  endfunction

  // CROSSING STIMULUS
  function automatic ref_cand_t empty_cand();
    ref_cand_t cand;
    cand = '{default: 0};
    return cand;
  endfunction

  function automatic int random_raw();
    case ($urandom_range(
        5
    ))
      0: return CompTable[$urandom_range(14)] - $urandom_range(1);
      1: return $urandom_range(4095, 3800);
      2: return $urandom_range(60);
      default: return $urandom_range(4095);
    endcase
  endfunction

  // Fills the rows with distinct towers. Phi is the core row.
  function automatic void random_clusters(int fill);
    for (int row = 0; row < CoreRows; row++) begin
      bit used[CoreCols];
      for (int slot = 0; slot < Keep; slot++) begin
        ref_cand_t cand;
        cand = empty_cand();
        cand.valid = ($urandom_range(99) < fill);
        do cand.eta = $urandom_range(CoreCols - 1); while (used[cand.eta]);
        used[cand.eta] = 1'b1;
        cand.phi = row;
        cand.bin = ieta_bin(cand.eta);
        cand.raw = random_raw();
        cand.shape = $urandom_range(3);
        cand.iso = ($urandom_range(3) == 0) ? $urandom_range(8191) : $urandom_range(600);
        cand.q_core = 1'($urandom);
        cand.q_window = 1'($urandom);
        cand.eg_et = ($urandom_range(3) == 0) ? cand.raw : random_raw();
        cand.eg_shape = $urandom_range(255);
        cand.hoe = $urandom_range(7);
        cand.fg = 1'($urandom);
        cand.q_cluster = 1'($urandom);
        clusters[row][slot] = cand;
      end
    end
  endfunction

  function automatic dtau_xing_t random_xing(bit lut_ready);
    dtau_xing_t info;
    int kept;
    kept = 0;
    foreach (clusters[row, slot]) kept += int'(clusters[row][slot].valid);
    info = '0;
    info.tag.bx = BxBits'($urandom);
    info.tag.bc0 = (info.tag.bx == 0);
    info.tag.orbit = $urandom;
    info.tag.bank = 1'($urandom);
    info.tag.lut_ready = lut_ready;
    info.tag.playback = 1'($urandom);
    info.tag.region_id = RegionIdBits'($urandom);
    info.tag.exch_mask = NumExchLanes'($urandom);
    info.ntt = NttBits'($urandom);
    info.ntt_comp = (info.ntt >> Cfg.NttShift) > 7 ? 3'd7 : CompNttBits'(info.ntt >> Cfg.NttShift);
    info.presort_overflow = SeedCountBits'($urandom_range(12));
    info.seeds = SeedCountBits'(kept) + info.presort_overflow;
    info.unmerged = SeedCountBits'($urandom_range(5));
    info.link_valid = ($urandom_range(1) == 1) ? '1 : {4'($urandom), 32'($urandom)};
    info.pu_sec = ($urandom_range(7) == 0);
    info.pu_ded = ($urandom_range(7) == 0);
    return info;
  endfunction

  task automatic drive_crossing(dtau_xing_t info);
    for (int row = 0; row < CoreRows; row++) begin
      @(negedge clk);
      if (row == 0) predict(info, cycle);
      row_valid = 1'b1;
      row_index = 3'(row);
      for (int slot = 0; slot < Keep; slot++) begin
        ref_cand_t cand;
        cand = clusters[row][slot];
        clus[slot] = dtau_cluster_t'({$urandom, $urandom, $urandom, $urandom});
        clus[slot].valid = cand.valid;
        if (cand.valid || $urandom_range(1) == 1) begin
          clus[slot].raw_et = RawEtBits'(cand.raw);
          clus[slot].seed_et = 9'($urandom);
          clus[slot].eta = EtaIdxBits'(cand.eta);
          clus[slot].phi = PhiIdxBits'(cand.phi);
          clus[slot].ieta_bin = 4'(cand.bin);
          clus[slot].shape = ShapeBits'(cand.shape);
          clus[slot].iso = IsoBits'(cand.iso);
          clus[slot].q_core = cand.q_core;
          clus[slot].q_window = cand.q_window;
          clus[slot].eg_et = RawEtBits'(cand.eg_et);
          clus[slot].eg_shape = EgShapeBits'(cand.eg_shape);
          clus[slot].hoe = HoeBits'(cand.hoe);
          clus[slot].fg = cand.fg;
          clus[slot].eg_q_cluster = cand.q_cluster;
        end
      end
      xing = info;
      if (row != CoreRows - 1) begin
        xing.seeds = SeedCountBits'($urandom);
        xing.presort_overflow = SeedCountBits'($urandom);
        xing.unmerged = SeedCountBits'($urandom);
      end
    end
    for (int idle = 0; idle < 10 - CoreRows; idle++) begin
      @(negedge clk);
      row_valid = 1'b0;
      row_index = 3'($urandom);
    end
    crossings_sent++;
  endtask

  task automatic random_crossings(int count, bit lut_ready);
    for (int crossing = 0; crossing < count; crossing++) begin
      random_clusters((crossing % 4 == 0) ? 100 : $urandom_range(100));
      drive_crossing(random_xing(lut_ready));
    end
  endtask

  // WINDOW ACCESS
  // LUT numbers as in the capture: 0 calibration, 1 isolation, 3 shape, 4 H/E
  function automatic dtau_win_rsp_t win_rsp(int lut);
    case (lut)
      0: return cal_rsp;
      1: return iso_rsp;
      3: return shape_rsp;
      default: return hoe_rsp;
    endcase
  endfunction

  function automatic void win_drive(int lut, dtau_win_req_t request);
    case (lut)
      0: cal_req = request;
      1: iso_req = request;
      3: shape_req = request;
      default: hoe_req = request;
    endcase
  endfunction

  task automatic win_access(input int lut, input bit write, input bit active, input int addr,
                            input int wdata, output int rdata, output bit error);
    dtau_win_req_t request;
    int waited;
    request = '{valid: 1'b1, write: write, active: active, addr: 16'(addr), wdata: wdata};
    @(negedge clk);
    win_drive(lut, request);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!win_rsp(
        lut
    ).done && waited < 5000);
    if (lut_status.init_done && waited > WinWaitMax)
      fail($sformatf("window waited %0d cycles", waited));
    rdata = win_rsp(lut).rdata;
    error = win_rsp(lut).error;
    @(negedge clk);
    win_drive(lut, '0);
    win_accesses++;
  endtask

  function automatic int ref_word(int lut, bit bank, int addr);
    case (lut)
      0: return cal_ref[bank][addr];
      1: return iso_ref[bank][addr];
      3: return shape_ref[bank][addr];
      default: return hoe_ref[bank][addr];
    endcase
  endfunction

  task automatic win_write(int lut, int addr, int data);
    int rdata;
    bit error;
    win_access(lut, 1'b1, 1'b0, addr, data, rdata, error);
    if (error) fail($sformatf("window write %0d/%0d refused", lut, addr));
    case (lut)
      0: cal_ref[!active_bank][addr] = data & 32'h3FF;
      1: iso_ref[!active_bank][addr] = data & 32'h3FFFF;
      3: shape_ref[!active_bank][addr] = data;
      default: hoe_ref[!active_bank][addr] = data & 32'hFFFF;
    endcase
  endtask

  // Reads the shadow bank, or the active bank with active set.
  task automatic win_check(int lut, int addr, bit active = 1'b0);
    int rdata;
    bit error;
    int want;
    bit bank;
    bank = active ? active_bank : !active_bank;
    win_access(lut, 1'b0, active, addr, 0, rdata, error);
    want = ref_word(lut, bank, addr);
    if (error || rdata != want) begin
      fail($sformatf(
           "window read %0d/%0d bank %0d expected %h seen %h error %0d",
           lut,
           addr,
           bank,
           want,
           rdata,
           error
           ));
    end
  endtask

  task automatic program_luts();
    for (int addr = 0; addr < CalWords; addr++) begin
      case ($urandom_range(
          7
      ))
        0: win_write(1'b0, addr, 0);
        1: win_write(1'b0, addr, 1023);
        2: win_write(1'b0, addr, 256);
        default: win_write(1'b0, addr, $urandom_range(1023) | (int'($urandom_range(1)) << 20));
      endcase
    end
    for (int addr = 0; addr < IsoWords; addr++) begin
      win_write(1'b1, addr, ($urandom_range(511) << 9) | $urandom_range(511));
    end
    for (int addr = 0; addr < ShapeWords; addr++) begin
      win_write(3, addr, ($urandom_range(7) == 0) ? '1 : $urandom);
    end
    for (int addr = 0; addr < HoeWords; addr++) begin
      win_write(4, addr, $urandom_range(65535));
    end
  endtask

  // Wait for the last frame of the crossings in flight before LUT words are
  // rewritten, because the reference reads the words when a crossing is
  // driven and its lookups come later. Random crossings may be tagged with
  // the shadow bank, which in the block the commit hold rules out.
  task automatic drain_crossings();
    repeat (RowToWord0 + 10) @(negedge clk);
  endtask

  // DIRECTED EDGES
  // Each case sits on its own |ieta| bin, so its two LUT words are its own.
  task automatic edge_crossing(bit lut_ready);
    dtau_xing_t info;
    // raw, factor, isolation sum, tight, loose
    int cases[8][5] = '{
        '{40, 0, 5, 5, 5},
        '{4095, 1023, 6, 5, 6},
        '{4080, 257, 7, 6, 6},
        '{4081, 257, 0, 0, 0},
        '{1000, 128, 8191, 511, 511},
        '{511, 512, 511, 511, 510},
        '{2, 1, 300, 299, 300},
        '{0, 300, 1, 0, 1}
    };
    int count;
    count = (CoreRows < 8) ? CoreRows : 8;
    if (count > CoreCols / 2) count = CoreCols / 2;
    foreach (clusters[row, slot]) clusters[row][slot] = empty_cand();
    info = '0;
    drain_crossings();
    for (int index = 0; index < count; index++) begin
      ref_cand_t cand;
      int et;
      cand = empty_cand();
      cand.valid = 1'b1;
      cand.phi = index;
      cand.eta = index;
      cand.bin = ieta_bin(index);
      cand.raw = cases[index][0];
      cand.shape = index % 4;
      cand.iso = cases[index][2];
      clusters[index][0] = cand;
      win_write(1'b0, cal_addr(cand.bin, cand.raw, cand.shape), cases[index][1]);
      et = (cand.raw * cases[index][1]) >> 8;
      if (et > 4095) et = 4095;
      for (int ntt_comp = 0; ntt_comp < 8; ntt_comp++) begin
        win_write(1'b1, iso_addr(cand.bin, et, ntt_comp), (cases[index][3] << 9) | cases[index][4]);
      end
    end
    info = random_xing(lut_ready);
    info.tag.bank = !active_bank;
    drive_crossing(info);
  endtask

  // RAM BACKDOOR
  // Upsets are flipped straight into one replica of a LUT bank.
  int          poke_lut;
  int          poke_bank;
  int          poke_replica;
  int          poke_addr;
  logic [63:0] poke_mask;
  event        poke_event;

  for (genvar bank = 0; bank < 2; bank++) begin : gen_door_bank
    for (genvar replica = 0; replica < Keep; replica++) begin : gen_cal_door
      always @(poke_event) begin
        if (poke_lut == 0 && poke_bank == bank && poke_replica == replica) begin
          u_dut.u_cal_lut.gen_bank[bank].gen_replica[replica].u_ram.mem[poke_addr] ^=
              poke_mask[CalCodeBits-1:0];
        end
      end
    end
    for (genvar replica = 0; replica < 2; replica++) begin : gen_iso_door
      always @(poke_event) begin
        if (poke_lut == 1 && poke_bank == bank && poke_replica == replica) begin
          u_dut.u_iso_lut.gen_bank[bank].gen_replica[replica].u_ram.mem[poke_addr] ^=
              poke_mask[IsoCodeBits-1:0];
        end
        if (poke_lut == 3 && poke_bank == bank && poke_replica == replica) begin
          u_dut.u_eg_shape_lut.gen_bank[bank].gen_replica[replica].u_ram.mem[poke_addr] ^=
              poke_mask[ShapeCodeBits-1:0];
        end
        if (poke_lut == 4 && poke_bank == bank && poke_replica == replica) begin
          u_dut.u_eg_hoe_lut.gen_bank[bank].gen_replica[replica].u_ram.mem[poke_addr] ^=
              poke_mask[HoeCodeBits-1:0];
        end
      end
    end
  end

  // Capture keys of the uncorrectable words in place, and lookup counts
  bit ded_places   [int];
  int pu_captures = 0;
  int jet_captures = 0;
  int sec_lookups;
  int ded_lookups;
  int ev_sec_count;
  int ev_ded_count;

  function automatic int place_key(int lut, int bank, int replica, int addr);
    return ((lut * 2 + bank) * 4 + replica) * 4096 + addr;
  endfunction

  function automatic int code_bits(int lut);
    case (lut)
      0: return CalCodeBits;
      1: return IsoCodeBits;
      3: return ShapeCodeBits;
      default: return HoeCodeBits;
    endcase
  endfunction

  task automatic upset(int lut, int bank, int replica, int addr, int flips);
    logic [63:0] mask;
    mask = '0;
    while ($countones(
        mask
    ) < flips) begin
      mask[$urandom_range(code_bits(lut)-1)] = 1'b1;
    end
    poke_lut     = lut;
    poke_bank    = bank;
    poke_replica = replica;
    poke_addr    = addr;
    poke_mask    = mask;
    ->poke_event;
    #0;
    if (flips == 2) ded_places[place_key(lut, bank, replica, addr)] = 1'b1;
  endtask

  function automatic bit near_scrubber(int lut, int bank, int addr);
    int scrub;
    int words;
    case (lut)
      0: begin
        words = CalWords;
        scrub = int'(u_dut.u_cal_lut.scrub_addr_q[bank]);
      end
      1: begin
        words = IsoWords;
        scrub = int'(u_dut.u_iso_lut.scrub_addr_q[bank]);
      end
      3: begin
        words = ShapeWords;
        scrub = int'(u_dut.u_eg_shape_lut.scrub_addr_q[bank]);
      end
      default: begin
        words = HoeWords;
        scrub = int'(u_dut.u_eg_hoe_lut.scrub_addr_q[bank]);
      end
    endcase
    // A small LUT keeps a quarter of its words clear, so some position of
    // the scrubber leaves every upset word of a crossing outside the margin.
    return ((addr - scrub + words) % words) < ((words / 4 < ScrubDistance) ? words / 4 : ScrubDistance);
  endfunction

  // One candidate per row on the shadow bank, factors of 1.0 so the ranks
  // follow the rows, and random single and double upsets in the words each
  // candidate looks up. Single upsets wait until the scrubber is far from
  // them, so the lookups still see them. The words are rewritten afterwards,
  // which clears every upset.
  task automatic upset_crossing();
    dtau_xing_t info;
    bit         bank;
    int         count;
    int         cal_words  [$];
    int         iso_words  [$];
    int         iso_data   [$];
    int         shape_words[$];
    int         shape_data [$];
    int         hoe_words  [$];
    int         hoe_data   [$];
    ref_cand_t  cands      [$];

    bank  = !active_bank;
    count = (CoreRows < 8) ? CoreRows : 8;
    if (count > CoreCols / 2) count = CoreCols / 2;
    foreach (clusters[row, slot]) clusters[row][slot] = empty_cand();
    for (int index = 0; index < count; index++) begin
      ref_cand_t cand;
      cand = empty_cand();
      cand.valid = 1'b1;
      cand.phi = index;
      cand.eta = index;
      cand.bin = ieta_bin(index);
      cand.raw = 3000 - 300 * index;
      cand.shape = index % 4;
      cand.iso = $urandom_range(600);
      cand.cal_upset = $urandom_range(2);
      cand.iso_upset = $urandom_range(2);
      cand.eg_et = 3000 - 300 * index;
      cand.eg_shape = $urandom_range(255);
      cand.hoe = $urandom_range(7);
      cand.fg = 1'($urandom);
      cand.shape_upset = $urandom_range(2);
      cand.hoe_upset = $urandom_range(2);
      clusters[index][index%Keep] = cand;
      cands.push_back(cand);
    end
    info = random_xing(1'b1);
    info.tag.bank = bank;

    drain_crossings();
    foreach (cands[index]) begin
      int data;
      cal_words.push_back(cal_addr(cands[index].bin, cands[index].raw, cands[index].shape));
      iso_words.push_back(iso_addr(cands[index].bin, cands[index].raw, info.ntt_comp));
      data = ($urandom_range(511) << 9) | $urandom_range(511);
      iso_data.push_back(data);
      win_write(1'b0, cal_words[index], 256);
      win_write(1'b1, iso_words[index], data);
      shape_words.push_back(shape_addr(cands[index].bin, cands[index].eg_et, cands[index].eg_shape
                            ));
      shape_data.push_back($urandom);
      win_write(3, shape_words[index], shape_data[index]);
      hoe_words.push_back(hoe_addr(cands[index].bin, cands[index].eg_et));
      hoe_data.push_back($urandom_range(65535));
      win_write(4, hoe_words[index], hoe_data[index]);
    end

    for (int waited = 0; waited < 5000; waited++) begin
      bit near;
      near = 1'b0;
      foreach (cands[index]) begin
        if (cands[index].cal_upset == 1 && near_scrubber(0, bank, cal_words[index])) near = 1'b1;
        if (cands[index].iso_upset == 1 && near_scrubber(1, bank, iso_words[index])) near = 1'b1;
        if (cands[index].shape_upset == 1 && near_scrubber(3, bank, shape_words[index])) begin
          near = 1'b1;
        end
        if (cands[index].hoe_upset == 1 && near_scrubber(4, bank, hoe_words[index])) near = 1'b1;
      end
      if (!near) break;
      @(negedge clk);
    end

    foreach (cands[index]) begin
      int rank;
      rank = index;
      if (cands[index].cal_upset != 0) begin
        upset(0, bank, index % Keep, cal_words[index], cands[index].cal_upset);
        if (cands[index].cal_upset == 1) sec_lookups++;
        else ded_lookups++;
      end
      if (rank < NumOut && cands[index].iso_upset != 0) begin
        upset(1, bank, (rank < Pairs) ? 0 : 1, iso_words[index], cands[index].iso_upset);
        if (cands[index].iso_upset == 1) sec_lookups++;
        else ded_lookups++;
      end else begin
        clusters[index][index%Keep].iso_upset = 0;
      end
      if (rank < NumOut && cands[index].shape_upset != 0) begin
        upset(3, bank, (rank < Pairs) ? 0 : 1, shape_words[index], cands[index].shape_upset);
        if (cands[index].shape_upset == 1) sec_lookups++;
        else ded_lookups++;
      end else begin
        clusters[index][index%Keep].shape_upset = 0;
      end
      if (rank < NumOut && cands[index].hoe_upset != 0) begin
        upset(4, bank, (rank < Pairs) ? 0 : 1, hoe_words[index], cands[index].hoe_upset);
        if (cands[index].hoe_upset == 1) sec_lookups++;
        else ded_lookups++;
      end else begin
        clusters[index][index%Keep].hoe_upset = 0;
      end
    end
    drive_crossing(info);

    drain_crossings();
    foreach (cands[index]) begin
      win_write(1'b0, cal_words[index], 256);
      win_write(1'b1, iso_words[index], iso_data[index]);
      win_write(3, shape_words[index], shape_data[index]);
      win_write(4, hoe_words[index], hoe_data[index]);
    end
    ded_places.delete();
  endtask

  // Capture priority: calibration, isolation, pile-up, shape, H/E, jet. The
  // capture leaves two cycles after the LUTs report it.
  logic [5:0] captures_q;
  logic [5:0] captures_q2;

  always @(posedge clk) begin
    if (rst_n && lut_status.cap_valid) begin
      int first;
      first = 0;
      while (first < 6 && !captures_q2[first]) first++;
      if (first == 6 || int'(lut_status.cap_lut) != first) begin
        fail($sformatf("capture of LUT %0d, LUT captures %b", lut_status.cap_lut, captures_q2));
      end
    end
    captures_q2 <= captures_q;
    captures_q <= {
      jet_lut.cap_valid,
      u_dut.hoe_cap_valid,
      u_dut.shape_cap_valid,
      pu_cap_valid,
      u_dut.iso_cap_valid,
      u_dut.cal_cap_valid
    };
  end

  always @(posedge clk) begin
    if (rst_n) begin
      ev_sec_count += int'(lut_status.ev_sec);
      ev_ded_count += int'(lut_status.ev_ded);
      if (lut_status.cap_valid && lut_status.cap_lut == 3'd2) pu_captures++;
      if (lut_status.cap_valid && lut_status.cap_lut == 3'd5) jet_captures++;
      if (lut_status.cap_valid && !ded_places.exists(
              place_key(
                  lut_status.cap_lut,
                  lut_status.cap_bank,
                  lut_status.cap_replica,
                  lut_status.cap_addr)
          )) begin
        fail($sformatf(
             "capture of LUT %0d bank %0d replica %0d address %0d, no double upset there",
             lut_status.cap_lut,
             lut_status.cap_bank,
             lut_status.cap_replica,
             lut_status.cap_addr
             ));
      end
    end
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (expected.exists(cycle)) begin
        out_word_t want;
        want = expected[cycle];
        expected.delete(cycle);
        for (int link = 0; link < 4; link++) begin
          if (!link_tx[link].valid || link_tx[link].sof !== want.sof ||
              link_tx[link].data !== want.data[link]) begin
            fail($sformatf(
                 "link %0d expected %h sof %0d, seen %h sof %0d valid %0d",
                 link,
                 want.data[link],
                 want.sof,
                 link_tx[link].data,
                 link_tx[link].sof,
                 link_tx[link].valid
                 ));
          end
        end
        words_checked++;
        if (want.sof) frames_checked++;
      end else if (link_tx[0].valid || link_tx[1].valid || link_tx[2].valid || link_tx[3].valid) begin
        fail("output valid outside a frame");
      end

      if (expected_drop.exists(cycle)) begin
        drop_t want;
        want = expected_drop[cycle];
        expected_drop.delete(cycle);
        if (!drop.valid || int'(drop.presort) != want.presort || int'(drop.sort) != want.sort) begin
          fail($sformatf(
               "drop expected %0d/%0d seen %0d/%0d valid %0d",
               want.presort,
               want.sort,
               drop.presort,
               drop.sort,
               drop.valid
               ));
        end
      end else if (drop.valid) begin
        fail("drop strobe outside its cycle");
      end

      if (expected_eg_drop.exists(cycle)) begin
        drop_t want;
        want = expected_eg_drop[cycle];
        expected_eg_drop.delete(cycle);
        if (!eg_drop.valid || int'(eg_drop.presort) != want.presort ||
            int'(eg_drop.sort) != want.sort) begin
          fail($sformatf(
               "e/gamma drop expected %0d/%0d seen %0d/%0d valid %0d",
               want.presort,
               want.sort,
               eg_drop.presort,
               eg_drop.sort,
               eg_drop.valid
               ));
        end
      end else if (eg_drop.valid) begin
        fail("e/gamma drop strobe outside its cycle");
      end
    end
  end

  // EXPORTS TO THE EXCHANGE
  // The frame start comes one cycle before word 0, and own pair k comes in
  // the cycle of word k, two cycles ahead of its words 2 + k on links 0 and 1.
  always @(posedge clk) begin
    if (rst_n) begin
      int word0;
      word0 = -1;
      for (int back = 0; back < Pairs; back++) begin
        if (word0_xing.exists(cycle - back)) word0 = cycle - back;
      end
      if (frame_start !== word0_xing.exists(cycle + 1)) begin
        fail($sformatf("frame_start_o %0d out of its cycle", frame_start));
      end else if (frame_start) begin
        if (frame_xing !== word0_xing[cycle+1]) begin
          fail($sformatf("frame_xing_o expected %h seen %h", word0_xing[cycle+1], frame_xing));
        end
        if (int'(sort_overflow) != word0_sort[cycle+1]) begin
          fail($sformatf("sort_overflow_o expected %0d seen %0d", word0_sort[cycle+1], sort_overflow
               ));
        end
        exports_checked++;
      end
      if (tau_valid !== (word0 >= 0)) begin
        fail($sformatf("tau_valid_o %0d out of its cycle", tau_valid));
      end else if (tau_valid) begin
        if (int'(tau_index) != cycle - word0) begin
          fail($sformatf("tau_index_o expected %0d seen %0d", cycle - word0, tau_index));
        end
        for (int link = 0; link < 2; link++) begin
          if (!expected.exists(cycle + 2) || tau_word[link] !== expected[cycle+2].data[link]) begin
            fail($sformatf(
                 "tau_word_o[%0d] %h is not word %0d of link %0d",
                 link,
                 tau_word[link],
                 2 + cycle - word0,
                 link
                 ));
          end
        end
        exports_checked++;
      end
      if (word0_xing.exists(cycle - Pairs)) begin
        word0_xing.delete(cycle - Pairs);
        word0_sort.delete(cycle - Pairs);
      end
    end
  end

  // SEQUENCE
  initial begin
    int seed;
    int rdata;
    bit error;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    frames_checked = 0;
    words_checked = 0;
    exports_checked = 0;
    crossings_sent = 0;
    win_accesses = 0;
    sec_lookups = 0;
    ded_lookups = 0;
    ev_sec_count = 0;
    ev_ded_count = 0;
    cycle = 0;
    rst_n = 1'b0;
    active_bank = 1'b0;
    row_valid = 1'b0;
    row_index = '0;
    clus = '0;
    xing = '0;
    cal_req = '0;
    iso_req = '0;
    shape_req = '0;
    hoe_req = '0;
    captures_q = '0;
    captures_q2 = '0;
    pu_init_done = 1'b0;
    pu_sec_count = '0;
    pu_ded_count = '0;
    pu_cap_valid = 1'b0;
    pu_cap_bank = 1'b0;
    pu_cap_addr = '0;
    jet_lut = '0;
    foreach (cal_ref[bank, addr]) cal_ref[bank][addr] = CalDefault;
    foreach (iso_ref[bank, addr]) iso_ref[bank][addr] = 0;
    foreach (shape_ref[bank, addr]) shape_ref[bank][addr] = 0;
    foreach (hoe_ref[bank, addr]) hoe_ref[bank][addr] = 0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;

    // Crossings released during the init pass, and a window read that must
    // wait for the pass to end.
    fork
      random_crossings(20, 1'b0);
      win_check(1'b0, 5);
    join
    // The pile-up and jet LUTs finish last here, so init done waits for both.
    repeat (IsoWords + 10) @(negedge clk);
    if (lut_status.init_done) fail("init done before the pile-up and jet LUTs");
    pu_init_done = 1'b1;
    @(negedge clk);
    if (lut_status.init_done) fail("init done before the jet LUT");
    pu_init_done = 1'b0;
    jet_lut.init_done = 1'b1;
    @(negedge clk);
    if (lut_status.init_done) fail("init done before the pile-up LUT");
    pu_init_done = 1'b1;
    @(negedge clk);
    if (!lut_status.init_done) fail("init pass did not finish");
    win_check(1'b1, IsoWords - 1);
    win_check(3, ShapeWords - 1);
    win_check(4, HoeWords - 1);

    // defaults seen through the lookups
    random_crossings(20, 1'b1);

    // Program both banks of both LUTs while crossings flow, with results
    // that do not depend on the LUT contents, then check them through the
    // lookups. The bank swaps between the two passes, as after a commit.
    for (int pass = 0; pass < 2; pass++) begin
      fork
        random_crossings(CalWords + IsoWords, 1'b0);
        program_luts();
      join_any
      wait fork;
      @(negedge clk);
      active_bank = !active_bank;
    end
    for (int sample = 0; sample < 64; sample ++) begin
      win_check(1'b0, $urandom_range(CalWords - 1), 1'(sample % 2));
      win_check(1'b1, $urandom_range(IsoWords - 1), 1'(sample % 2));
      win_check(3, $urandom_range(ShapeWords - 1), 1'(sample % 2));
      win_check(4, $urandom_range(HoeWords - 1), 1'(sample % 2));
    end

    // out-of-range addresses are refused and alias nothing
    win_access(1'b0, 1'b1, 1'b0, CalWords, 77, rdata, error);
    if (!error) fail("calibration window accepted an address beyond the LUT");
    win_access(1'b0, 1'b1, 1'b1, 3, 77, rdata, error);
    if (!error) fail("calibration window accepted a write to the active bank");
    win_access(1'b1, 1'b0, 1'b0, IsoWords, 0, rdata, error);
    if (!error || rdata != 0) fail("isolation window read beyond the LUT");
    win_access(3, 1'b1, 1'b0, ShapeWords, 77, rdata, error);
    if (!error) fail("shape window accepted an address beyond the LUT");
    win_access(4, 1'b0, 1'b0, HoeWords, 0, rdata, error);
    if (!error || rdata != 0) fail("H/E window read beyond the LUT");
    win_access(4, 1'b1, 1'b1, 3, 77, rdata, error);
    if (!error) fail("H/E window accepted a write to the active bank");
    win_check(1'b0, 0);
    win_check(4, 3);

    random_crossings(200, 1'b1);
    edge_crossing(1'b1);
    edge_crossing(1'b0);
    if (ev_sec_count != 0 || ev_ded_count != 0) begin
      fail($sformatf(
           "%0d corrected and %0d uncorrectable events without upsets", ev_sec_count, ev_ded_count
           ));
    end

    // Upsets seen by lookups: corrected, or the defaults with the quality
    // bit, and the per-crossing flags of the summary word
    for (int crossing = 0; crossing < 12; crossing++) begin
      upset_crossing();
      random_crossings(2, 1'b1);
    end
    if (ev_sec_count < sec_lookups || ev_ded_count < ded_lookups) begin
      fail($sformatf(
           "%0d corrected and %0d uncorrectable events, lookups alone saw %0d and %0d",
           ev_sec_count,
           ev_ded_count,
           sec_lookups,
           ded_lookups
           ));
    end
    $display("cand_path: upsets seen by %0d lookups, %0d corrected and %0d uncorrectable events",
             sec_lookups + ded_lookups, ev_sec_count, ev_ded_count);
    random_crossings(50, 1'b1);
    random_crossings(10, 1'b0);

    // Pile-up events join the counts, and a pile-up capture that meets none
    // of the other LUTs is taken as LUT 2
    repeat (RowToWord0 + 20) @(negedge clk);
    begin
      int sec_before;
      int ded_before;
      sec_before = ev_sec_count;
      ded_before = ev_ded_count;
      ded_places[place_key(2, 1, 0, 32*5+3)] = 1'b1;
      pu_sec_count = 5'(PuEventMax);
      pu_ded_count = 5'd2;
      pu_cap_valid = 1'b1;
      pu_cap_bank = 1'b1;
      pu_cap_addr = 11'(32 * 5 + 3);
      @(negedge clk);
      pu_sec_count = 5'd1;
      pu_ded_count = '0;
      pu_cap_valid = 1'b0;
      @(negedge clk);
      pu_sec_count = '0;
      repeat (PuEventMax + 10) @(negedge clk);
      if (ev_sec_count - sec_before != PuEventMax + 1 || ev_ded_count - ded_before != 2) begin
        fail($sformatf(
             "pile-up events gave %0d corrected and %0d uncorrectable, expected %0d and 2",
             ev_sec_count - sec_before,
             ev_ded_count - ded_before,
             PuEventMax + 1
             ));
      end
      if (pu_captures != 1) fail($sformatf("%0d pile-up captures, expected 1", pu_captures));
      ded_places.delete();
    end

    // Jet events join the counts the same way. A jet capture beside a
    // pile-up capture loses, and one on its own is taken as LUT 5 with its
    // bank, replica and word address.
    repeat (RowToWord0 + 20) @(negedge clk);
    begin
      int sec_before;
      int ded_before;
      int jet_addr;
      sec_before = ev_sec_count;
      ded_before = ev_ded_count;
      jet_addr = (1 << jet_addr_bits(Cfg)) - 1;
      ded_places[place_key(2, 0, 0, 32*2+1)] = 1'b1;
      ded_places[place_key(5, 1, 1, jet_addr)] = 1'b1;
      jet_lut.sec_count = 8'd6;
      jet_lut.ded_count = 8'd1;
      jet_lut.cap_valid = 1'b1;
      jet_lut.cap_bank = 1'b0;
      jet_lut.cap_replica = 2'd0;
      jet_lut.cap_addr = 11'd3;
      pu_ded_count = 5'd1;
      pu_cap_valid = 1'b1;
      pu_cap_bank = 1'b0;
      pu_cap_addr = 11'(32 * 2 + 1);
      @(negedge clk);
      pu_ded_count = '0;
      pu_cap_valid = 1'b0;
      jet_lut.sec_count = '0;
      jet_lut.ded_count = 8'd2;
      jet_lut.cap_bank = 1'b1;
      jet_lut.cap_replica = 2'd1;
      jet_lut.cap_addr = 11'(jet_addr);
      @(negedge clk);
      jet_lut.ded_count = '0;
      jet_lut.cap_valid = 1'b0;
      repeat (20) @(negedge clk);
      if (ev_sec_count - sec_before != 6 || ev_ded_count - ded_before != 4) begin
        fail($sformatf(
             "jet events gave %0d corrected and %0d uncorrectable, expected 6 and 4",
             ev_sec_count - sec_before,
             ev_ded_count - ded_before
             ));
      end
      if (pu_captures != 2 || jet_captures != 1) begin
        fail($sformatf(
             "%0d pile-up and %0d jet captures, expected 2 and 1", pu_captures, jet_captures));
      end
      ded_places.delete();
    end

    repeat (40) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d expected words never seen", expected.size()));
    $display("cand_path: %0d crossings, %0d frames, %0d words, %0d exports, %0d window accesses",
             crossings_sent, frames_checked, words_checked, exports_checked, win_accesses);
    if (exports_checked != frames_checked * (1 + Pairs)) begin
      fail($sformatf("%0d exports checked for %0d frames", exports_checked, frames_checked));
    end
    if (errors == 0 && frames_checked == crossings_sent && frames_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "cand_path: %0d errors", errors);
    end
    $finish;
  end

endmodule

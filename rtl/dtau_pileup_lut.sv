// Two-bank SECDED-protected pile-up LUT in flops, with init pass, scrubber and register window.
module dtau_pileup_lut #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    localparam int unsigned Entries = Cfg.GridCols / 2,
    localparam int unsigned EventBits = $clog2(Entries + 3)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_bank_i,
    input logic lookup_valid_i,
    input logic lookup_bank_i,
    input logic [dtau_pkg::CompNttBits-1:0] lookup_bin_i,  // compressed nTT
    output logic lookup_valid_o,  // one cycle after the request
    output logic [Entries-1:0][dtau_pkg::PileupBits-1:0] lookup_data_o,  // 0 where uncorrectable
    output logic [Entries-1:0] lookup_sec_o,
    output logic [Entries-1:0] lookup_ded_o,
    input win_req_t win_req_i,
    output win_rsp_t win_rsp_o,
    output logic init_done_o,
    output logic [EventBits-1:0] sec_count_o,  // corrected entries found
    output logic [EventBits-1:0] ded_count_o,  // uncorrectable entries found
    output logic cap_valid_o,
    output logic cap_bank_o,
    output logic [10:0] cap_addr_o  // window index 32b + i
);

  import dtau_pkg::*;

  localparam int unsigned Banks = 2;
  localparam int unsigned Bins = PileupBins;
  localparam int unsigned BinBits = CompNttBits;
  localparam int unsigned DataBits = PileupBits;
  localparam int unsigned CheckBits = $clog2(DataBits + $clog2(DataBits + 1) + 1);
  localparam int unsigned CodeBits = DataBits + CheckBits + 1;
  localparam int unsigned EntryBits = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned IndexBits = 5;  // entry field of the window index
  localparam logic [CodeBits-1:0] DefaultCode = '0;  // codeword of pile-up 0

  // STORAGE
  // Written only by the init pass, scrub write-backs and window writes, so a
  // testbench may flip bits in it between clock edges.
  logic [  Banks-1:0][Bins-1:0][Entries-1:0][CodeBits-1:0] code_q;

  // INIT PASS
  logic                                                    init_active_q;
  logic                                                    init_done_q;
  logic [BinBits-1:0]                                      init_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
      init_bin_q    <= '0;
    end else if (init_active_q) begin
      init_bin_q <= init_bin_q + 1'b1;
      if (init_bin_q == BinBits'(Bins - 1)) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // WINDOW ACCESS
  // The window waits while a scrub pair is open in its bank.
  logic                 win_issue;
  logic                 win_bank;
  logic                 win_write;
  logic [  BinBits-1:0] win_bin;
  logic [EntryBits-1:0] win_entry;
  logic [ CodeBits-1:0] win_code;
  logic [ CodeBits-1:0] win_read_code_q;
  logic [    Banks-1:0] scrub_check_q;

  assign win_bin   = win_req_i.addr[IndexBits+:BinBits];
  assign win_entry = win_req_i.addr[EntryBits-1:0];
  assign win_write = win_issue && win_req_i.write;

  // SCRUB PAIRS
  // A pair reads one entry into a register and, one cycle later, writes back
  // the corrected word. It never starts beside a window access to its bank,
  // and a window access waits while the pair is open.
  logic [Banks-1:0]                scrub_start;
  logic [Banks-1:0][  BinBits-1:0] scrub_bin_q;
  logic [Banks-1:0][EntryBits-1:0] scrub_entry_q;
  logic [Banks-1:0][ CodeBits-1:0] scrub_code_q;
  logic [Banks-1:0][ CodeBits-1:0] scrub_fixed;
  logic [Banks-1:0]                scrub_sec;
  logic [Banks-1:0]                scrub_ded;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      scrub_start[bank] = init_done_q && !scrub_check_q[bank] &&
          !(win_issue && win_bank == 1'(bank));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_check_q <= '0;
      scrub_bin_q   <= '0;
      scrub_entry_q <= '0;
    end else begin
      scrub_check_q <= scrub_start;
      for (int bank = 0; bank < Banks; bank++) begin
        if (scrub_check_q[bank]) begin
          if (32'(scrub_entry_q[bank]) == Entries - 1) begin
            scrub_entry_q[bank] <= '0;
            scrub_bin_q[bank]   <= scrub_bin_q[bank] + 1'b1;
          end else begin
            scrub_entry_q[bank] <= scrub_entry_q[bank] + 1'b1;
          end
        end
      end
    end
  end

  // An entry past the table, which reset never leaves in the counter, reads
  // the codeword of pile-up 0 instead of x, so it gives no event.
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      if (scrub_start[bank]) begin
        scrub_code_q[bank] <= 32'(scrub_entry_q[bank]) < Entries ?
            code_q[bank][scrub_bin_q[bank]][scrub_entry_q[bank]] : DefaultCode;
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_scrub_dec
    // The data output is not needed, the pair writes back the whole codeword.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DataBits-1:0] scrub_data;
    /* verilator lint_on UNUSEDSIGNAL */

    dtau_secded_dec #(
        .Cfg     (Cfg),
        .DataBits(DataBits)
    ) u_dec (
        .code_i(scrub_code_q[bank]),
        .code_o(scrub_fixed[bank]),
        .data_o(scrub_data),
        .sec_o (scrub_sec[bank]),
        .ded_o (scrub_ded[bank])
    );
  end

  // STORAGE WRITES
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int bin = 0; bin < Bins; bin++) begin
        for (int entry = 0; entry < Entries; entry++) begin
          if (init_active_q && init_bin_q == BinBits'(bin)) begin
            code_q[bank][bin][entry] <= DefaultCode;
          end else if (win_write && win_bank == 1'(bank) && win_bin == BinBits'(bin) &&
                       win_entry == EntryBits'(entry)) begin
            code_q[bank][bin][entry] <= win_code;
          end else if (scrub_check_q[bank] && scrub_sec[bank] &&
                       scrub_bin_q[bank] == BinBits'(bin) &&
                       scrub_entry_q[bank] == EntryBits'(entry)) begin
            code_q[bank][bin][entry] <= scrub_fixed[bank];
          end
        end
      end
    end
  end

  // LOOKUP
  // The whole nTT bin is read at once, each entry with its own decoder.
  logic                             read_valid_q;
  logic                             read_bank_q;
  logic [BinBits-1:0]               read_bin_q;
  logic [Entries-1:0][CodeBits-1:0] read_code_q;
  logic [Entries-1:0][DataBits-1:0] read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      read_bank_q <= lookup_bank_i;
      read_bin_q  <= lookup_bin_i;
      read_code_q <= code_q[lookup_bank_i][lookup_bin_i];
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_read_dec
    // The corrected codeword is only needed by the scrubber.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CodeBits-1:0] read_fixed;
    /* verilator lint_on UNUSEDSIGNAL */

    dtau_secded_dec #(
        .Cfg     (Cfg),
        .DataBits(DataBits)
    ) u_dec (
        .code_i(read_code_q[entry]),
        .code_o(read_fixed),
        .data_o(read_data[entry]),
        .sec_o (lookup_sec_o[entry]),
        .ded_o (lookup_ded_o[entry])
    );

    assign lookup_data_o[entry] = lookup_ded_o[entry] ? '0 : read_data[entry];
  end

  assign lookup_valid_o = read_valid_q;

  // ERROR EVENTS AND CAPTURE
  // Every entry with an error counts once. The capture takes the first
  // uncorrectable entry of the cycle, the lookup ahead of the scrubber.
  logic [EventBits-1:0] sec_count_d;
  logic [EventBits-1:0] ded_count_d;
  logic                 cap_valid_d;
  logic                 cap_bank_d;
  logic [         10:0] cap_addr_d;

  always_comb begin
    sec_count_d = '0;
    ded_count_d = '0;
    cap_valid_d = 1'b0;
    cap_bank_d  = 1'b0;
    cap_addr_d  = '0;

    for (int entry = 0; entry < Entries; entry++) begin
      if (read_valid_q && lookup_sec_o[entry]) sec_count_d += 1'b1;
      if (read_valid_q && lookup_ded_o[entry]) begin
        ded_count_d += 1'b1;
        if (!cap_valid_d) begin
          cap_valid_d = 1'b1;
          cap_bank_d  = read_bank_q;
          cap_addr_d  = 11'({read_bin_q, IndexBits'(entry)});
        end
      end
    end

    for (int bank = 0; bank < Banks; bank++) begin
      if (scrub_check_q[bank] && scrub_sec[bank]) sec_count_d += 1'b1;
      if (scrub_check_q[bank] && scrub_ded[bank]) begin
        ded_count_d += 1'b1;
        if (!cap_valid_d) begin
          cap_valid_d = 1'b1;
          cap_bank_d  = 1'(bank);
          cap_addr_d  = 11'({scrub_bin_q[bank], IndexBits'(scrub_entry_q[bank])});
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_count_o <= '0;
      ded_count_o <= '0;
      cap_valid_o <= 1'b0;
    end else begin
      sec_count_o <= sec_count_d;
      ded_count_o <= ded_count_d;
      cap_valid_o <= cap_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cap_bank_o <= cap_bank_d;
    cap_addr_o <= cap_addr_d;
  end

  // REGISTER WINDOW
  // A read returns the corrected entry, or an error with data 0 when the
  // entry is uncorrectable.
  logic [DataBits-1:0] win_read_data;
  logic                win_read_ded;

  // Only the flags and data of the read matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CodeBits-1:0] win_read_fixed;
  logic                win_read_sec;
  /* verilator lint_on UNUSEDSIGNAL */

  // The window issues no entry past the table, but such an entry reads the
  // codeword of pile-up 0, so the read is defined for any address.
  always_ff @(posedge clk_i) begin
    if (win_issue && !win_req_i.write) begin
      win_read_code_q <= 32'(win_entry) < Entries ? code_q[win_bank][win_bin][win_entry] :
          DefaultCode;
    end
  end

  dtau_secded_dec #(
      .Cfg     (Cfg),
      .DataBits(DataBits)
  ) u_win_dec (
      .code_i(win_read_code_q),
      .code_o(win_read_fixed),
      .data_o(win_read_data),
      .sec_o (win_read_sec),
      .ded_o (win_read_ded)
  );

  // The read word is taken from its bank at the issue, so both bank inputs
  // carry it.
  dtau_lut_window #(
      .Cfg      (Cfg),
      .win_req_t(win_req_t),
      .win_rsp_t(win_rsp_t),
      .Width    (DataBits),
      .Words    (Entries),
      .Groups   (Bins),
      .IndexBits(IndexBits),
      .WaitMax  (4)
  ) u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_q),
      .active_bank_i(active_bank_i),
      .bank_busy_i  (scrub_check_q),
      .win_req_i    (win_req_i),
      .win_rsp_o    (win_rsp_o),
      .issue_o      (win_issue),
      .bank_o       (win_bank),
      .code_o       (win_code),
      .read_data_i  ({Banks{win_read_data}}),
      .read_ded_i   ({Banks{win_read_ded}})
  );

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else $error("dtau_pileup_lut: init done fell");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> init_done_q)
  else $error("dtau_pileup_lut: lookup before init done");

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_check_q[bank] |-> !$isunknown(
        scrub_code_q[bank]
    ))
    else $error("dtau_pileup_lut: scrub read an unknown word in bank %0d", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(scrub_entry_q[bank]) < Entries)
    else $error("dtau_pileup_lut: scrub entry past the table in bank %0d", bank);
  end

  if (Entries > (1 << IndexBits)) begin : gen_size_check
    $error("dtau_pileup_lut: more entries than the window index holds");
  end

endmodule

// Two-bank SECDED-protected LUT with a replica per lookup port, scrubber and register window.
module dtau_lut #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 10,
    parameter int unsigned Ports = 1,
    parameter logic [Width-1:0] Default = '0,
    localparam int unsigned AddrBits = $clog2(Words),
    localparam int unsigned ReplicaBits = (Ports > 1) ? $clog2(Ports) : 1,
    localparam int unsigned EventBits = $clog2(3 * Ports + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_bank_i,
    input logic [Ports-1:0] lookup_valid_i,
    input logic [Ports-1:0] lookup_bank_i,
    input logic [Ports-1:0][AddrBits-1:0] lookup_addr_i,
    input logic [Ports-1:0] lookup_cand_i,  // errors of this lookup count
    input logic [1:0] lookup_next_i,  // banks looked up next cycle
    output logic [Ports-1:0] lookup_valid_o,  // two cycles after the request
    output logic [Ports-1:0][Width-1:0] lookup_data_o,
    output logic [Ports-1:0] lookup_sec_o,
    output logic [Ports-1:0] lookup_ded_o,
    input win_req_t win_req_i,
    output win_rsp_t win_rsp_o,
    output logic init_done_o,
    output logic [EventBits-1:0] sec_count_o,  // corrected words found
    output logic [EventBits-1:0] ded_count_o,  // uncorrectable words found
    output logic cap_valid_o,
    output logic cap_bank_o,
    output logic [ReplicaBits-1:0] cap_replica_o,
    output logic [AddrBits-1:0] cap_addr_o
);

  localparam int unsigned CheckBits = $clog2(Width + $clog2(Width + 1) + 1);
  localparam int unsigned CodeBits = Width + CheckBits + 1;
  localparam int unsigned Banks = 2;
  localparam int unsigned WinAddrBits = $bits(win_req_i.addr);

  // DEFAULT CODEWORD
  logic [CodeBits-1:0] default_code;

  dtau_secded_enc #(
      .Cfg     (Cfg),
      .DataBits(Width)
  ) u_default_enc (
      .data_i(Default),
      .code_o(default_code)
  );

  // INIT PASS
  logic                init_active_q;
  logic                init_done_q;
  logic [AddrBits-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
      init_addr_q   <= '0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == Words - 1) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // BANK USE BY LOOKUPS
  logic [Banks-1:0] bank_busy;

  always_comb begin
    bank_busy = '0;
    for (int port = 0; port < Ports; port++) begin
      if (lookup_valid_i[port]) bank_busy[lookup_bank_i[port]] = 1'b1;
    end
  end

  // WINDOW ACCESS
  // The window waits for a bank with no lookup and no open scrub pair.
  logic                              win_issue;
  logic                              win_bank;
  logic [   Banks-1:0]               scrub_check_q;
  logic [CodeBits-1:0]               win_code;

  // SCRUB SCHEDULE
  // A pair is a read and, one cycle later, the write-back of the corrected
  // word. It starts only when the bank has no lookup in either cycle, which
  // the lookahead guarantees, and never beside a window access to its bank.
  logic [   Banks-1:0]               scrub_start;
  logic [   Banks-1:0][AddrBits-1:0] scrub_addr_q;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      scrub_start[bank] = init_done_q && !bank_busy[bank] && !lookup_next_i[bank] &&
          !scrub_check_q[bank] && !(win_issue && win_bank == 1'(bank));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_check_q <= '0;
      scrub_addr_q  <= '0;
    end else begin
      scrub_check_q <= scrub_start;
      for (int bank = 0; bank < Banks; bank++) begin
        if (scrub_check_q[bank]) begin
          scrub_addr_q[bank] <= (32'(scrub_addr_q[bank]) == Words - 1) ? '0 :
              scrub_addr_q[bank] + 1'b1;
        end
      end
    end
  end

  // REPLICAS AND DECODERS
  logic [Banks-1:0][Ports-1:0][CodeBits-1:0] ram_rdata;
  logic [Banks-1:0][Ports-1:0][CodeBits-1:0] fixed_code;
  logic [Banks-1:0][Ports-1:0][   Width-1:0] fixed_data;
  logic [Banks-1:0][Ports-1:0]               word_sec;
  logic [Banks-1:0][Ports-1:0]               word_ded;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    for (genvar replica = 0; replica < Ports; replica++) begin : gen_replica
      logic                ram_req;
      logic                ram_we;
      logic [AddrBits-1:0] ram_addr;
      logic [CodeBits-1:0] ram_wdata;

      // Port priority: init, lookup, scrub write-back, window, scrub read.
      always_comb begin
        ram_req   = 1'b0;
        ram_we    = 1'b0;
        ram_addr  = scrub_addr_q[bank];
        ram_wdata = fixed_code[bank][replica];
        if (init_active_q) begin
          ram_req   = 1'b1;
          ram_we    = 1'b1;
          ram_addr  = init_addr_q;
          ram_wdata = default_code;
        end else if (lookup_valid_i[replica] && lookup_bank_i[replica] == 1'(bank)) begin
          ram_req  = 1'b1;
          ram_addr = lookup_addr_i[replica];
        end else if (scrub_check_q[bank]) begin
          ram_req = word_sec[bank][replica];
          ram_we  = 1'b1;
        end else if (win_issue && win_bank == 1'(bank)) begin
          ram_req   = win_req_i.write || (replica == 0);
          ram_we    = win_req_i.write;
          ram_addr  = win_req_i.addr[AddrBits-1:0];
          ram_wdata = win_code;
        end else if (scrub_start[bank]) begin
          ram_req = 1'b1;
        end
      end

      dtau_ram_1p #(
          .Words(Words),
          .Width(CodeBits)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (ram_req),
          .we_i   (ram_we),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(ram_rdata[bank][replica])
      );

      dtau_secded_dec #(
          .Cfg     (Cfg),
          .DataBits(Width)
      ) u_dec (
          .code_i(ram_rdata[bank][replica]),
          .code_o(fixed_code[bank][replica]),
          .data_o(fixed_data[bank][replica]),
          .sec_o (word_sec[bank][replica]),
          .ded_o (word_ded[bank][replica])
      );
    end
  end

  // LOOKUP PIPELINE
  // Stage 1 is the RAM output and its decoder, stage 2 the registered result.
  logic [Ports-1:0]               read_valid_q;
  logic [Ports-1:0]               read_init_q;
  logic [Ports-1:0]               read_bank_q;
  logic [Ports-1:0]               read_cand_q;
  logic [Ports-1:0][AddrBits-1:0] read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= '0;
      read_init_q    <= '0;
      lookup_valid_o <= '0;
    end else begin
      read_valid_q   <= lookup_valid_i;
      read_init_q    <= {Ports{init_active_q}};
      lookup_valid_o <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_bank_q <= lookup_bank_i;
    read_cand_q <= lookup_cand_i;
    read_addr_q <= lookup_addr_i;
  end

  // An uncorrectable word and a lookup during init both give the default.
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < Ports; port++) begin
      if (read_valid_q[port]) begin
        lookup_sec_o[port] <= !read_init_q[port] && word_sec[read_bank_q[port]][port];
        lookup_ded_o[port] <= !read_init_q[port] && word_ded[read_bank_q[port]][port];
        lookup_data_o[port] <= (read_init_q[port] || word_ded[read_bank_q[port]][port]) ?
            Default : fixed_data[read_bank_q[port]][port];
      end
    end
  end

  // ERROR EVENTS AND CAPTURE
  // Lookups of candidates and scrub reads count. The capture takes the first
  // uncorrectable word of the cycle, lookups ahead of the scrubber.
  logic [  EventBits-1:0] sec_count_d;
  logic [  EventBits-1:0] ded_count_d;
  logic                   cap_valid_d;
  logic                   cap_bank_d;
  logic [ReplicaBits-1:0] cap_replica_d;
  logic [   AddrBits-1:0] cap_addr_d;

  always_comb begin
    sec_count_d   = '0;
    ded_count_d   = '0;
    cap_valid_d   = 1'b0;
    cap_bank_d    = 1'b0;
    cap_replica_d = '0;
    cap_addr_d    = '0;

    for (int port = 0; port < Ports; port++) begin
      if (read_valid_q[port] && read_cand_q[port] && !read_init_q[port]) begin
        if (word_sec[read_bank_q[port]][port]) sec_count_d += 1'b1;
        if (word_ded[read_bank_q[port]][port]) begin
          ded_count_d += 1'b1;
          if (!cap_valid_d) begin
            cap_valid_d   = 1'b1;
            cap_bank_d    = read_bank_q[port];
            cap_replica_d = ReplicaBits'(port);
            cap_addr_d    = read_addr_q[port];
          end
        end
      end
    end

    for (int bank = 0; bank < Banks; bank++) begin
      for (int replica = 0; replica < Ports; replica++) begin
        if (scrub_check_q[bank]) begin
          if (word_sec[bank][replica]) sec_count_d += 1'b1;
          if (word_ded[bank][replica]) begin
            ded_count_d += 1'b1;
            if (!cap_valid_d) begin
              cap_valid_d   = 1'b1;
              cap_bank_d    = 1'(bank);
              cap_replica_d = ReplicaBits'(replica);
              cap_addr_d    = scrub_addr_q[bank];
            end
          end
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
    cap_bank_o    <= cap_bank_d;
    cap_replica_o <= cap_replica_d;
    cap_addr_o    <= cap_addr_d;
  end

  // REGISTER WINDOW
  // A read returns the corrected word of replica 0.
  logic [Banks-1:0][Width-1:0] win_read_data;
  logic [Banks-1:0]            win_read_ded;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      win_read_data[bank] = fixed_data[bank][0];
      win_read_ded[bank]  = word_ded[bank][0];
    end
  end

  dtau_lut_window #(
      .Cfg      (Cfg),
      .win_req_t(win_req_t),
      .win_rsp_t(win_rsp_t),
      .Width    (Width),
      .Words    (Words),
      .Groups   (1),
      .IndexBits(AddrBits),
      .WaitMax  (15)
  ) u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_q),
      .active_bank_i(active_bank_i),
      .bank_busy_i  (bank_busy | scrub_check_q),
      .win_req_i    (win_req_i),
      .win_rsp_o    (win_rsp_o),
      .issue_o      (win_issue),
      .bank_o       (win_bank),
      .code_o       (win_code),
      .read_data_i  (win_read_data),
      .read_ded_i   (win_read_ded)
  );

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else $error("dtau_lut: init done fell");

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !lookup_next_i[bank] |=> !bank_busy[bank])
    else $error("dtau_lut: lookup in bank %0d without lookahead", bank);

    assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_check_q[bank] |-> !bank_busy[bank])
    else $error("dtau_lut: lookup met a scrub write-back in bank %0d", bank);
  end

  if (WinAddrBits < AddrBits) begin : gen_addr_check
    $error("dtau_lut: window address narrower than the LUT");
  end

endmodule

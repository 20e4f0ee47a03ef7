// Jet sort, calibration and output frames on links 4 and 5.
module dtau_jet_path #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    localparam int unsigned JetSlots = dtau_pkg::jet_slots(Cfg),
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 active_bank_i,
    input  logic                                                 row_valid_i,
    input  logic                            [         2:0]       row_index_i,
    input  dtau_pkg::dtau_jet_t             [JetSlots-1:0]       jets_i,
    input  dtau_pkg::dtau_xing_t                                 xing_i,
    input  win_req_t                                             win_req_i,
    output win_rsp_t                                             win_rsp_o,
    output dtau_pkg::dtau_link_t                                 tx_next_o      [2],
    output dtau_cand_pkg::dtau_lut_report_t                      lut_report_o,
    output dtau_pkg::dtau_drop_t                                 drop_o,
    output logic                                                 jet_valid_o,
    output logic                            [PairBits-1:0]       jet_index_o,
    output logic                            [         1:0][31:0] jet_word_o,
    output logic                                                 frame_start_o,
    output dtau_pkg::dtau_xing_t                                 frame_xing_o,
    output logic                            [         4:0]       sort_overflow_o,
    output dtau_cand_pkg::dtau_lut_events_t                      jet_events_o
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned NumOut = Cfg.NumOut;
  localparam int unsigned LutAddrBits = jet_addr_bits(Cfg);
  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned ProductBits = JetEtBits + CalFactorBits;
  localparam int unsigned EventBits = $clog2(3 * 2 + 1);
  localparam int unsigned PickToResult = 3;  // pair picked to its LUT words
  localparam int unsigned RowToWord0 = OutputOffset - JetRowOut;

  // JET COUNT
  // The sorter checks its list against the seed count of the crossing it
  // is given, so the jet count takes that place and the pre-sort is 0.
  logic       [JetCountBits-1:0] count_q;
  logic       [JetCountBits-1:0] count;
  dtau_xing_t                    sort_xing;

  always_comb begin
    count = (row_index_i == '0) ? '0 : count_q;
    for (int slot = 0; slot < JetSlots; slot++) begin
      count = count + JetCountBits'(jets_i[slot].valid);
    end

    sort_xing                  = xing_i;
    sort_xing.seeds            = count;
    sort_xing.presort_overflow = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (row_valid_i) begin
      count_q <= count;
    end
  end

  // SORT
  logic                    sorted_valid;
  dtau_jet_t  [NumOut-1:0] sorted;
  logic       [       4:0] sort_overflow;
  dtau_xing_t              sorted_xing;
  // Jets carry no flags of their own beside the crossing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    sorted_side;
  /* verilator lint_on UNUSEDSIGNAL */

  dtau_sorter #(
      .Cfg     (Cfg),
      .cand_t  (dtau_jet_t),
      .side_t  (logic),
      .RowSlots(JetSlots)
  ) u_sorter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_valid_i    (row_valid_i),
      .row_index_i    (row_index_i),
      .cand_i         (jets_i),
      .xing_i         (sort_xing),
      .side_i         (1'b0),
      .sorted_valid_o (sorted_valid),
      .sorted_o       (sorted),
      .sort_overflow_o(sort_overflow),
      .xing_o         (sorted_xing),
      .side_o         (sorted_side)
  );

  assign drop_o = '{valid: sorted_valid, presort: '0, sort: sort_overflow};

  // PAIR LOOKUPS
  logic      [         1:0]                  lookup_valid;
  logic      [         1:0]                  lookup_bank;
  logic      [         1:0][LutAddrBits-1:0] lookup_addr;
  logic      [         1:0]                  lookup_cand;
  logic      [         1:0]                  lookup_next;
  logic      [         1:0]                  result_valid;
  logic      [         1:0][JetWordBits-1:0] lookup_data;
  logic      [         1:0]                  lookup_sec;
  logic      [         1:0]                  lookup_ded;
  dtau_jet_t [         1:0]                  pick;
  logic      [         1:0][JetCompBits-1:0] pick_comp;
  logic      [         1:0][LutAddrBits-1:0] pick_addr;
  // The position fields and the |ieta| bin go no further than the address.
  /* verilator lint_off UNUSEDSIGNAL */
  dtau_jet_t [         1:0]                  result_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [         1:0][JetWordBits-1:0] result_data;
  logic      [         1:0][           31:0] result_bits;
  logic                                      cand_valid;
  logic      [PairBits-1:0]                  cand_index;
  logic      [         1:0][           31:0] cand_word;
  logic                                      jet_sec;
  logic                                      jet_ded;

  dtau_pair_lookup #(
      .Cfg       (Cfg),
      .cand_t    (dtau_jet_t),
      .addr_t    (logic [LutAddrBits-1:0]),
      .data_t    (logic [JetWordBits-1:0]),
      .Luts      (1),
      .PassBits  ('0),
      .LutFlagBit(JetQLutBit),
      .WordEt    (1'b0),
      .EtaLsb    (JetWordEtaLsb),
      .PhiLsb    (JetWordPhiLsb)
  ) u_jet_pairs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sorted_valid_i(sorted_valid),
      .sorted_i      (sorted),
      .xing_i        (sorted_xing),
      .lookup_addr_o (lookup_addr),
      .lookup_valid_o(lookup_valid),
      .lookup_bank_o (lookup_bank),
      .lookup_cand_o (lookup_cand),
      .lookup_next_o (lookup_next),
      .lookup_data_i (lookup_data),
      .lookup_sec_i  (lookup_sec),
      .lookup_ded_i  (lookup_ded),
      .pick_o        (pick),
      .pick_addr_i   (pick_addr),
      .result_pair_o (result_pair),
      .result_data_o (result_data),
      .result_bits_i (result_bits),
      .sec_o         (jet_sec),
      .ded_o         (jet_ded),
      .cand_valid_o  (cand_valid),
      .cand_index_o  (cand_index),
      .cand_word_o   (cand_word)
  );

  // The high compressed bits pick the word and the low bit its factor. The
  // jet finder compresses the raw ET, so no compare follows the pair select.
  always_comb begin
    for (int link = 0; link < 2; link++) begin
      pick_comp[link] = pick[link].comp;
      pick_addr[link] = {
        pick[link].ieta_bin[Cfg.IetaBinBits-1:0], pick_comp[link][JetCompBits-1:1]
      };
      result_bits[link] = '0;
      result_bits[link][JetQWindowBit] = result_pair[link].q_window;
    end
  end

  // JET LUT
  logic                   lut_init_done;
  logic [  EventBits-1:0] lut_sec_count;
  logic [  EventBits-1:0] lut_ded_count;
  logic                   lut_cap_valid;
  logic                   lut_cap_bank;
  logic                   lut_cap_replica;
  logic [LutAddrBits-1:0] lut_cap_addr;

  dtau_lut #(
      .Cfg      (Cfg),
      .win_req_t(win_req_t),
      .win_rsp_t(win_rsp_t),
      .Words    (1 << LutAddrBits),
      .Width    (JetWordBits),
      .Ports    (2),
      .Default  (JetLutDefault)
  ) u_jet_lut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_bank_i (active_bank_i),
      .lookup_valid_i(lookup_valid),
      .lookup_bank_i (lookup_bank),
      .lookup_addr_i (lookup_addr),
      .lookup_cand_i (lookup_cand),
      .lookup_next_i (lookup_next),
      .lookup_valid_o(result_valid),
      .lookup_data_o (lookup_data),
      .lookup_sec_o  (lookup_sec),
      .lookup_ded_o  (lookup_ded),
      .win_req_i     (win_req_i),
      .win_rsp_o     (win_rsp_o),
      .init_done_o   (lut_init_done),
      .sec_count_o   (lut_sec_count),
      .ded_count_o   (lut_ded_count),
      .cap_valid_o   (lut_cap_valid),
      .cap_bank_o    (lut_cap_bank),
      .cap_replica_o (lut_cap_replica),
      .cap_addr_o    (lut_cap_addr)
  );

  always_comb begin
    lut_report_o             = '0;
    lut_report_o.init_done   = lut_init_done;
    lut_report_o.sec_count   = 8'(lut_sec_count);
    lut_report_o.ded_count   = 8'(lut_ded_count);
    lut_report_o.cap_valid   = lut_cap_valid;
    lut_report_o.cap_bank    = lut_cap_bank;
    lut_report_o.cap_replica = 2'(lut_cap_replica);
    lut_report_o.cap_addr    = 11'(lut_cap_addr);
  end

  // FACTOR AND PRODUCT
  // The product is formed in two halves of five factor bits, added in the
  // next cycle, because a whole 16 x 10 multiply behind the LUT word did not
  // fit the cycle. A crossing without LUT ready takes factor 1.0 there,
  // and an uncorrectable word already reads as the default.
  localparam int unsigned HalfBits = CalFactorBits / 2;
  localparam int unsigned PartBits = JetEtBits + HalfBits;

  logic [PickToResult-1:0][         1:0] odd_q;
  logic [PickToResult-1:0]               ready_q;
  logic [             1:0][PartBits-1:0] low_q;
  logic [             1:0][PartBits-1:0] high_q;
  logic [             1:0][JetEtBits-1:0] raw_q;
  logic                                  ready_product_q;

  always_ff @(posedge clk_i) begin
    odd_q   <= {odd_q[PickToResult-2:0], {pick_comp[1][0], pick_comp[0][0]}};
    ready_q <= {ready_q[PickToResult-2:0], sorted_xing.tag.lut_ready};
  end

  always_ff @(posedge clk_i) begin
    for (int link = 0; link < 2; link++) begin
      logic [CalFactorBits-1:0] factor;
      factor = odd_q[PickToResult-1][link] ? result_data[link][JetWordBits-1-:CalFactorBits] :
          result_data[link][CalFactorBits-1:0];
      low_q[link]  <= PartBits'(result_pair[link].et) * PartBits'(factor[HalfBits-1:0]);
      high_q[link] <= PartBits'(result_pair[link].et) * PartBits'(factor[CalFactorBits-1:HalfBits]);
      raw_q[link]  <= result_pair[link].et;
    end
    ready_product_q <= ready_q[PickToResult-1];
  end

  // JET WORDS
  // The product is scaled and saturated in the cycle the pair schedule
  // gives the rest of the word, and the framer registers the sum.
  logic [1:0][31:0] jet_word;

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      // The fraction bits of the product are dropped by design.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [ProductBits-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [ProductBits-CalFracBits-1:0] scaled;
      logic [JetCalEtBits-1:0] cal_et;
      product = ProductBits'(low_q[link]) + (ProductBits'(high_q[link]) << HalfBits);
      scaled  = product[ProductBits-1:CalFracBits];
      if (!ready_product_q) scaled = (ProductBits - CalFracBits)'(raw_q[link]);
      cal_et = (|scaled[$high(scaled):JetCalEtBits]) ? '1 : scaled[JetCalEtBits-1:0];
      jet_word[link] = cand_word[link];
      if (cand_word[link][CandValidBit]) jet_word[link][JetWordEtLsb+:JetCalEtBits] = cal_et;
    end
  end

  // OUTPUT FRAMES
  dtau_lut_events_t start_events;
  dtau_lut_events_t late_events;
  logic             frame_start;

  // The jet LUT events take the calibration places of the summary on link 5.
  always_comb begin
    start_events        = '0;
    start_events.pu_sec = sorted_xing.pu_sec;
    start_events.pu_ded = sorted_xing.pu_ded;
    late_events         = '0;
    late_events.cal_sec = jet_sec;
    late_events.cal_ded = jet_ded;
  end

  dtau_out_frames #(
      .Cfg    (Cfg),
      .Framers(1),
      .Kinds  (KindJet)
  ) u_frames (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sorted_valid_i (sorted_valid),
      .xing_i         (sorted_xing),
      .sort_overflow_i(sort_overflow),
      .start_events_i (start_events),
      .late_events_i  (late_events),
      .cand_valid_i   (cand_valid),
      .cand_index_i   (cand_index),
      .cand_word_i    (jet_word),
      .frame_start_o  (frame_start),
      .tx_next_o      (tx_next_o)
  );

  // JET WORDS TO THE ENERGY SUMS
  assign jet_valid_o     = cand_valid;
  assign jet_index_o     = cand_index;
  assign jet_word_o      = jet_word;
  assign frame_start_o   = frame_start;
  assign frame_xing_o    = sorted_xing;
  assign sort_overflow_o = sort_overflow;
  assign jet_events_o    = late_events;

  // ASSERTIONS
  // Lint takes the reset in the disable clauses for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_valid_i && row_index_i == '0 |-> ##(RowToWord0 - 1)
                   tx_next_o[0].sof && tx_next_o[1].sof)
  else $error("dtau_jet_path: word 0 not formed a cycle before its pin cycle");

  logic [NumOut-1:0] sent;

  always_comb begin
    for (int rank = 0; rank < NumOut; rank++) begin
      sent[rank] = sorted[rank].valid;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sorted_valid |-> 32'(sorted_xing.seeds) ==
                   32'($countones(
      sent
  )) + 32'(sort_overflow))
  else $error("dtau_jet_path: jet count differs from jets sent and sort overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_valid_i && 32'(row_index_i) == CoreRows - 1 |-> 32'(count) <= jet_max(
      Cfg
  ))
  else $error("dtau_jet_path: more jets than the window allows");

  for (genvar slot = 0; slot < JetSlots; slot++) begin : gen_comp_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     row_valid_i && jets_i[slot].valid |->
                     jets_i[slot].comp == compress_jet_et(jets_i[slot].et))
    else $error("dtau_jet_path: compressed ET of slot %0d differs from its raw ET", slot);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) |result_valid |=> cand_valid)
  else $error("dtau_jet_path: jet lookup out of its slot");
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Output frame of the energy sums link with header, sums, summary and CRC-32.
module dtau_sums_framer #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic frame_start_i,  // word 0 is formed in this cycle
    input dtau_pkg::dtau_xing_t xing_i,  // sampled with frame_start_i, jets count in seeds
    input logic [4:0] sort_overflow_i,  // jet sort overflow, sampled with frame_start_i
    input dtau_cand_pkg::dtau_lut_events_t start_events_i,  // sampled with frame_start_i
    input dtau_cand_pkg::dtau_lut_events_t late_events_i,  // sampled with the summary word
    input dtau_pkg::dtau_tower_sums_t tower_i,  // read while words 2 to 4 are formed
    input dtau_pkg::dtau_jet_sums_t jet_i,  // read while words 5 to 8 are formed
    output dtau_pkg::dtau_link_t tx_next_o  // word of the output register in the next cycle
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned WordIndexBits = $clog2(FrameWords);
  localparam int unsigned SummaryWord = 8;
  localparam int unsigned CrcWord = 9;

  // The isolation places of the summary stay zero on this link.
  localparam dtau_lut_events_t SummaryEvents = '{
      pu_ded: 1'b1,
      pu_sec: 1'b1,
      iso_ded: 1'b0,
      iso_sec: 1'b0,
      cal_ded: 1'b1,
      cal_sec: 1'b1
  };

  // CROSSING INFO AT FRAME START
  logic [MaxLinks-1:0] link_valid;
  logic                link_invalid;
  logic [         5:0] invalid_count;
  logic [WordBits-1:0] header;

  assign header = out_header(xing_i.tag, link_valid, link_invalid, sort_overflow_i != '0, KindSums);

  logic             [WordBits-1:0] summary_q;
  logic             [        31:0] mask_word_q;
  dtau_lut_events_t                start_events_q;

  always_ff @(posedge clk_i) begin
    if (frame_start_i) begin
      summary_q                                <= '0;
      summary_q[6]                             <= xing_i.tag.bank;
      summary_q[12:7]                          <= invalid_count;
      summary_q[SumsJetCountLsb+:JetCountBits] <= xing_i.seeds;
      mask_word_q                              <= link_valid[31:0];
      start_events_q                           <= start_events_i;
    end
  end

  // WORD SEQUENCE
  logic                     forming;
  logic                     last_word;
  logic [WordIndexBits-1:0] word_q;
  logic [   FrameWords-1:0] sel_q;

  dtau_frame_words #(
      .Cfg(Cfg)
  ) u_words (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (frame_start_i),
      .link_valid_i   (xing_i.link_valid),
      .link_valid_o   (link_valid),
      .link_invalid_o (link_invalid),
      .invalid_count_o(invalid_count),
      .forming_o      (forming),
      .last_word_o    (last_word),
      .word_o         (word_q),
      .select_o       (sel_q)
  );

  // WORD CONTENT
  // Signed sums are sign-extended and ET and HT zero-extended to the word.
  // The CRC word never enters the CRC, so its select stays off the CRC path.
  dtau_lut_events_t                                events;
  logic             [FrameWords-1:0][WordBits-1:0] content;
  logic             [  WordBits-1:0]               crc_data;
  logic             [  WordBits-1:0]               word;
  logic             [  WordBits-1:0]               crc_q;
  logic             [  WordBits-1:0]               crc_next;

  assign events = (start_events_q | late_events_i) & SummaryEvents;

  always_comb begin
    content                                           = '0;
    content[0]                                        = header;
    content[1]                                        = mask_word_q;
    content[SumsWordEt]                               = WordBits'(tower_i.et);
    content[SumsWordEx]                               = WordBits'($signed(tower_i.ex));
    content[SumsWordEy]                               = WordBits'($signed(tower_i.ey));
    content[SumsWordHt]                               = WordBits'(jet_i.ht);
    content[SumsWordMhtx]                             = WordBits'($signed(jet_i.mhtx));
    content[SumsWordMhty]                             = WordBits'($signed(jet_i.mhty));
    content[SummaryWord]                              = summary_q | WordBits'(events);
    content[SummaryWord][SumsHtCountLsb+:HtCountBits] = jet_i.ht_count;

    crc_data                                          = '0;
    for (int w = 0; w < CrcWord; w++) begin
      crc_data = crc_data | ({WordBits{sel_q[w]}} & content[w]);
    end
    word = crc_data | ({WordBits{sel_q[CrcWord]}} & ~crc_q);
  end

  dtau_crc32 u_crc (
      .crc_i (crc_q),
      .data_i(crc_data),
      .crc_o (crc_next)
  );

  // NEXT WORD AND CRC
  always_comb begin
    tx_next_o.valid = forming;
    tx_next_o.sof   = forming && sel_q[0];
    tx_next_o.data  = forming ? word : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
    end else if (forming) begin
      crc_q <= last_word ? '1 : crc_next;
    end
  end

  // ASSERTIONS
  initial begin
    assert (SumsWordEt == 2 && SumsWordMhty == 7 && SumsHtCountLsb + HtCountBits <= WordBits)
    else $fatal(1, "sums words do not fit the frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) word_q == '0 |-> crc_q == '1)
  else $error("dtau_sums_framer: CRC not at its seed between frames");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_next_o.sof |-> tx_next_o.valid ##1 (tx_next_o.valid && !tx_next_o.sof) [*9])
  else $error("dtau_sums_framer: frame shorter than ten words");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start_i |-> !$isunknown(
      {xing_i, sort_overflow_i, start_events_i}
  ))
  else $error("dtau_sums_framer: unknown crossing info");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   forming && 32'(word_q) >= SumsWordEt && 32'(word_q) <= SumsWordEy |-> !$isunknown(
      tower_i
  ))
  else $error("dtau_sums_framer: unknown tower sums");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   forming && 32'(word_q) >= SumsWordHt && 32'(word_q) <= SummaryWord |-> !$isunknown(
      jet_i
  ))
  else $error("dtau_sums_framer: unknown jet sums");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   forming && 32'(word_q) == SummaryWord |-> !$isunknown(
      late_events_i
  ))
  else $error("dtau_sums_framer: unknown late events");

endmodule

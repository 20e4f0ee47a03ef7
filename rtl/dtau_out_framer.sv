// Output frames of one link pair with header, candidates, summary and CRC-32.
module dtau_out_framer #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter bit EgFrame = 1'b0,  // e/gamma kind and summary content
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Pairs)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic frame_start_i,  // word 0 is formed in this cycle
    input dtau_pkg::dtau_xing_t xing_i,  // sampled with frame_start_i
    input logic [4:0] sort_overflow_i,  // sampled with frame_start_i
    input dtau_cand_pkg::dtau_lut_events_t start_events_i,  // sampled with frame_start_i
    input dtau_cand_pkg::dtau_lut_events_t late_events_i,  // sampled with the summary word
    input logic cand_valid_i,
    input logic [PairBits-1:0] cand_index_i,
    input logic [1:0][31:0] cand_word_i,
    output dtau_pkg::dtau_link_t link_tx_o[2]
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned WordIndexBits = $clog2(FrameWords);
  localparam int unsigned CandWordFirst = 2;
  localparam int unsigned SummaryWord = 8;
  localparam int unsigned CrcWord = 9;
  localparam logic [MaxLinks-1:0] LinkMask = MaxLinks'((64'd1 << Cfg.NumLinks) - 1);

  // CROSSING INFO AT FRAME START
  logic [MaxLinks-1:0] link_valid;
  logic [         5:0] invalid_count;
  logic [WordBits-1:0] header_base;

  always_comb begin
    link_valid                     = xing_i.link_valid & LinkMask;
    invalid_count                  = 6'(Cfg.NumLinks) - 6'($countones(link_valid));

    header_base                    = '0;
    header_base[HdrBxLsb+:BxBits]  = xing_i.tag.bx;
    header_base[HdrBc0Bit]         = xing_i.tag.bc0;
    header_base[OutHdrMaskLsb+:4]  = link_valid[35:32];
    header_base[OutHdrOverflowBit] = (xing_i.presort_overflow != '0) || (sort_overflow_i != '0);
    header_base[OutHdrBankBit]     = xing_i.tag.bank;
    header_base[OutHdrInitBit]     = xing_i.tag.lut_ready;
    header_base[OutHdrInvalidBit]  = (link_valid != LinkMask);
    header_base[OutHdrKindBit]     = EgFrame;
  end

  // The e/gamma summaries leave out nTT and the unmerged count.
  logic             [WordBits-1:0] summary0_q;
  logic             [WordBits-1:0] summary1_q;
  logic             [        31:0] mask_word_q;
  dtau_lut_events_t                start_events_q;

  always_ff @(posedge clk_i) begin
    if (frame_start_i) begin
      summary0_q        <= '0;
      summary0_q[6:0]   <= xing_i.seeds;
      summary0_q[13:7]  <= xing_i.presort_overflow;
      summary0_q[18:14] <= sort_overflow_i;
      if (!EgFrame) begin
        summary0_q[26:19] <= xing_i.ntt;
        summary0_q[29:27] <= xing_i.ntt_comp;
      end

      summary1_q       <= '0;
      summary1_q[6]    <= xing_i.tag.bank;
      summary1_q[12:7] <= invalid_count;
      if (!EgFrame) summary1_q[19:13] <= xing_i.unmerged;

      mask_word_q    <= link_valid[31:0];
      start_events_q <= start_events_i;
    end
  end

  // CANDIDATE WORDS
  logic [1:0][Pairs-1:0][31:0] cand_q;

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      cand_q[0][cand_index_i] <= cand_word_i[0];
      cand_q[1][cand_index_i] <= cand_word_i[1];
    end
  end

  // WORD SEQUENCE
  logic                     active_q;
  logic [WordIndexBits-1:0] word_q;
  logic                     forming;
  logic [WordIndexBits-1:0] word_index;

  // The index returns to 0 after the CRC word, so a frame start finds it at
  // 0 already and the word select and CRC take it straight from the flop.
  assign forming    = frame_start_i || active_q;
  assign word_index = word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      word_q   <= '0;
    end else if (forming) begin
      active_q <= (32'(word_index) != CrcWord);
      word_q   <= (32'(word_index) == CrcWord) ? '0 : word_index + 1'b1;
    end
  end

  // WORD CONTENT
  dtau_lut_events_t             events;
  logic             [1:0][31:0] word;
  logic             [1:0][31:0] crc_q;
  logic             [1:0][31:0] crc_in;
  logic             [1:0][31:0] crc_next;

  assign events = start_events_q | late_events_i;

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      int unsigned pair;
      pair = 32'(word_index) - CandWordFirst;

      word[link] = '0;
      if (word_index == '0) begin
        word[link]                = header_base;
        word[link][OutHdrLinkBit] = 1'(link);
      end else if (word_index == 1) begin
        word[link] = mask_word_q;
      end else if (32'(word_index) == SummaryWord) begin
        word[link] = (link == 0) ? summary0_q : (summary1_q | 32'(events));
      end else if (32'(word_index) == CrcWord) begin
        word[link] = ~crc_q[link];
      end else if (pair < Pairs) begin
        word[link] = cand_q[link][pair];
      end

      crc_in[link] = (word_index == '0) ? '1 : crc_q[link];
    end
  end

  for (genvar link = 0; link < 2; link++) begin : gen_crc
    dtau_crc32 u_crc (
        .crc_i (crc_in[link]),
        .data_i(word[link]),
        .crc_o (crc_next[link])
    );
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
      for (int link = 0; link < 2; link++) begin
        link_tx_o[link] <= '0;
      end
    end else begin
      for (int link = 0; link < 2; link++) begin
        link_tx_o[link].valid <= forming;
        link_tx_o[link].sof   <= forming && (word_index == '0);
        link_tx_o[link].data  <= forming ? word[link] : '0;
        if (forming && 32'(word_index) != CrcWord) begin
          crc_q[link] <= crc_next[link];
        end
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_start_i |-> !active_q && word_q == '0)
  else $error("dtau_out_framer: frame started inside a frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start_i |-> !$isunknown(
      {xing_i, sort_overflow_i, start_events_i}
  ))
  else $error("dtau_out_framer: unknown crossing info");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_tx_o[0].sof |-> link_tx_o[0].valid ##1 (link_tx_o[0].valid && !link_tx_o[0].sof) [*9])
  else $error("dtau_out_framer: frame shorter than ten words");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cand_valid_i |-> 32'(cand_index_i) < Pairs)
  else $error("dtau_out_framer: candidate index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   forming && 32'(word_index) >= CandWordFirst &&
                   32'(word_index) < CandWordFirst + Pairs |-> !$isunknown(
      word
  ))
  else $error("dtau_out_framer: candidate word not written");

endmodule

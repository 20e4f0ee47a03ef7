// Output frames of one link pair with header, candidates, summary and CRC-32.
module dtau_out_framer #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter dtau_pkg::dtau_out_kind_e Kind = dtau_pkg::KindTau,  // header kind and summaries
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Pairs)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic frame_start_i,  // word 0 is formed in this cycle
    input dtau_pkg::dtau_xing_t xing_i,  // sampled with frame_start_i, jets count in seeds
    input logic [4:0] sort_overflow_i,  // sampled with frame_start_i
    input dtau_cand_pkg::dtau_lut_events_t start_events_i,  // sampled with frame_start_i
    input dtau_cand_pkg::dtau_lut_events_t late_events_i,  // sampled with the summary word
    input logic cand_valid_i,
    input logic [PairBits-1:0] cand_index_i,
    input logic [1:0][31:0] cand_word_i,
    output dtau_pkg::dtau_link_t tx_next_o[2]  // word of the output register in the next cycle
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned WordIndexBits = $clog2(FrameWords);
  localparam int unsigned CandWordFirst = 2;
  localparam int unsigned SummaryWord = 8;
  localparam int unsigned CrcWord = 9;
  localparam int unsigned SelectCopies = 4;  // one per link and half word
  localparam int unsigned CopyBits = 16;

  // CROSSING INFO AT FRAME START
  // Jets have no pre-sort, so their overflow bit is the jet sort overflow alone.
  logic [     MaxLinks-1:0] link_valid;
  logic                     link_invalid;
  logic [              5:0] invalid_count;
  logic [SeedCountBits-1:0] presort;
  logic [     WordBits-1:0] header_base;

  always_comb begin
    presort = (Kind == KindJet) ? '0 : xing_i.presort_overflow;

    header_base = out_header(xing_i.tag, link_valid, link_invalid,
                             (presort != '0) || (sort_overflow_i != '0), Kind);
  end

  // Only the tau summaries carry nTT and the unmerged count.
  logic             [WordBits-1:0] summary0_q;
  logic             [WordBits-1:0] summary1_q;
  logic             [        31:0] mask_word_q;
  dtau_lut_events_t                start_events_q;

  always_ff @(posedge clk_i) begin
    if (frame_start_i) begin
      summary0_q        <= '0;
      summary0_q[6:0]   <= xing_i.seeds;
      summary0_q[13:7]  <= presort;
      summary0_q[18:14] <= sort_overflow_i;
      if (Kind == KindTau) begin
        summary0_q[26:19] <= xing_i.ntt;
        summary0_q[29:27] <= xing_i.ntt_comp;
      end

      summary1_q       <= '0;
      summary1_q[6]    <= xing_i.tag.bank;
      summary1_q[12:7] <= invalid_count;
      if (Kind == KindTau) summary1_q[19:13] <= xing_i.unmerged;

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
  logic                     forming;
  logic                     last_word;
  logic [WordIndexBits-1:0] word_q;
  logic [   FrameWords-1:0] select;
  logic                     sel_header_q;
  logic                     sel_crc_q;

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
      .select_o       (select)
  );

  assign sel_header_q = select[0];
  assign sel_crc_q    = select[CrcWord];

  // CRC DATA SELECT
  // The CRC input reads kept copies of the word select, each feeding sixteen
  // bits, because one select flop drove 34 loads in front of the XOR tree.
  // A copy steps on every formed word as the select does.
  (* keep *) logic [SelectCopies-1:0][FrameWords-1:0] select_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_copy_q <= {SelectCopies{FrameWords'(1)}};
    end else if (forming) begin
      for (int copy = 0; copy < SelectCopies; copy++) begin
        select_copy_q[copy] <= {
          select_copy_q[copy][FrameWords-2:0], select_copy_q[copy][FrameWords-1]
        };
      end
    end
  end

  // WORD CONTENT
  // The CRC word itself never enters the CRC, so the CRC input leaves it out
  // and its select stays off the CRC path.
  dtau_lut_events_t             events;
  logic             [1:0][31:0] crc_data;
  logic             [1:0][31:0] word;
  logic             [1:0][31:0] crc_q;
  logic             [1:0][31:0] crc_next;

  assign events = start_events_q | late_events_i;

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      logic [31:0] header;
      logic [31:0] summary;
      header = header_base;
      header[OutHdrLinkBit] = 1'(link);
      summary = (link == 0) ? summary0_q : (summary1_q | 32'(events));

      for (int half = 0; half < 2; half++) begin
        logic [FrameWords-1:0] sel;
        logic [  CopyBits-1:0] part;
        sel = select_copy_q[2*link+half];
        part = ({CopyBits{sel[0]}} & header[half*CopyBits+:CopyBits])
            | ({CopyBits{sel[1]}} & mask_word_q[half*CopyBits+:CopyBits])
            | ({CopyBits{sel[SummaryWord]}} & summary[half*CopyBits+:CopyBits]);
        for (int pair = 0; pair < Pairs; pair++) begin
          part = part | ({CopyBits{sel[CandWordFirst+pair]}}
              & cand_q[link][pair][half*CopyBits+:CopyBits]);
        end
        crc_data[link][half*CopyBits+:CopyBits] = part;
      end
      word[link] = crc_data[link] | ({32{sel_crc_q}} & ~crc_q[link]);
    end
  end

  for (genvar link = 0; link < 2; link++) begin : gen_crc
    dtau_crc32 u_crc (
        .crc_i (crc_q[link]),
        .data_i(crc_data[link]),
        .crc_o (crc_next[link])
    );
  end

  // NEXT WORD AND CRC
  always_comb begin
    for (int link = 0; link < 2; link++) begin
      tx_next_o[link].valid = forming;
      tx_next_o[link].sof   = forming && sel_header_q;
      tx_next_o[link].data  = forming ? word[link] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
    end else if (forming) begin
      for (int link = 0; link < 2; link++) begin
        crc_q[link] <= last_word ? '1 : crc_next[link];
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_copy_q == {SelectCopies{select}})
  else $error("dtau_out_framer: CRC select copy differs from the word select");

  assert property (@(posedge clk_i) disable iff (!rst_ni) word_q == '0 |-> crc_q == '1)
  else $error("dtau_out_framer: CRC not at its seed between frames");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start_i |-> !$isunknown(
      {xing_i, sort_overflow_i, start_events_i}
  ))
  else $error("dtau_out_framer: unknown crossing info");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_next_o[0].sof |-> tx_next_o[0].valid ##1 (tx_next_o[0].valid && !tx_next_o[0].sof) [*9])
  else $error("dtau_out_framer: frame shorter than ten words");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cand_valid_i |-> 32'(cand_index_i) < Pairs)
  else $error("dtau_out_framer: candidate index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   forming && 32'(word_q) >= CandWordFirst &&
                   32'(word_q) < CandWordFirst + Pairs |-> !$isunknown(
      word
  ))
  else $error("dtau_out_framer: candidate word not written");

endmodule

// Output frame of the di-tau link with header, lane status, best pair and CRC-32.
module dtau_ditau_framer #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic frame_start_i,  // word 0 is formed in this cycle
    input dtau_pkg::dtau_xing_t xing_i,  // sampled with frame_start_i
    input logic [4:0] sort_overflow_i,  // tau sort overflow, sampled with frame_start_i
    input logic [dtau_pkg::NumExchLanes-1:0] lane_valid_i,  // with word 5
    input dtau_pkg::dtau_exch_result_t [dtau_pkg::NumExchLanes-1:0] lane_result_i,  // for word 5
    input logic pair_valid_i,  // with word 6
    input logic [31:0] lead_i,  // read for word 6
    input logic [31:0] sub_i,  // sampled with lead_i
    input logic [dtau_pkg::PairCountBits-1:0] count_i,  // sampled with lead_i
    input logic [dtau_pkg::Dr2Bits-1:0] dr2_i,  // sampled with lead_i
    output dtau_pkg::dtau_link_t tx_next_o  // word of the output register in the next cycle
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned WordIndexBits = $clog2(FrameWords);
  localparam int unsigned CrcWord = 9;

  // CROSSING INFO AT FRAME START
  logic [MaxLinks-1:0] link_valid;
  logic                link_invalid;
  logic [WordBits-1:0] header;
  // The di-tau summary carries no invalid-link count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         5:0] invalid_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    header = out_header(
      xing_i.tag,
      link_valid,
      link_invalid,
      (xing_i.presort_overflow != '0) || (sort_overflow_i != '0),
      KindDitau
    );
  end

  logic [31:0] mask_word_q;

  always_ff @(posedge clk_i) begin
    if (frame_start_i) mask_word_q <= link_valid[31:0];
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

  // LANE STATUS
  logic [WordBits-1:0] status;

  always_comb begin
    status = '0;
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      status[lane*DitauStatusBits+:DitauStatusBits] = DitauStatusBits'({
        lane_result_i[lane].cls, lane_result_i[lane].state, lane_result_i[lane].used
      });
    end
  end

  // PAIR WORDS
  // The lead word enters the CRC as it arrives. The other pair fields are
  // held for the two words after it.
  logic [WordBits-1:0] sub_q;
  logic [WordBits-1:0] summary_q;

  always_ff @(posedge clk_i) begin
    if (forming && sel_q[DitauWordLead]) begin
      sub_q                           <= sub_i;
      summary_q                       <= '0;
      summary_q[PairCountBits-1:0]    <= count_i;
      summary_q[DitauDr2Lsb+:Dr2Bits] <= dr2_i;
    end
  end

  // WORD CONTENT
  // The CRC runs one word behind, on a copy of the word in the output
  // register, so the lead word goes to the output register without the CRC
  // tree behind it. The lead comes from the used-lane choice in the same
  // cycle.
  logic [FrameWords-1:0][WordBits-1:0] content;
  logic [  WordBits-1:0]               word;
  logic [  WordBits-1:0]               crc_q;
  logic [  WordBits-1:0]               crc_next;
  logic [  WordBits-1:0]               sent_q;  // data of the output register

  always_comb begin
    content                   = '0;
    content[0]                = header;
    content[1]                = mask_word_q;
    content[DitauWordStatus]  = status;
    content[DitauWordLead]    = lead_i;
    content[DitauWordSub]     = sub_q;
    content[DitauWordSummary] = summary_q;

    word                      = {WordBits{sel_q[CrcWord]}} & ~crc_next;
    for (int w = 0; w < CrcWord; w++) begin
      word = word | ({WordBits{sel_q[w]}} & content[w]);
    end
  end

  dtau_crc32 u_crc (
      .crc_i (crc_q),
      .data_i(sent_q),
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
      crc_q  <= '1;
      sent_q <= '0;
    end else begin
      sent_q <= tx_next_o.data;
      if (forming && !sel_q[0]) crc_q <= last_word ? '1 : crc_next;
    end
  end

  // ASSERTIONS
  initial begin
    assert (NumExchLanes * DitauStatusBits <= WordBits &&
            DitauDr2Lsb >= PairCountBits && DitauDr2Lsb + Dr2Bits <= WordBits)
    else $fatal(1, "di-tau fields do not fit their words");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) word_q == '0 |-> crc_q == '1)
  else $error("dtau_ditau_framer: CRC not at its seed between frames");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tx_next_o.sof |-> tx_next_o.valid ##1 (tx_next_o.valid && !tx_next_o.sof) [*9])
  else $error("dtau_ditau_framer: frame shorter than ten words");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start_i |-> !$isunknown(
      {xing_i, sort_overflow_i}
  ))
  else $error("dtau_ditau_framer: unknown crossing info");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   forming && 32'(word_q) == DitauWordStatus |-> lane_valid_i == '1 &&
                   !$isunknown(
      lane_result_i
  ))
  else $error("dtau_ditau_framer: lane results not shown for the status word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   forming && 32'(word_q) == DitauWordLead |-> pair_valid_i && !$isunknown(
      {lead_i, sub_i, count_i, dr2_i}
  ))
  else $error("dtau_ditau_framer: best pair not shown for the lead word");

endmodule

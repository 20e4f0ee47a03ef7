// Word sequence and header link validity of a ten-word output frame.
module dtau_frame_words #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned WordIndexBits = $clog2(dtau_pkg::FrameWords)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic frame_start_i,  // word 0 is formed in this cycle
    input logic [dtau_pkg::MaxLinks-1:0] link_valid_i,  // crossing's link validity
    output logic [dtau_pkg::MaxLinks-1:0] link_valid_o,  // the build's links only
    output logic link_invalid_o,  // a link of the build is not valid
    output logic [5:0] invalid_count_o,  // links of the build that are not valid
    output logic forming_o,  // a word is formed in this cycle
    output logic last_word_o,  // the CRC word is formed in this cycle
    output logic [WordIndexBits-1:0] word_o,
    output logic [dtau_pkg::FrameWords-1:0] select_o  // bit w while word w is formed
);

  import dtau_pkg::*;

  localparam int unsigned CrcWord = FrameWords - 1;
  localparam logic [MaxLinks-1:0] LinkMask = MaxLinks'((64'd1 << Cfg.NumLinks) - 1);

  // LINK VALIDITY
  assign link_valid_o = link_valid_i & LinkMask;
  assign link_invalid_o = link_valid_o != LinkMask;
  assign invalid_count_o = 6'(Cfg.NumLinks) - 6'($countones(link_valid_o));

  // WORD INDEX
  // The index returns to 0 after the CRC word, so a frame start finds it
  // ready.
  logic                     active_q;
  logic [WordIndexBits-1:0] word_next;

  assign forming_o   = frame_start_i || active_q;
  assign last_word_o = 32'(word_o) == CrcWord;

  always_comb begin
    word_next = word_o;
    if (forming_o) word_next = last_word_o ? '0 : word_o + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      word_o   <= '0;
    end else if (forming_o) begin
      active_q <= !last_word_o;
      word_o   <= word_next;
    end
  end

  // WORD SELECT
  // The select is kept one-hot in flops loaded from the next index, which
  // keeps the decode off the CRC path of the framers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_o <= FrameWords'(1);
    end else begin
      for (int w = 0; w < FrameWords; w++) begin
        select_o[w] <= 32'(word_next) == w;
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_start_i |-> !active_q && word_o == '0)
  else $error("dtau_frame_words: frame started inside a frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q == (word_o != '0) && 32'(word_o) < FrameWords && select_o == (
      FrameWords'(1) << word_o
  ))
  else $error("dtau_frame_words: word select differs from the word index");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_start_i |-> link_invalid_o == (invalid_count_o != '0))
  else $error("dtau_frame_words: invalid flag differs from the link count");

endmodule

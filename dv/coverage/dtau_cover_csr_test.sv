// Cover points of the link test registers: the holding register of WORDS_HI.
module dtau_cover_csr_test #(
    parameter int unsigned Checkers = 1
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             read_i,
    input logic                        [         1:0]       read_word_i,
    input logic                        [Checkers-1:0]       picked_i,
    input logic                        [Checkers-1:0][15:0] hold_i,
    input dtau_pkg::dtau_prbs_status_t [Checkers-1:0]       status_i
);

  import dtau_pkg::*;

  localparam logic [1:0] WordsLoWord = 2'd2;
  localparam logic [1:0] WordsHiWord = 2'd3;

  logic live_high_set;  // the picked checker has W of 2^32 or more
  logic hold_stale;  // its holding register differs from its live high word

  always_comb begin
    live_high_set = 1'b0;
    hold_stale    = 1'b0;
    for (int unsigned c = 0; c < Checkers; c++) begin
      if (picked_i[c]) begin
        live_high_set = status_i[c].words[PrbsWordCountBits-1:32] != '0;
        hold_stale    = status_i[c].words[PrbsWordCountBits-1:32] != hold_i[c];
      end
    end
  end

  c_words_lo_loads_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_i && read_word_i == WordsLoWord && live_high_set);

  c_words_hi_from_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_i && read_word_i == WordsHiWord && hold_stale);

endmodule

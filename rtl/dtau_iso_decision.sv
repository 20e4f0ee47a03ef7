// Isolation working points of the sorted candidates, two lookups per cycle.
module dtau_iso_decision #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2),
    localparam int unsigned AddrBits = dtau_pkg::iso_addr_bits(Cfg),
    localparam int unsigned DataBits = 2 * dtau_pkg::IsoThrBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sorted_valid_i,  // inputs then hold
    input dtau_cand_pkg::dtau_cand_t [NumOut-1:0] sorted_i,
    input dtau_pkg::dtau_xing_t xing_i,
    output logic [1:0] lookup_valid_o,
    output logic [1:0] lookup_bank_o,
    output logic [1:0][AddrBits-1:0] lookup_addr_o,
    output logic [1:0] lookup_cand_o,
    output logic [1:0] lookup_next_o,  // banks looked up in the next cycle
    input logic [1:0][DataBits-1:0] lookup_data_i,
    input logic [1:0] lookup_sec_i,
    input logic [1:0] lookup_ded_i,
    output logic iso_sec_o,  // final with the last pair
    output logic iso_ded_o,
    output logic cand_valid_o,
    output logic [PairBits-1:0] cand_index_o,  // ranks k and k + Pairs
    output logic [1:0][31:0] cand_word_o
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  typedef struct packed {
    logic [IsoThrBits-1:0] tight;
    logic [IsoThrBits-1:0] loose;
  } iso_thr_t;

  // PAIR SCHEDULE
  dtau_cand_t [1:0]               pick;
  logic       [1:0][AddrBits-1:0] pick_addr;
  // The position fields and the |ieta| bin go no further than the address.
  /* verilator lint_off UNUSEDSIGNAL */
  dtau_cand_t [1:0]               result_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  iso_thr_t   [1:0]               result_data;
  logic       [1:0][        31:0] result_bits;

  dtau_pair_lookup #(
      .Cfg       (Cfg),
      .cand_t    (dtau_cand_t),
      .addr_t    (logic [AddrBits-1:0]),
      .data_t    (iso_thr_t),
      .Luts      (1),
      .PassBits  ((32'd1 << CandTightBit) | (32'd1 << CandLooseBit)),
      .LutFlagBit(CandQLutBit)
  ) u_iso_pairs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sorted_valid_i(sorted_valid_i),
      .sorted_i      (sorted_i),
      .xing_i        (xing_i),
      .lookup_addr_o (lookup_addr_o),
      .lookup_valid_o(lookup_valid_o),
      .lookup_bank_o (lookup_bank_o),
      .lookup_cand_o (lookup_cand_o),
      .lookup_next_o (lookup_next_o),
      .lookup_data_i (lookup_data_i),
      .lookup_sec_i  (lookup_sec_i),
      .lookup_ded_i  (lookup_ded_i),
      .pick_o        (pick),
      .pick_addr_i   (pick_addr),
      .result_pair_o (result_pair),
      .result_data_o (result_data),
      .result_bits_i (result_bits),
      .sec_o         (iso_sec_o),
      .ded_o         (iso_ded_o),
      .cand_valid_o  (cand_valid_o),
      .cand_index_o  (cand_index_o),
      .cand_word_o   (cand_word_o)
  );

  // ADDRESS
  always_comb begin
    for (int link = 0; link < 2; link++) begin
      pick_addr[link] = {
        pick[link].ieta_bin[Cfg.IetaBinBits-1:0], compress_et(pick[link].et), xing_i.ntt_comp
      };
    end
  end

  // COMPARE
  // The pair schedule clears both bits on an uncorrectable word or a
  // crossing without LUT ready, because the default thresholds of 0
  // would pass an isolation sum of 0.
  always_comb begin
    for (int link = 0; link < 2; link++) begin
      result_bits[link] = '0;
      result_bits[link][CandTightBit] = result_pair[link].iso <= IsoBits'(result_data[link].tight);
      result_bits[link][CandLooseBit] = result_pair[link].iso <= IsoBits'(result_data[link].loose);
      result_bits[link][CandQLutBit] = result_pair[link].q_lut;
      result_bits[link][CandQMergedBit] = result_pair[link].q_merged;
      result_bits[link][CandQWindowBit] = result_pair[link].q_window;
      result_bits[link][CandQCoreBit] = result_pair[link].q_core;
    end
  end

endmodule

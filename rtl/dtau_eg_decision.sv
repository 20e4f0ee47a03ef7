// Shower-shape and H/E decisions of the sorted e/gamma candidates, two per cycle.
module dtau_eg_decision #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2),
    localparam int unsigned ShapeAddrBits = dtau_pkg::eg_shape_addr_bits(Cfg),
    localparam int unsigned HoeAddrBits = dtau_pkg::eg_hoe_addr_bits(Cfg),
    localparam int unsigned ShapeWordBits = dtau_pkg::EgShapeWordBits,
    localparam int unsigned HoeWordBits = dtau_pkg::EgHoeWordBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sorted_valid_i,  // inputs then hold
    input dtau_cand_pkg::dtau_eg_cand_t [NumOut-1:0] sorted_i,
    input dtau_pkg::dtau_xing_t xing_i,
    output logic [1:0] lookup_valid_o,  // same slots for both LUTs
    output logic [1:0] lookup_bank_o,
    output logic [1:0] lookup_cand_o,
    output logic [1:0] lookup_next_o,  // banks looked up in the next cycle
    output logic [1:0][ShapeAddrBits-1:0] shape_addr_o,
    input logic [1:0][ShapeWordBits-1:0] shape_data_i,
    input logic [1:0] shape_sec_i,
    input logic [1:0] shape_ded_i,
    output logic [1:0][HoeAddrBits-1:0] hoe_addr_o,
    input logic [1:0][HoeWordBits-1:0] hoe_data_i,
    input logic [1:0] hoe_sec_i,
    input logic [1:0] hoe_ded_i,
    output logic cand_valid_o,
    output logic [PairBits-1:0] cand_index_o,  // ranks k and k + Pairs
    output logic [1:0][31:0] cand_word_o,
    output logic shape_sec_o,  // final with the last pair
    output logic shape_ded_o,
    output logic hoe_sec_o,
    output logic hoe_ded_o
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned ShapeHighBits = EgShapeBits - EgShapeSelBits;

  typedef struct packed {
    logic [ShapeAddrBits-1:0] shape;
    logic [HoeAddrBits-1:0]   hoe;
  } eg_addr_t;

  typedef struct packed {
    logic [ShapeWordBits-1:0] shape;
    logic [HoeWordBits-1:0]   hoe;
  } eg_data_t;

  // PAIR SCHEDULE
  dtau_eg_cand_t [1:0]       pick;
  eg_addr_t      [1:0]       pick_addr;
  // The position fields, the |ieta| bin and the high shape bits go no
  // further than the addresses.
  /* verilator lint_off UNUSEDSIGNAL */
  dtau_eg_cand_t [1:0]       result_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_data_t      [1:0]       result_data;
  logic          [1:0][31:0] result_bits;
  eg_addr_t      [1:0]       lookup_addr;
  eg_data_t      [1:0]       lookup_data;

  dtau_pair_lookup #(
      .Cfg       (Cfg),
      .cand_t    (dtau_eg_cand_t),
      .addr_t    (eg_addr_t),
      .data_t    (eg_data_t),
      .Luts      (2),
      .PassBits  ((32'd1 << EgShapePassBit) | (32'd1 << EgHoePassBit)),
      .LutFlagBit(EgQLutBit)
  ) u_eg_pairs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sorted_valid_i(sorted_valid_i),
      .sorted_i      (sorted_i),
      .xing_i        (xing_i),
      .lookup_addr_o (lookup_addr),
      .lookup_valid_o(lookup_valid_o),
      .lookup_bank_o (lookup_bank_o),
      .lookup_cand_o (lookup_cand_o),
      .lookup_next_o (lookup_next_o),
      .lookup_data_i (lookup_data),
      .lookup_sec_i  ({hoe_sec_i, shape_sec_i}),
      .lookup_ded_i  ({hoe_ded_i, shape_ded_i}),
      .pick_o        (pick),
      .pick_addr_i   (pick_addr),
      .result_pair_o (result_pair),
      .result_data_o (result_data),
      .result_bits_i (result_bits),
      .sec_o         ({hoe_sec_o, shape_sec_o}),
      .ded_o         ({hoe_ded_o, shape_ded_o}),
      .cand_valid_o  (cand_valid_o),
      .cand_index_o  (cand_index_o),
      .cand_word_o   (cand_word_o)
  );

  // ADDRESSES
  // The |ieta| bin takes the high address bits of both LUTs.
  always_comb begin
    for (int link = 0; link < 2; link++) begin
      pick_addr[link].shape = {
        pick[link].ieta_bin[Cfg.IetaBinBits-1:0],
        compress_et(pick[link].et),
        pick[link].shape[EgShapeBits-1-:ShapeHighBits]
      };
      pick_addr[link].hoe = {pick[link].ieta_bin[Cfg.IetaBinBits-1:0], compress_et(pick[link].et)};
      shape_addr_o[link] = lookup_addr[link].shape;
      hoe_addr_o[link] = lookup_addr[link].hoe;
      lookup_data[link].shape = shape_data_i[link];
      lookup_data[link].hoe = hoe_data_i[link];
    end
  end

  // SELECT DECISION BITS
  always_comb begin
    for (int link = 0; link < 2; link++) begin
      logic [EgShapeSelBits-1:0] shape_sel;
      logic [  EgHoeSelBits-1:0] hoe_sel;

      shape_sel                         = result_pair[link].shape[EgShapeSelBits-1:0];
      hoe_sel                           = {result_pair[link].hoe, result_pair[link].fg};

      result_bits[link]                 = '0;
      result_bits[link][EgQMergedBit]   = result_pair[link].q_merged;
      result_bits[link][EgQClusterBit]  = result_pair[link].q_cluster;
      result_bits[link][EgFineGrainBit] = result_pair[link].fg;
      result_bits[link][EgShapePassBit] = result_data[link].shape[shape_sel];
      result_bits[link][EgHoePassBit]   = result_data[link].hoe[hoe_sel];
    end
  end

endmodule

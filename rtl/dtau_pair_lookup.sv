// Pair schedule of the LUT decisions on a sorted list, two lookups per cycle.
module dtau_pair_lookup #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type cand_t = dtau_cand_pkg::dtau_cand_t,  // needs valid, et, eta and phi
    parameter type addr_t = logic,  // LUT addresses of one candidate
    parameter type data_t = logic,  // LUT words of one candidate
    parameter int unsigned Luts = 1,  // LUTs read for each candidate
    parameter logic [31:0] PassBits = '0,  // decision bits of the word
    parameter int unsigned LutFlagBit = 0,  // word bit that marks a LUT error
    parameter bit WordEt = 1'b1,  // copy et into the word, clear for a decision that scales it
    parameter int unsigned EtLsb = dtau_pkg::CandEtLsb,
    parameter int unsigned EtaLsb = dtau_pkg::CandEtaLsb,
    parameter int unsigned PhiLsb = dtau_pkg::CandPhiLsb,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Pairs)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sorted_valid_i,  // inputs then hold
    input cand_t [NumOut-1:0] sorted_i,
    input dtau_pkg::dtau_xing_t xing_i,
    output addr_t [1:0] lookup_addr_o,
    output logic [1:0] lookup_valid_o,
    output logic [1:0] lookup_bank_o,
    output logic [1:0] lookup_cand_o,
    output logic [1:0] lookup_next_o,  // banks looked up in the next cycle
    input data_t [1:0] lookup_data_i,
    input logic [Luts-1:0][1:0] lookup_sec_i,
    input logic [Luts-1:0][1:0] lookup_ded_i,
    output cand_t [1:0] pick_o,
    input addr_t [1:0] pick_addr_i,
    output cand_t [1:0] result_pair_o,  // LUT words of this pair arrive now
    output data_t [1:0] result_data_o,
    input logic [1:0][31:0] result_bits_i,  // decision bits of the word
    output logic [Luts-1:0] sec_o,  // final with the last pair
    output logic [Luts-1:0] ded_o,
    output logic cand_valid_o,
    output logic [PairBits-1:0] cand_index_o,  // ranks k and k + Pairs
    output logic [1:0][31:0] cand_word_o
);

  import dtau_pkg::*;

  localparam int unsigned EtBits = $bits(sorted_i[0].et);

  // PAIR COUNTER
  logic                running_q;
  logic [PairBits-1:0] count_q;
  logic                pick_valid;
  logic [PairBits-1:0] pick_index;

  assign pick_valid = sorted_valid_i || running_q;
  assign pick_index = sorted_valid_i ? '0 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (pick_valid) begin
      running_q <= (32'(pick_index) != Pairs - 1);
      count_q   <= pick_index + 1'b1;
    end
  end

  // PICK PAIR
  // The decision forms the addresses of the picked pair.
  always_comb begin
    pick_o = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      if (32'(pick_index) == pair) begin
        pick_o[0] = sorted_i[pair];
        pick_o[1] = sorted_i[pair+Pairs];
      end
    end
  end

  // LOOKUP
  logic                 look_valid_q;
  logic  [PairBits-1:0] look_index_q;
  cand_t [         1:0] look_pair_q;
  addr_t [         1:0] look_addr_q;
  logic                 look_ready_q;
  logic                 look_pu_ded_q;
  logic                 look_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    look_index_q  <= pick_index;
    look_pair_q   <= pick_o;
    look_addr_q   <= pick_addr_i;
    look_ready_q  <= xing_i.tag.lut_ready;
    look_pu_ded_q <= xing_i.pu_ded;
    look_bank_q   <= xing_i.tag.bank;
  end

  assign lookup_valid_o = {2{look_valid_q}};
  assign lookup_bank_o  = {2{look_bank_q}};
  assign lookup_addr_o  = look_addr_q;
  assign lookup_cand_o  = {look_pair_q[1].valid, look_pair_q[0].valid};
  assign lookup_next_o  = pick_valid ? (2'b01 << xing_i.tag.bank) : 2'b00;

  // WAIT FOR THE LUTS
  logic  [1:0]               wait_valid_q;
  logic  [1:0][PairBits-1:0] wait_index_q;
  cand_t [1:0][         1:0] wait_pair_q;
  logic  [1:0]               wait_ready_q;
  logic  [1:0]               wait_pu_ded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
    end else begin
      wait_valid_q <= {wait_valid_q[0], look_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    wait_index_q  <= {wait_index_q[0], look_index_q};
    wait_pair_q   <= {wait_pair_q[0], look_pair_q};
    wait_ready_q  <= {wait_ready_q[0], look_ready_q};
    wait_pu_ded_q <= {wait_pu_ded_q[0], look_pu_ded_q};
  end

  // WORDS AND CROSSING FLAGS
  // An uncorrectable word or a crossing without LUT ready clears the
  // decision bits, and with an uncorrectable pile-up entry it marks the
  // candidate. The decision adds its bits to the position fields.
  logic [     1:0]       pair_valid;
  logic [     1:0]       pair_clear;
  logic [     1:0][31:0] word;
  logic [Luts-1:0]       pair_sec;
  logic [Luts-1:0]       pair_ded;

  assign pair_valid    = {wait_pair_q[1][1].valid, wait_pair_q[1][0].valid};
  assign result_pair_o = wait_pair_q[1];
  assign result_data_o = lookup_data_i;

  always_comb begin
    pair_clear = {2{!wait_ready_q[1]}};
    for (int lut = 0; lut < Luts; lut++) begin
      pair_clear    = pair_clear | lookup_ded_i[lut];
      pair_sec[lut] = |(pair_valid & lookup_sec_i[lut]);
      pair_ded[lut] = |(pair_valid & lookup_ded_i[lut]);
    end
  end

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      word[link] = '0;
      if (pair_valid[link]) begin
        word[link] = result_bits_i[link] & ~(pair_clear[link] ? PassBits : '0);
        word[link][LutFlagBit] = word[link][LutFlagBit] || pair_clear[link] || wait_pu_ded_q[1];
        word[link][CandValidBit] = 1'b1;
        if (WordEt) word[link] = word[link] | (32'(wait_pair_q[1][link].et) << EtLsb);
        word[link][EtaLsb+:EtaIdxBits] = wait_pair_q[1][link].eta;
        word[link][PhiLsb+:PhiIdxBits] = wait_pair_q[1][link].phi;
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
      sec_o        <= '0;
      ded_o        <= '0;
    end else begin
      cand_valid_o <= wait_valid_q[1];
      if (wait_valid_q[1]) begin
        sec_o <= pair_sec | ((wait_index_q[1] != '0) ? sec_o : '0);
        ded_o <= pair_ded | ((wait_index_q[1] != '0) ? ded_o : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_index_o <= wait_index_q[1];
    cand_word_o  <= word;
  end

  // ASSERTIONS
  if (NumOut % 2 != 0 || Pairs < 2) begin : gen_pair_check
    $error("dtau_pair_lookup: NumOut must be even and at least 4");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> 32'(pick_index) < Pairs)
  else $error("dtau_pair_lookup: pair index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted_valid_i |-> !running_q)
  else $error("dtau_pair_lookup: crossing started before the last pair");

  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> $stable(
      sorted_i
  ) && $stable(
      xing_i
  ))
  else $error("dtau_pair_lookup: sorted inputs changed during lookups");

  // Decision bits must stay clear of the fields this module writes.
  localparam logic [31:0] PositionBits = (32'(1) << CandValidBit)
      | (WordEt ? (((32'(1) << EtBits) - 1) << EtLsb) : '0)
      | (((32'(1) << EtaIdxBits) - 1) << EtaLsb)
      | (((32'(1) << PhiIdxBits) - 1) << PhiLsb);

  if (((PassBits | (32'(1) << LutFlagBit)) & PositionBits) != '0) begin : gen_field_check
    $error("dtau_pair_lookup: decision bits overlap the position fields");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wait_valid_q[1] |-> ((result_bits_i[0] & PositionBits) == '0 || !pair_valid[0])
                   && ((result_bits_i[1] & PositionBits) == '0 || !pair_valid[1]))
  else $error("dtau_pair_lookup: decision bits written into the position fields");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wait_valid_q[1] && wait_ready_q[1] |-> !$isunknown(
      lookup_data_i
  ))
  else $error("dtau_pair_lookup: unknown LUT words");

endmodule

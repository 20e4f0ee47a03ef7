// Isolation working points of the sorted candidates, two lookups per cycle.
module dtau_iso_decision #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Pairs),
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
    output logic cand_valid_o,
    output logic [PairBits-1:0] cand_index_o,  // ranks k and k + Pairs
    output logic [1:0][31:0] cand_word_o,
    output logic iso_sec_o,  // final with the last pair
    output logic iso_ded_o
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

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

  // PICK PAIR AND FORM ADDRESS
  dtau_cand_t [1:0]               pick;
  logic       [1:0][AddrBits-1:0] pick_addr;

  always_comb begin
    pick = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      if (32'(pick_index) == pair) begin
        pick[0] = sorted_i[pair];
        pick[1] = sorted_i[pair+Pairs];
      end
    end
    for (int link = 0; link < 2; link++) begin
      pick_addr[link] = {
        pick[link].ieta_bin[Cfg.IetaBinBits-1:0], compress_et(pick[link].et), xing_i.ntt_comp
      };
    end
  end

  // LOOKUP
  logic                                    look_valid_q;
  logic       [PairBits-1:0]               look_index_q;
  dtau_cand_t [         1:0]               look_pair_q;
  logic       [         1:0][AddrBits-1:0] look_addr_q;
  logic                                    look_ready_q;
  logic                                    look_pu_ded_q;
  logic                                    look_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    look_index_q  <= pick_index;
    look_pair_q   <= pick;
    look_addr_q   <= pick_addr;
    look_ready_q  <= xing_i.tag.lut_ready;
    look_pu_ded_q <= xing_i.pu_ded;
    look_bank_q   <= xing_i.tag.bank;
  end

  assign lookup_valid_o = {2{look_valid_q}};
  assign lookup_bank_o  = {2{look_bank_q}};
  assign lookup_addr_o  = look_addr_q;
  assign lookup_cand_o  = {look_pair_q[1].valid, look_pair_q[0].valid};
  assign lookup_next_o  = pick_valid ? (2'b01 << xing_i.tag.bank) : 2'b00;

  // WAIT FOR THE LUT
  logic       [1:0]               wait_valid_q;
  logic       [1:0][PairBits-1:0] wait_index_q;
  dtau_cand_t [1:0][         1:0] wait_pair_q;
  logic       [1:0]               wait_ready_q;
  logic       [1:0]               wait_pu_ded_q;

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

  // COMPARE AND BUILD WORDS
  // An uncorrectable word or a crossing released before init clears both
  // bits whatever the sum, because the default thresholds of 0 would pass
  // an isolation sum of 0. An uncorrectable pile-up entry only marks the
  // candidates of its crossing.
  logic [1:0][31:0] word;
  logic [1:0]       pair_sec;
  logic [1:0]       pair_ded;

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      // The |ieta| bin was used for the address only.
      /* verilator lint_off UNUSEDSIGNAL */
      dtau_cand_t                  cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                        force_clear;
      logic       [IsoThrBits-1:0] tight_thr;
      logic       [IsoThrBits-1:0] loose_thr;

      cand        = wait_pair_q[1][link];
      force_clear = !wait_ready_q[1] || lookup_ded_i[link];
      tight_thr   = lookup_data_i[link][IsoThrBits+:IsoThrBits];
      loose_thr   = lookup_data_i[link][0+:IsoThrBits];

      word[link]  = '0;
      if (cand.valid) begin
        word[link][CandValidBit]           = 1'b1;
        word[link][CandEtLsb+:CalEtBits]   = cand.et;
        word[link][CandEtaLsb+:EtaIdxBits] = cand.eta;
        word[link][CandPhiLsb+:PhiIdxBits] = cand.phi;
        word[link][CandTightBit]           = !force_clear && (cand.iso <= IsoBits'(tight_thr));
        word[link][CandLooseBit]           = !force_clear && (cand.iso <= IsoBits'(loose_thr));
        word[link][CandQLutBit]            = cand.q_lut || force_clear || wait_pu_ded_q[1];
        word[link][CandQMergedBit]         = cand.q_merged;
        word[link][CandQWindowBit]         = cand.q_window;
        word[link][CandQCoreBit]           = cand.q_core;
      end

      pair_sec[link] = cand.valid && lookup_sec_i[link];
      pair_ded[link] = cand.valid && lookup_ded_i[link];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
      iso_sec_o    <= 1'b0;
      iso_ded_o    <= 1'b0;
    end else begin
      cand_valid_o <= wait_valid_q[1];
      if (wait_valid_q[1]) begin
        iso_sec_o <= (|pair_sec) || (wait_index_q[1] != '0 && iso_sec_o);
        iso_ded_o <= (|pair_ded) || (wait_index_q[1] != '0 && iso_ded_o);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_index_o <= wait_index_q[1];
    cand_word_o  <= word;
  end

  // ASSERTIONS
  if (NumOut % 2 != 0 || Pairs < 2) begin : gen_pair_check
    $error("dtau_iso_decision: NumOut must be even and at least 4");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> 32'(pick_index) < Pairs)
  else $error("dtau_iso_decision: pair index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted_valid_i |-> !running_q)
  else $error("dtau_iso_decision: crossing started before the last pair");

  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> $stable(
      sorted_i
  ) && $stable(
      xing_i
  ))
  else $error("dtau_iso_decision: sorted inputs changed during lookups");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wait_valid_q[1] && wait_ready_q[1] |-> !$isunknown(
      lookup_data_i
  ))
  else $error("dtau_iso_decision: unknown thresholds");

endmodule

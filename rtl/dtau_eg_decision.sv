// Shower-shape and H/E decisions of the sorted e/gamma candidates, two per cycle.
module dtau_eg_decision #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Pairs),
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

  // PICK PAIR AND FORM ADDRESSES
  // The |ieta| bin takes the high address bits of both LUTs.
  dtau_eg_cand_t [1:0]                    pick;
  logic          [1:0][ShapeAddrBits-1:0] pick_shape_addr;
  logic          [1:0][  HoeAddrBits-1:0] pick_hoe_addr;

  always_comb begin
    pick = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      if (32'(pick_index) == pair) begin
        pick[0] = sorted_i[pair];
        pick[1] = sorted_i[pair+Pairs];
      end
    end
    for (int link = 0; link < 2; link++) begin
      pick_shape_addr[link] = {
        pick[link].ieta_bin[Cfg.IetaBinBits-1:0],
        compress_et(pick[link].et),
        pick[link].shape[EgShapeBits-1-:ShapeHighBits]
      };
      pick_hoe_addr[link] = {pick[link].ieta_bin[Cfg.IetaBinBits-1:0], compress_et(pick[link].et)};
    end
  end

  // LOOKUP
  logic                                            look_valid_q;
  logic          [PairBits-1:0]                    look_index_q;
  dtau_eg_cand_t [         1:0]                    look_pair_q;
  logic          [         1:0][ShapeAddrBits-1:0] look_shape_addr_q;
  logic          [         1:0][  HoeAddrBits-1:0] look_hoe_addr_q;
  logic                                            look_ready_q;
  logic                                            look_pu_ded_q;
  logic                                            look_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    look_index_q      <= pick_index;
    look_pair_q       <= pick;
    look_shape_addr_q <= pick_shape_addr;
    look_hoe_addr_q   <= pick_hoe_addr;
    look_ready_q      <= xing_i.tag.lut_ready;
    look_pu_ded_q     <= xing_i.pu_ded;
    look_bank_q       <= xing_i.tag.bank;
  end

  assign lookup_valid_o = {2{look_valid_q}};
  assign lookup_bank_o  = {2{look_bank_q}};
  assign lookup_cand_o  = {look_pair_q[1].valid, look_pair_q[0].valid};
  assign lookup_next_o  = pick_valid ? (2'b01 << xing_i.tag.bank) : 2'b00;
  assign shape_addr_o   = look_shape_addr_q;
  assign hoe_addr_o     = look_hoe_addr_q;

  // WAIT FOR THE LUTS
  logic          [1:0]               wait_valid_q;
  logic          [1:0][PairBits-1:0] wait_index_q;
  dtau_eg_cand_t [1:0][         1:0] wait_pair_q;
  logic          [1:0]               wait_ready_q;
  logic          [1:0]               wait_pu_ded_q;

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

  // SELECT DECISION BITS AND BUILD WORDS
  // An uncorrectable word in either LUT, or a crossing released before init,
  // clears both pass bits of the candidate. An uncorrectable pile-up entry
  // only marks the candidates of its crossing.
  logic [1:0][31:0] word;
  logic [1:0]       pair_shape_sec;
  logic [1:0]       pair_shape_ded;
  logic [1:0]       pair_hoe_sec;
  logic [1:0]       pair_hoe_ded;

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      // The |ieta| bin and the high shape bits were used for the addresses.
      /* verilator lint_off UNUSEDSIGNAL */
      dtau_eg_cand_t                      cand;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                               force_clear;
      logic          [EgShapeSelBits-1:0] shape_sel;
      logic          [  EgHoeSelBits-1:0] hoe_sel;

      cand        = wait_pair_q[1][link];
      force_clear = !wait_ready_q[1] || shape_ded_i[link] || hoe_ded_i[link];
      shape_sel   = cand.shape[EgShapeSelBits-1:0];
      hoe_sel     = {cand.hoe, cand.fg};

      word[link]  = '0;
      if (cand.valid) begin
        word[link][CandValidBit]           = 1'b1;
        word[link][CandEtLsb+:RawEtBits]   = cand.et;
        word[link][CandEtaLsb+:EtaIdxBits] = cand.eta;
        word[link][CandPhiLsb+:PhiIdxBits] = cand.phi;
        word[link][EgShapePassBit]         = !force_clear && shape_data_i[link][shape_sel];
        word[link][EgHoePassBit]           = !force_clear && hoe_data_i[link][hoe_sel];
        word[link][EgQLutBit]              = force_clear || wait_pu_ded_q[1];
        word[link][EgQMergedBit]           = cand.q_merged;
        word[link][EgQClusterBit]          = cand.q_cluster;
        word[link][EgFineGrainBit]         = cand.fg;
      end

      pair_shape_sec[link] = cand.valid && shape_sec_i[link];
      pair_shape_ded[link] = cand.valid && shape_ded_i[link];
      pair_hoe_sec[link]   = cand.valid && hoe_sec_i[link];
      pair_hoe_ded[link]   = cand.valid && hoe_ded_i[link];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_o <= 1'b0;
      shape_sec_o  <= 1'b0;
      shape_ded_o  <= 1'b0;
      hoe_sec_o    <= 1'b0;
      hoe_ded_o    <= 1'b0;
    end else begin
      cand_valid_o <= wait_valid_q[1];
      if (wait_valid_q[1]) begin
        shape_sec_o <= (|pair_shape_sec) || (wait_index_q[1] != '0 && shape_sec_o);
        shape_ded_o <= (|pair_shape_ded) || (wait_index_q[1] != '0 && shape_ded_o);
        hoe_sec_o   <= (|pair_hoe_sec) || (wait_index_q[1] != '0 && hoe_sec_o);
        hoe_ded_o   <= (|pair_hoe_ded) || (wait_index_q[1] != '0 && hoe_ded_o);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cand_index_o <= wait_index_q[1];
    cand_word_o  <= word;
  end

  // ASSERTIONS
  if (NumOut % 2 != 0 || Pairs < 2) begin : gen_pair_check
    $error("dtau_eg_decision: NumOut must be even and at least 4");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid |-> 32'(pick_index) < Pairs)
  else $error("dtau_eg_decision: pair index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sorted_valid_i |-> !running_q)
  else $error("dtau_eg_decision: crossing started before the last pair");

  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> $stable(
      sorted_i
  ) && $stable(
      xing_i
  ))
  else $error("dtau_eg_decision: sorted inputs changed during lookups");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wait_valid_q[1] && wait_ready_q[1] |-> !$isunknown(
      {shape_data_i, hoe_data_i}
  ))
  else $error("dtau_eg_decision: unknown LUT words");

endmodule

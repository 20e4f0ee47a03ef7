// Calibration of the pre-sorted clusters, four LUT lookups per row.
module dtau_calib #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Keep = Cfg.RowKeep,
    localparam int unsigned AddrBits = dtau_pkg::cal_addr_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic row_valid_i,
    input logic [2:0] row_index_i,
    input dtau_pkg::dtau_cluster_t [Keep-1:0] clus_i,
    input dtau_pkg::dtau_xing_t xing_i,
    output logic [Keep-1:0] lookup_valid_o,
    output logic [Keep-1:0] lookup_bank_o,
    output logic [Keep-1:0][AddrBits-1:0] lookup_addr_o,
    output logic [Keep-1:0] lookup_cand_o,
    output logic [1:0] lookup_next_o,  // banks looked up in the next cycle
    input logic [Keep-1:0][dtau_pkg::CalFactorBits-1:0] lookup_data_i,
    input logic [Keep-1:0] lookup_sec_i,
    input logic [Keep-1:0] lookup_ded_i,
    output logic row_valid_o,
    output logic [2:0] row_index_o,
    output dtau_cand_pkg::dtau_cand_t [Keep-1:0] cand_o,
    output dtau_pkg::dtau_xing_t xing_o,
    output logic cal_sec_o,  // final in the last row
    output logic cal_ded_o
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned ProductBits = RawEtBits + CalFactorBits;
  localparam logic [CalEtBits-1:0] CalEtMax = '1;

  // INPUT REGISTER
  logic                     valid_q1;
  logic          [     2:0] index_q1;
  dtau_cluster_t [Keep-1:0] clus_q1;
  dtau_xing_t               xing_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= row_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    index_q1 <= row_index_i;
    clus_q1  <= clus_i;
    xing_q1  <= xing_i;
  end

  // LOOKUP REQUEST
  // Every port looks up in every row cycle, empty slots included, so the
  // free slots of the LUT depend on the schedule only.
  assign lookup_next_o = row_valid_i ? (2'b01 << xing_i.tag.bank) : 2'b00;

  always_comb begin
    for (int slot = 0; slot < Keep; slot++) begin
      lookup_valid_o[slot] = valid_q1;
      lookup_bank_o[slot] = xing_q1.tag.bank;
      lookup_cand_o[slot] = clus_q1[slot].valid;
      lookup_addr_o[slot] = {
        clus_q1[slot].ieta_bin[Cfg.IetaBinBits-1:0],
        compress_et(clus_q1[slot].raw_et),
        clus_q1[slot].shape
      };
    end
  end

  // WAIT FOR THE LUT
  logic                     valid_q2;
  logic                     valid_q3;
  logic          [     2:0] index_q2;
  logic          [     2:0] index_q3;
  dtau_cluster_t [Keep-1:0] clus_q2;
  dtau_cluster_t [Keep-1:0] clus_q3;
  dtau_xing_t               xing_q2;
  dtau_xing_t               xing_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk_i) begin
    index_q2 <= index_q1;
    index_q3 <= index_q2;
    clus_q2  <= clus_q1;
    clus_q3  <= clus_q2;
    xing_q2  <= xing_q1;
    xing_q3  <= xing_q2;
  end

  // MULTIPLY AND SATURATE
  // A crossing without LUT ready, or an uncorrectable word, takes factor 1.0
  // and marks the candidate.
  dtau_cand_t [Keep-1:0] cand_d;
  logic       [Keep-1:0] slot_sec;
  logic       [Keep-1:0] slot_ded;

  always_comb begin
    for (int slot = 0; slot < Keep; slot++) begin
      logic                     use_default;
      logic [CalFactorBits-1:0] factor;
      // The fraction bits of the product are dropped by design.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [  ProductBits-1:0] product;
      /* verilator lint_on UNUSEDSIGNAL */

      use_default = !xing_q3.tag.lut_ready || lookup_ded_i[slot];
      factor = use_default ? CalFactorBits'(CalDefault) : lookup_data_i[slot];
      product = ProductBits'(clus_q3[slot].raw_et) * ProductBits'(factor);

      cand_d[slot].valid = clus_q3[slot].valid;
      cand_d[slot].et       = (|product[ProductBits-1:CalFracBits+CalEtBits]) ?
                              CalEtMax : product[CalFracBits+:CalEtBits];
      cand_d[slot].eta = clus_q3[slot].eta;
      cand_d[slot].phi = clus_q3[slot].phi;
      cand_d[slot].ieta_bin = clus_q3[slot].ieta_bin;
      cand_d[slot].iso = clus_q3[slot].iso;
      cand_d[slot].q_lut = use_default;
      cand_d[slot].q_merged = clus_q3[slot].shape[1];
      cand_d[slot].q_window = clus_q3[slot].q_window;
      cand_d[slot].q_core = clus_q3[slot].q_core;

      slot_sec[slot] = clus_q3[slot].valid && lookup_sec_i[slot];
      slot_ded[slot] = clus_q3[slot].valid && lookup_ded_i[slot];
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_o <= 1'b0;
      cal_sec_o   <= 1'b0;
      cal_ded_o   <= 1'b0;
    end else begin
      row_valid_o <= valid_q3;
      if (valid_q3) begin
        cal_sec_o <= (|slot_sec) || (index_q3 != '0 && cal_sec_o);
        cal_ded_o <= (|slot_ded) || (index_q3 != '0 && cal_ded_o);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_index_o <= index_q3;
    cand_o      <= cand_d;
    xing_o      <= xing_q3;
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> !$isunknown(
      {row_index_i, xing_i.tag.lut_ready, xing_i.tag.bank}
  ))
  else $error("dtau_calib: unknown row control");

  for (genvar slot = 0; slot < Keep; slot++) begin : gen_slot_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q3 && clus_q3[slot].valid && xing_q3.tag.lut_ready |-> !$isunknown(
        {lookup_data_i[slot], lookup_ded_i[slot]}
    ))
    else $error("dtau_calib: unknown factor in slot %0d", slot);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     row_valid_o && cand_o[slot].valid |-> !$isunknown(
        cand_o[slot]
    ))
    else $error("dtau_calib: unknown candidate in slot %0d", slot);
  end

endmodule

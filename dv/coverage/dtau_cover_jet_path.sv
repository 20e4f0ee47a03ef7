// Cover points of the jet path: a full crossing, saturation and the jet LUT.
module dtau_cover_jet_path #(
    parameter  int unsigned MaxJets  = 12,
    localparam int unsigned Banks    = 2,
    localparam int unsigned Ports    = 2,
    localparam int unsigned HalfBits = dtau_pkg::CalFactorBits / 2,
    localparam int unsigned PartBits = dtau_pkg::JetEtBits + HalfBits
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             active_bank_i,
    input logic                                             sorted_valid_i,
    input logic [dtau_pkg::SeedCountBits-1:0]               jet_count_i,
    input logic [                        1:0][        31:0] cand_word_i,
    input logic                                             ready_product_i,  // LUT factor in use
    input logic [                        1:0][PartBits-1:0] low_i,
    input logic [                        1:0][PartBits-1:0] high_i,
    input logic [                  Ports-1:0]               read_valid_i,
    input logic [                  Ports-1:0]               read_cand_i,
    input logic [                  Ports-1:0]               read_init_i,
    input logic [                  Ports-1:0]               read_bank_i,
    input logic [                  Banks-1:0][   Ports-1:0] word_sec_i,
    input logic [                  Banks-1:0][   Ports-1:0] word_ded_i,
    input logic [                  Banks-1:0]               scrub_check_i
);

  import dtau_pkg::*;

  localparam int unsigned ProductBits = JetEtBits + CalFactorBits;

  // CALIBRATED ET ABOVE 13 BITS
  logic saturated;

  always_comb begin
    saturated = 1'b0;
    for (int link = 0; link < 2; link++) begin
      logic [ProductBits-1:0] product;
      product = ProductBits'(low_i[link]) + (ProductBits'(high_i[link]) << HalfBits);
      if (cand_word_i[link][CandValidBit] && ready_product_i &&
          product[ProductBits-1:CalFracBits+JetCalEtBits] != '0) begin
        saturated = 1'b1;
      end
    end
  end

  // JET LUT EVENTS
  logic lookup_sec;
  logic lookup_ded;
  logic scrub_sec_active;
  logic scrub_sec_shadow;
  logic scrub_ded;

  dtau_cover_lut_events #(
      .Ports(Ports)
  ) u_jet_events (
      .active_bank_i     (active_bank_i),
      .read_valid_i      (read_valid_i),
      .read_cand_i       (read_cand_i),
      .read_init_i       (read_init_i),
      .read_bank_i       (read_bank_i),
      .word_sec_i        (word_sec_i),
      .word_ded_i        (word_ded_i),
      .scrub_check_i     (scrub_check_i),
      .lookup_sec_o      (lookup_sec),
      .lookup_ded_o      (lookup_ded),
      .scrub_sec_active_o(scrub_sec_active),
      .scrub_sec_shadow_o(scrub_sec_shadow),
      .scrub_ded_o       (scrub_ded)
  );

  c_jet_twelve :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      sorted_valid_i && 32'(jet_count_i) == MaxJets);

  c_jet_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated);

  c_jet_lookup_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_sec);

  c_jet_lookup_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_ded);

  c_jet_scrub_sec_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_sec_active);

  c_jet_scrub_sec_shadow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_sec_shadow);

  c_jet_scrub_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_ded);

endmodule

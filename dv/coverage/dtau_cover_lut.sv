// Cover points of one protected LUT: corrected and uncorrectable words in lookups and in scrub.
module dtau_cover_lut #(
    parameter  int unsigned Ports = 1,
    localparam int unsigned Banks = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_bank_i,
    input logic [Ports-1:0] read_valid_i,
    input logic [Ports-1:0] read_cand_i,
    input logic [Ports-1:0] read_init_i,
    input logic [Ports-1:0] read_bank_i,
    input logic [Banks-1:0][Ports-1:0] word_sec_i,
    input logic [Banks-1:0][Ports-1:0] word_ded_i,
    input logic [Banks-1:0] scrub_check_i
);

  // EVENTS OF ANY PORT
  logic lookup_sec;
  logic lookup_ded;
  logic scrub_sec_active;
  logic scrub_sec_shadow;
  logic scrub_ded;

  always_comb begin
    lookup_sec       = 1'b0;
    lookup_ded       = 1'b0;
    scrub_sec_active = 1'b0;
    scrub_sec_shadow = 1'b0;
    scrub_ded        = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if (read_valid_i[port] && read_cand_i[port] && !read_init_i[port]) begin
        lookup_sec |= word_sec_i[read_bank_i[port]][port];
        lookup_ded |= word_ded_i[read_bank_i[port]][port];
      end
    end
    for (int bank = 0; bank < Banks; bank++) begin
      if (scrub_check_i[bank]) begin
        if (1'(bank) == active_bank_i) scrub_sec_active |= |word_sec_i[bank];
        else scrub_sec_shadow |= |word_sec_i[bank];
        scrub_ded |= |word_ded_i[bank];
      end
    end
  end

  c_lookup_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_sec);

  c_lookup_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_ded);

  c_scrub_sec_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_sec_active);

  c_scrub_sec_shadow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_sec_shadow);

  c_scrub_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_ded);

endmodule

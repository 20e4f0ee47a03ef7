// Cover points of the pile-up LUT: corrected and uncorrectable entries in lookups and in scrub.
module dtau_cover_pileup_lut #(
    parameter  int unsigned Entries = 18,
    localparam int unsigned Banks   = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_bank_i,
    input logic lookup_valid_i,
    input logic [Entries-1:0] lookup_sec_i,
    input logic [Entries-1:0] lookup_ded_i,
    input logic [Banks-1:0] scrub_check_i,
    input logic [Banks-1:0] scrub_sec_i,
    input logic [Banks-1:0] scrub_ded_i
);

  // SCRUB EVENTS BY BANK
  logic scrub_sec_active;
  logic scrub_sec_shadow;
  logic scrub_ded;

  always_comb begin
    scrub_sec_active = 1'b0;
    scrub_sec_shadow = 1'b0;
    scrub_ded        = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (scrub_check_i[bank]) begin
        if (1'(bank) == active_bank_i) scrub_sec_active |= scrub_sec_i[bank];
        else scrub_sec_shadow |= scrub_sec_i[bank];
        scrub_ded |= scrub_ded_i[bank];
      end
    end
  end

  c_lookup_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i && |lookup_sec_i);

  c_lookup_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i && |lookup_ded_i);

  c_scrub_sec_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_sec_active);

  c_scrub_sec_shadow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_sec_shadow);

  c_scrub_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_ded);

endmodule

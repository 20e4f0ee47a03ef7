// Error events of one protected LUT, from its read stage and its scrub pairs.
module dtau_cover_lut_events #(
    parameter  int unsigned Ports = 1,
    localparam int unsigned Banks = 2
) (
    input  logic                        active_bank_i,
    input  logic [Ports-1:0]            read_valid_i,
    input  logic [Ports-1:0]            read_cand_i,
    input  logic [Ports-1:0]            read_init_i,
    input  logic [Ports-1:0]            read_bank_i,
    input  logic [Banks-1:0][Ports-1:0] word_sec_i,
    input  logic [Banks-1:0][Ports-1:0] word_ded_i,
    input  logic [Banks-1:0]            scrub_check_i,
    output logic                        lookup_sec_o,
    output logic                        lookup_ded_o,
    output logic                        scrub_sec_active_o,
    output logic                        scrub_sec_shadow_o,
    output logic                        scrub_ded_o
);

  always_comb begin
    lookup_sec_o       = 1'b0;
    lookup_ded_o       = 1'b0;
    scrub_sec_active_o = 1'b0;
    scrub_sec_shadow_o = 1'b0;
    scrub_ded_o        = 1'b0;

    for (int port = 0; port < Ports; port++) begin
      if (read_valid_i[port] && read_cand_i[port] && !read_init_i[port]) begin
        lookup_sec_o |= word_sec_i[read_bank_i[port]][port];
        lookup_ded_o |= word_ded_i[read_bank_i[port]][port];
      end
    end

    for (int bank = 0; bank < Banks; bank++) begin
      if (scrub_check_i[bank]) begin
        if (1'(bank) == active_bank_i) scrub_sec_active_o |= |word_sec_i[bank];
        else scrub_sec_shadow_o |= |word_sec_i[bank];
        scrub_ded_o |= |word_ded_i[bank];
      end
    end
  end

endmodule

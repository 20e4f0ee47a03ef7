// Next CRC-32 register value after one 32-bit word, low byte first.
module dtau_crc32 #(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common module signature, the CRC does not depend on the build.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
    // verilator lint_on UNUSEDPARAM
) (
    input  logic [31:0] crc_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;  // reflected IEEE 802.3

  // BIT-SERIAL UNROLL
  always_comb begin
    logic [31:0] crc;
    crc = crc_i;
    for (int i = 0; i < 32; i++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data_i[i]) ? Poly : 32'h0);
    end
    crc_o = crc;
  end

endmodule

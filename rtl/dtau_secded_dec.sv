// SECDED decoder: corrects one flipped bit and flags two.
module dtau_secded_dec #(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common module signature, the code depends on DataBits only.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned DataBits = 10,
    localparam int unsigned CheckBits = $clog2(DataBits + $clog2(DataBits + 1) + 1),
    localparam int unsigned CodeBits = DataBits + CheckBits + 1
) (
    input  logic [CodeBits-1:0] code_i,
    output logic [CodeBits-1:0] code_o,  // corrected codeword, for write-back
    output logic [DataBits-1:0] data_o,
    output logic                sec_o,
    output logic                ded_o
);

  // Same placement as the encoder: data bits in the positions that are not
  // powers of two, in ascending order.
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 0;
    count = 0;
    for (int unsigned candidate = 1; candidate < CodeBits; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        if (count == index) position = candidate;
        count++;
      end
    end
    return position;
  endfunction

  // SYNDROME AND PARITY
  logic [CheckBits-1:0] syndrome;
  logic                 parity;

  always_comb begin
    syndrome = '0;
    for (int unsigned check = 0; check < CheckBits; check++) begin
      for (int unsigned position = 1; position < CodeBits; position++) begin
        if ((position & (1 << check)) != 0) syndrome[check] ^= code_i[position];
      end
    end
    parity = ^code_i;
  end

  // CLASSIFY
  // Odd parity with a syndrome that names no bit of the word can only come
  // from three or more flips, so it is reported as uncorrectable.
  logic in_range;

  assign in_range = 32'(syndrome) < CodeBits;
  assign sec_o    = parity && in_range;
  assign ded_o    = (!parity && syndrome != '0) || (parity && !in_range);

  // CORRECT
  always_comb begin
    for (int unsigned position = 0; position < CodeBits; position++) begin
      code_o[position] = code_i[position] ^ (parity && 32'(syndrome) == position);
    end
    for (int unsigned index = 0; index < DataBits; index++) begin
      data_o[index] = code_o[data_position(index)];
    end
  end

endmodule

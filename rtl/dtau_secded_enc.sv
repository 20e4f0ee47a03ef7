// SECDED encoder: Hamming code plus overall parity in bit 0.
module dtau_secded_enc #(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common module signature, the code depends on DataBits only.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned DataBits = 10,
    localparam int unsigned CheckBits = $clog2(DataBits + $clog2(DataBits + 1) + 1),
    localparam int unsigned CodeBits = DataBits + CheckBits + 1
) (
    input  logic [DataBits-1:0] data_i,
    output logic [CodeBits-1:0] code_o
);

  // Codeword bit p (p >= 1) is Hamming position p. Check bit k sits at
  // position 2^k, the data bits fill the other positions from the bottom up.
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

  // DATA PLACEMENT
  logic [CodeBits-1:0] placed;

  always_comb begin
    placed = '0;
    for (int unsigned index = 0; index < DataBits; index++) begin
      placed[data_position(index)] = data_i[index];
    end
  end

  // CHECK BITS AND OVERALL PARITY
  always_comb begin
    logic [CodeBits-1:0] code;
    code = placed;
    for (int unsigned check = 0; check < CheckBits; check++) begin
      for (int unsigned position = 1; position < CodeBits; position++) begin
        if ((position & (1 << check)) != 0) code[1<<check] ^= placed[position];
      end
    end
    code[0] = ^code[CodeBits-1:1];
    code_o  = code;
  end

endmodule

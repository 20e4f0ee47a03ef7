package dtau_prbs_ref_pkg;

  // Written bit by bit from b(i) = b(i - 28) xor b(i - 31), bit 0 earliest,
  // apart from the generator of the design.
  function automatic logic [31:0] prbs_ref_next(logic [31:0] word);
    logic [63:0] bits;
    bits[31:0] = word;
    for (int i = 32; i < 64; i++) begin
      bits[i] = bits[i-28] ^ bits[i-31];
    end
    return bits[63:32];
  endfunction

  // Bit 0 of a pattern word is fixed by the 31 bits after it.
  function automatic logic prbs_ref_consistent(logic [31:0] word);
    return word[0] == (word[31] ^ word[3]);
  endfunction

  function automatic logic [5:0] prbs_ref_ones(logic [31:0] word);
    logic [5:0] ones;
    ones = '0;
    for (int i = 0; i < 32; i++) begin
      ones += 6'(word[i]);
    end
    return ones;
  endfunction

endpackage

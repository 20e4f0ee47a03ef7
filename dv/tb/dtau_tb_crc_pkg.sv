// CRC-32 of link frames and DAQ fragments, word by word as the links send them.
package dtau_tb_crc_pkg;

  // One 32-bit word into the CRC register, least significant bit first
  function automatic logic [31:0] crc_step(logic [31:0] state, logic [31:0] word);
    for (int b = 0; b < 32; b++) begin
      state = (state[0] ^ word[b]) ? (state >> 1) ^ 32'hEDB8_8320 : state >> 1;
    end
    return state;
  endfunction

endpackage

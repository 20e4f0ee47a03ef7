// READOUT CODES
// Included in the body of a bench that imports dtau_pkg.
localparam int PairBits = 72;

typedef enum int {
  PairClean,
  PairCorrected,
  PairUncorrectable
} pair_status_e;

// Hamming positions 1 to 71 with check bits at the powers of two and data in
// ascending order elsewhere, bit 0 the even parity of the whole word
function automatic logic [PairBits-1:0] pair_encode(input logic [63:0] data);
  logic [PairBits-1:0] code;
  int next;
  code = '0;
  next = 0;
  for (int position = 1; position < PairBits; position++) begin
    if ((position & (position - 1)) != 0) begin
      code[position] = data[next];
      next++;
    end
  end
  for (int check = 1; check < PairBits; check *= 2) begin
    for (int position = 1; position < PairBits; position++) begin
      if ((position & check) != 0 && position != check) code[check] ^= code[position];
    end
  end
  code[0] = ^code[PairBits-1:1];
  return code;
endfunction

function automatic logic [63:0] pair_bits(input logic [PairBits-1:0] code);
  logic [63:0] data;
  int next;
  next = 0;
  for (int position = 1; position < PairBits; position++) begin
    if ((position & (position - 1)) != 0) begin
      data[next] = code[position];
      next++;
    end
  end
  return data;
endfunction

// Corrected data of a single error, stored data bits otherwise
function automatic pair_status_e pair_decode(input logic [PairBits-1:0] code,
                                             output logic [63:0] data);
  int syndrome;
  bit odd;
  syndrome = 0;
  for (int position = 1; position < PairBits; position++) begin
    if (code[position]) syndrome ^= position;
  end
  odd = ^code;
  if (!odd && syndrome == 0) begin
    data = pair_bits(code);
    return PairClean;
  end
  if (odd && syndrome < PairBits) begin
    code[syndrome] = ~code[syndrome];
    data = pair_bits(code);
    return PairCorrected;
  end
  data = pair_bits(code);
  return PairUncorrectable;
endfunction

// CRC-32 of the words sent least significant byte first, as zlib.crc32
function automatic logic [31:0] words_crc(input logic [31:0] words[$]);
  logic [31:0] crc;
  crc = 32'hFFFF_FFFF;
  foreach (words[w]) begin
    for (int b = 0; b < 4; b++) begin
      crc = crc ^ {24'h0, words[w][8*b+:8]};
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
  end
  return ~crc;
endfunction

// Reference values from the model's encoder and zlib.crc32, zero when right
function automatic int readout_code_selftest();
  logic [31:0] words[$];
  int wrong;
  wrong = 0;
  if (pair_encode(64'h0123_4567_89AB_CDEF) !== 72'h00_91A2_B3C4_6AF3_BDF9) wrong++;
  if (pair_encode(64'hFFFF_FFFF_0000_0000) !== 72'hFF_FFFF_FF81_0000_0017) wrong++;
  if (pair_encode(64'h0000_0000_DEAD_BEEF) !== 72'h00_0000_006F_AB6E_DCEF) wrong++;
  if (pair_encode(64'h1) !== 72'h0F) wrong++;
  for (int w = 0; w < 76; w++) words.push_back(32'hA500_0000 + 32'h0101_0101 * w);
  if (words_crc(words) !== 32'hD68C_F5D2) wrong++;
  return wrong;
endfunction

// LINK FRAMES
// Included in the body of a bench that imports dtau_pkg.
typedef logic [31:0] frame_words_t[10];

// Reference CRC, bit by bit over the little-endian byte stream
function automatic logic [31:0] ref_crc(input logic [31:0] words[9]);
  logic [31:0] crc;
  logic [ 7:0] octet;
  crc = 32'hFFFF_FFFF;
  for (int w = 0; w < 9; w++) begin
    for (int b = 0; b < 4; b++) begin
      octet = words[w][8*b+:8];
      crc   = crc ^ {24'h0, octet};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
  end
  return ~crc;
endfunction

// Header and payload words followed by their CRC trailer
function automatic frame_words_t frame_of(input logic [31:0] words[9]);
  frame_words_t frame;
  for (int w = 0; w < 9; w++) frame[w] = words[w];
  frame[9] = ref_crc(words);
  return frame;
endfunction

// The pins of a link in one cycle
function automatic dtau_link_t on_pins(input dtau_link_t link, input logic [31:0] data,
                                       input bit valid, input bit sof);
  link.data  = data;
  link.valid = valid;
  link.sof   = sof;
  return link;
endfunction

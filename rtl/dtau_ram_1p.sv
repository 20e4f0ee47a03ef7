// One-port RAM wrapper with a read latency of one cycle.
module dtau_ram_1p #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 16,
    localparam int unsigned AddrBits = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                clk_i,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o   // holds until the next read
);

  // MACRO SELECTION
  // Synthesis with DTAU_RAM_MACROS maps arrays over 4,096 bits to PDK macros
  // here. No shape has a macro yet, so elaboration stops rather than quietly
  // building a large array in flops.
`ifdef DTAU_RAM_MACROS
  localparam int unsigned FlopBitsMax = 4096;

  if (Words * Width > FlopBitsMax) begin : gen_macro_missing
    $error("dtau_ram_1p: no RAM macro for %0d x %0d", Words, Width);
  end
`endif

  // BEHAVIOURAL ARRAY
  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("dtau_ram_1p: unknown request");

  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Words)
  else $error("dtau_ram_1p: address out of range");

endmodule

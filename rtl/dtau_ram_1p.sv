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
  // Synthesis with DTAU_RAM_MACROS maps arrays over 4,096 bits to the PDK's
  // 2048 x 39 one-port macro, padding address and data. Smaller arrays, and
  // every array in simulation, use the behavioural array below, which
  // synthesis removes when the macro is used.
  localparam int unsigned MacroWords = 2048;
  localparam int unsigned MacroWidth = 39;
`ifdef DTAU_RAM_MACROS
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroAddrBits = 11;
  localparam bit UseMacro = Words * Width > FlopBitsMax;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // BEHAVIOURAL ARRAY
  logic [Width-1:0] mem[Words];
  logic [Width-1:0] flop_rdata;

  always_ff @(posedge clk_i) begin
    if (req_i && !UseMacro) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        flop_rdata <= mem[addr_i];
      end
    end
  end

  // OUTPUT
  if (UseMacro) begin : gen_macro
    logic [MacroWidth-1:0] macro_rdata;

    if (Words > MacroWords || Width > MacroWidth) begin : gen_no_shape
      $error("dtau_ram_1p: no RAM macro for %0d x %0d", Words, Width);
    end

`ifdef DTAU_RAM_MACROS
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(MacroAddrBits'(addr_i)),
        .wd_in  (MacroWidth'(wdata_i)),
        .rd_out (macro_rdata)
    );
`else
    assign macro_rdata = '0;
`endif

    assign rdata_o = macro_rdata[Width-1:0];
  end else begin : gen_flop_out
    assign rdata_o = flop_rdata;
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("dtau_ram_1p: unknown request");

  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Words)
  else $error("dtau_ram_1p: address out of range");

endmodule

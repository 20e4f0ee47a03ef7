// One-port RAM wrapper with a read latency of one cycle.
module dtau_ram_1p #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 16,
    parameter bit Retained = 1'b0,  // contents must outlive a reset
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
  // one-port macros. Arrays of up to 256 words of up to 32 bits use one
  // 256 x 32 macro, other arrays up to 39 bits wide one 2048 x 39 macro, both
  // padding address and data. Wider arrays are tiled from 256 x 256 macros,
  // rows of tiles by the upper address bits and columns by data bits. Smaller
  // arrays, and every array in simulation, use the behavioural array below,
  // which synthesis removes when macros are used.
  localparam int unsigned NarrowWords = 2048;
  localparam int unsigned NarrowWidth = 39;
  localparam int unsigned WideWords = 256;
  localparam int unsigned WideWidth = 256;
  localparam int unsigned WideAddrBits = 8;
  localparam int unsigned SmallWords = 256;
  localparam int unsigned SmallWidth = 32;
  localparam bit UseWide = Width > NarrowWidth;
  localparam bit UseSmall = Words <= SmallWords && Width <= SmallWidth;
  localparam int unsigned TileRows = (Words + WideWords - 1) / WideWords;
  localparam int unsigned TileCols = (Width + WideWidth - 1) / WideWidth;
  localparam int unsigned TileRowBits = (TileRows > 1) ? $clog2(TileRows) : 1;
`ifdef DTAU_RAM_MACROS
  localparam int unsigned NarrowAddrBits = 11;
  localparam int unsigned SmallAddrBits = 8;
  localparam int unsigned FlopBitsMax = 4096;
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
  if (UseMacro && UseSmall) begin : gen_small_macro
    logic [SmallWidth-1:0] macro_rdata;

`ifdef DTAU_RAM_MACROS
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(SmallAddrBits'(addr_i)),
        .wd_in  (SmallWidth'(wdata_i)),
        .rd_out (macro_rdata)
    );
`else
    assign macro_rdata = '0;
`endif

    assign rdata_o = macro_rdata[Width-1:0];
  end else if (UseMacro && !UseWide) begin : gen_macro
    logic [NarrowWidth-1:0] macro_rdata;

    if (Words > NarrowWords) begin : gen_no_shape
      $error("dtau_ram_1p: no RAM macro for %0d x %0d", Words, Width);
    end

`ifdef DTAU_RAM_MACROS
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(NarrowAddrBits'(addr_i)),
        .wd_in  (NarrowWidth'(wdata_i)),
        .rd_out (macro_rdata)
    );
`else
    assign macro_rdata = '0;
`endif

    assign rdata_o = macro_rdata[Width-1:0];
  end else if (UseMacro) begin : gen_tiles
    logic [TileRows-1:0][TileCols*WideWidth-1:0] tile_rdata;
    logic [TileCols*WideWidth-1:0] tile_wdata;
    logic [TileRowBits-1:0] tile_row;
    logic [TileRowBits-1:0] read_row_q;  // tile row of the last read

    assign tile_wdata = (TileCols * WideWidth)'(wdata_i);
    if (TileRows > 1) begin : gen_row_select
      assign tile_row = addr_i[AddrBits-1:WideAddrBits];
    end else begin : gen_one_row
      assign tile_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= tile_row;
      end
    end

    for (genvar row = 0; row < TileRows; row++) begin : gen_row
      for (genvar col = 0; col < TileCols; col++) begin : gen_col
`ifdef DTAU_RAM_MACROS
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && (tile_row == TileRowBits'(row))),
            .we_in  (we_i),
            .addr_in(WideAddrBits'(addr_i)),
            .wd_in  (tile_wdata[col*WideWidth+:WideWidth]),
            .rd_out (tile_rdata[row][col*WideWidth+:WideWidth])
        );
`else
        assign tile_rdata[row][col*WideWidth+:WideWidth] = '0;
`endif
      end
    end

    // A tile row count that is not a power of two leaves codes of read_row_q
    // without a tile, which read row 0.
    logic [TileRowBits-1:0] read_row;

    assign read_row = 32'(read_row_q) < TileRows ? read_row_q : '0;
    assign rdata_o  = tile_rdata[read_row][Width-1:0];
  end else begin : gen_flop_out
    assign rdata_o = flop_rdata;
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("dtau_ram_1p: unknown request");

  // The address is checked from the second clock edge on. At the first edge
  // the flops behind it may still hold their start state, because a reset
  // that was already low at start gives their asynchronous reset no edge.
  logic after_first_edge_q;

  initial after_first_edge_q = 1'b0;

  always @(posedge clk_i) after_first_edge_q <= 1'b1;

  assert property (@(posedge clk_i) after_first_edge_q && req_i |-> 32'(addr_i) < Words)
  else $error("dtau_ram_1p: address out of range");

  // A RAM whose contents outlive a reset may see its controls move only with
  // a rising clock edge, also while a reset asserts, or a macro can write a
  // wrong row. Changes before the first edge are the start state.
`ifndef SYNTHESIS
  if (Retained) begin : gen_retained_check
    realtime edge_time;

    initial edge_time = -1.0;

    always @(posedge clk_i) edge_time <= $realtime;

    always @(req_i or we_i or addr_i) begin
      if (edge_time >= 0.0 && $realtime != edge_time) begin
        $error("dtau_ram_1p: retained RAM controls changed at %0t, away from a clock edge",
               $realtime);
      end
    end
  end
`endif

endmodule

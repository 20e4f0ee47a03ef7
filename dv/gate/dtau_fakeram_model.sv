// Simulation model of the PDK's one-port RAM macros, as the RAM wrapper expects them.
module dtau_fakeram_model #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk,
    input  logic                ce_in,
    input  logic                we_in,
    input  logic [AddrBits-1:0] addr_in,
    input  logic [   Width-1:0] wd_in,
    output logic [   Width-1:0] rd_out    // holds until the next read
);

  logic [Width-1:0] mem[Words];

  // An unknown enable, or an enabled access with an unknown address or write
  // enable, spoils the output and, if it may write, every word. The init pass
  // of the LUTs writes every word of their RAMs again after reset.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && !$isunknown({we_in, addr_in})) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int word = 0; word < Words; word++) begin
          mem[word] <= 'x;
        end
      end
    end
  end

endmodule

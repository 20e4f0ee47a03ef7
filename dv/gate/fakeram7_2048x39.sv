// Simulation model of the PDK's 2048 x 39 one-port RAM macro, as the RAM wrapper expects it.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out   // holds until the next read
);

  localparam int unsigned Words = 2048;

  logic [38:0] mem[Words];

  // An unknown enable, or an enabled access with an unknown address or write
  // enable, spoils the output and, if it may write, every word. The init pass
  // of the LUTs writes every word again after reset.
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

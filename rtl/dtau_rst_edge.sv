// Reset retimed to the clock, with a gate that closes ahead of it.
module dtau_rst_edge (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,  // synchronous reset, two edges behind rst_ni
    output logic open_o   // both stages high
);

  // The stages have no reset, so rst_no moves on clock edges only. open_o
  // falls one edge ahead of rst_no and rises with it, by which time the flops
  // that rst_no clears hold their reset values. open_o reads the first stage,
  // which can be metastable after an edge close to the fall of rst_ni. Either
  // value it settles to closes the gate in time, and the RAM request pins
  // leave it most of the cycle to settle.
  logic [1:0] sync_q;

  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[0], rst_ni};
  end

  assign rst_no = sync_q[1];
  assign open_o = &sync_q;

endmodule

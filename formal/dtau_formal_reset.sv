module dtau_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  // Reset is held in the first cycle only, so every trace starts from reset.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    reset_first : assume (rst_ni == !first_q);
  end

endmodule

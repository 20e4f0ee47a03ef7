module dtau_prbs_constant (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] constant_i,  // taken in the reset cycle
    input logic        valid_i,
    input logic        test_i,
    input logic        clear_i
);

  import dtau_pkg::*;

  // CONSTANT LINE
  logic [31:0] constant_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) constant_q <= constant_i;
  end

  dtau_link_t line;

  always_comb begin
    line.data  = constant_q;
    line.valid = valid_i;
    line.sof   = 1'b0;
  end

  // CHECKER
  dtau_prbs_status_t status;

  dtau_prbs_check u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .test_i  (test_i),
      .word_i  (line),
      .clear_i (clear_i),
      .status_o(status)
  );

  dtau_prbs_constant_props u_props (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .status_i(status)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

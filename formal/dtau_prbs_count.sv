module dtau_prbs_count (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] seed_i,   // first word of the generator
    input logic        valid_i,
    input logic [31:0] flip_i,   // bits flipped by the channel
    input logic        test_i,
    input logic        clear_i
);

  import dtau_pkg::*;
  import dtau_prbs_ref_pkg::*;

  // REFERENCE GENERATOR
  // The solver picks the starting word, and the generator moves on only
  // when a word is sent.
  logic [31:0] pattern_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pattern_q <= seed_i;
    end else if (valid_i) begin
      pattern_q <= prbs_ref_next(pattern_q);
    end
  end

  // CHANNEL
  dtau_link_t line;

  always_comb begin
    line.data  = pattern_q ^ flip_i;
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

  dtau_prbs_count_props u_props (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .seed_i  (seed_i),
      .test_i  (test_i),
      .valid_i (valid_i),
      .flip_i  (flip_i),
      .clear_i (clear_i),
      .status_i(status),
      .pattern_i(pattern_q),
      .check_loaded_i(u_check.loaded_q),
      .check_run_i(u_check.run_q),
      .check_expect_i(u_check.expect_q),
      .check_count1_i(u_check.count1_q),
      .check_count2_i(u_check.count2_q),
      .check_diff_i(u_check.diff_q),
      .check_ones_i(u_check.pop_q)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule

module dtau_tb_prbs_rx
  import dtau_pkg::*;
(
    input  logic        clk_i,
    input  logic        clear_i,   // drops the lock and zeroes the counts
    input  dtau_link_t  link_i,
    output logic        locked_o,
    output int unsigned errors_o,  // bit errors while locked
    output int unsigned words_o,   // words compared while locked
    output int unsigned losses_o
);

  localparam int LockMatches = 8;
  localparam int LossWords = 16;

  logic        [30:0] history;  // bits 31 to 1 of the last word taken
  logic               loaded;
  int unsigned        run_length;
  int unsigned        errored;

  // The sequence b(i) = b(i - 28) ^ b(i - 31), with the 31 bits before the word in history.
  function automatic logic [31:0] predict(logic [30:0] state);
    logic [31:0] word;
    logic        next_bit;
    for (int i = 0; i < 32; i++) begin
      next_bit = state[0] ^ state[3];
      word[i]  = next_bit;
      state    = {next_bit, state[30:1]};
    end
    return word;
  endfunction

  initial begin
    locked_o = 1'b0;
    errors_o = 0;
    words_o = 0;
    losses_o = 0;
    loaded = 1'b0;
    run_length = 0;
    errored = 0;
    history = '0;
  end

  always @(posedge clk_i) begin
    if (clear_i) begin
      locked_o = 1'b0;
      loaded = 1'b0;
      run_length = 0;
      errored = 0;
      errors_o = 0;
      words_o = 0;
      losses_o = 0;
    end else if (link_i.valid === 1'b1) begin
      logic [31:0] expected;
      logic [31:0] seen;
      int          bits;
      expected = predict(history);
      seen     = link_i.data;

      // search, then count while locked
      if (!locked_o) begin
        if (loaded && seen === expected) begin
          run_length++;
          if (run_length == LockMatches) begin
            locked_o = 1'b1;
            errored  = 0;
          end
        end else begin
          run_length = 0;
        end
        loaded  = $isunknown(seen) ? 1'b0 : |seen[31:1];
        history = seen[31:1];
      end else begin
        bits = $isunknown(seen) ? 32 : $countones(expected ^ seen);
        words_o++;
        errors_o += bits;
        errored = (bits > 0) ? errored + 1 : 0;
        history = expected[31:1];
        if (errored == LossWords) begin
          locked_o = 1'b0;
          loaded = 1'b0;
          run_length = 0;
          losses_o++;
        end
      end
    end
  end

endmodule

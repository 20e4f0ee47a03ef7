module dtau_prbs_check_sva (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        test_i,
    input dtau_pkg::dtau_link_t        word_i,
    input logic                        clear_i,
    input dtau_pkg::dtau_prbs_status_t status_o
);

  import dtau_pkg::*;
  import dtau_prbs_ref_pkg::*;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned LockRun = 8;
  localparam int unsigned LossRun = 16;

  // REFERENCE CHECKER
  // Any input here, so the reference predicts from the words it examines
  // and counts against its own generator.
  dtau_prbs_state_e        state_q;
  logic                    loaded_q;
  logic             [ 3:0] run_q;
  logic             [ 4:0] errored_run_q;
  logic             [31:0] expect_q;
  logic                    examine;
  logic                    match;
  logic                    locked;
  logic                    loss;
  logic             [ 5:0] ones;

  assign examine = test_i && word_i.valid;
  assign match   = word_i.data == expect_q;
  assign locked  = examine && (state_q == PrbsLocked);
  assign loss    = locked && !match && (errored_run_q == 5'(LossRun - 1));
  assign ones    = prbs_ref_ones(word_i.data ^ expect_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PrbsOff;
      loaded_q      <= 1'b0;
      run_q         <= '0;
      errored_run_q <= '0;
    end else if (!test_i) begin
      state_q       <= PrbsOff;
      loaded_q      <= 1'b0;
      run_q         <= '0;
      errored_run_q <= '0;
    end else if (state_q == PrbsLocked) begin
      if (examine) expect_q <= prbs_ref_next(expect_q);
      if (loss) begin
        state_q       <= PrbsSearch;
        loaded_q      <= 1'b0;
        run_q         <= '0;
        errored_run_q <= '0;
      end else if (examine) begin
        errored_run_q <= match ? '0 : errored_run_q + 5'd1;
      end
    end else begin
      state_q <= PrbsSearch;
      if (examine && loaded_q && match && run_q == 4'(LockRun - 1)) begin
        state_q       <= PrbsLocked;
        run_q         <= '0;
        errored_run_q <= '0;
        expect_q      <= prbs_ref_next(expect_q);
      end else if (examine && loaded_q && match) begin
        run_q    <= run_q + 4'd1;
        expect_q <= prbs_ref_next(expect_q);
      end else if (examine) begin
        loaded_q <= word_i.data[31:1] != '0;
        run_q    <= '0;
        expect_q <= prbs_ref_next(word_i.data);
      end
    end
  end

  // EXPECTED COUNTS
  // A word examined in cycle u is added on the edge that ends u + 2, unless
  // a clear comes in cycle u or u + 1.
  logic [ 2:1]      counted_q;
  logic [ 2:1][5:0] ones_q;
  logic [ 2:1]      clear_q;
  logic             add;
  logic [32:0]      errors_sum;
  logic [31:0]      errors_q;
  logic [47:0]      words_q;
  logic [ 7:0]      losses_q;

  assign add        = counted_q[2] && !clear_q[2] && !clear_q[1];
  assign errors_sum = {1'b0, errors_q} + 33'(ones_q[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
      clear_q   <= '0;
      errors_q  <= '0;
      words_q   <= '0;
      losses_q  <= '0;
    end else begin
      counted_q <= {counted_q[1], locked};
      clear_q   <= {clear_q[1], clear_i};
      if (clear_i) begin
        errors_q <= add ? 32'(ones_q[2]) : '0;
        words_q  <= 48'(add);
        losses_q <= 8'(loss);
      end else begin
        if (add) begin
          errors_q <= errors_sum[32] ? '1 : errors_sum[31:0];
          if (words_q != '1) words_q <= words_q + 48'd1;
        end
        if (loss && losses_q != '1) losses_q <= losses_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ones_q <= {ones_q[1], ones};
  end

  // CONSTANT INPUT
  // Examined words equal to the one before, in a row.
  logic [31:0] last_word_q;
  logic [ 3:0] constant_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      constant_run_q <= '0;
    end else if (!test_i) begin
      constant_run_q <= '0;
    end else if (examine) begin
      last_word_q <= word_i.data;
      if (constant_run_q == '0 || word_i.data != last_word_q) begin
        constant_run_q <= 4'd1;
      end else if (constant_run_q != '1) begin
        constant_run_q <= constant_run_q + 4'd1;
      end
    end
  end

  // PROPERTIES
  state_as_specified :
  assert property (status_o.state == state_q);

  bit_errors_counted :
  assert property (status_o.errors == errors_q);

  words_counted :
  assert property (status_o.words == words_q);

  losses_counted :
  assert property (status_o.losses == losses_q);

  constant_never_locks :
  assert property ($rose(status_o.state == PrbsLocked) |-> constant_run_q <= 4'(LockRun));

endmodule

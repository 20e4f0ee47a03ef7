module dtau_prbs_count_props (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                        [31:0] seed_i,
    input logic                               test_i,
    input logic                               valid_i,
    input logic                        [31:0] flip_i,
    input logic                               clear_i,
    input dtau_pkg::dtau_prbs_status_t        status_i,
    // Generator and checker registers for the helper invariants
    input logic                        [31:0] pattern_i,
    input logic                               check_loaded_i,
    input logic                        [ 3:0] check_run_i,
    input logic                        [31:0] check_expect_i,
    input logic                               check_count1_i,
    input logic                               check_count2_i,
    input logic                        [31:0] check_diff_i,
    input logic                        [ 5:0] check_ones_i
);

  import dtau_pkg::*;
  import dtau_prbs_ref_pkg::*;

  localparam int unsigned LockRun = 8;
  localparam int unsigned LossRun = 16;

  // REFERENCE LOCK
  // The line carries the pattern with the flips on top, and flips come only
  // in words examined while locked, so in SEARCH a loaded state predicts
  // every word and a locked checker is in step with the generator.
  dtau_prbs_state_e       state_q;
  logic                   loaded_q;
  logic             [3:0] run_q;  // matches in SEARCH
  logic             [4:0] errored_run_q;  // errored words in a row while locked
  logic                   examine;
  logic                   errored;
  logic                   locked;
  logic                   loss;

  assign examine = test_i && valid_i;
  assign errored = flip_i != '0;
  assign locked  = examine && (state_q == PrbsLocked);
  assign loss    = locked && errored && (errored_run_q == 5'(LossRun - 1));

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
      if (loss) begin
        state_q       <= PrbsSearch;
        loaded_q      <= 1'b0;
        run_q         <= '0;
        errored_run_q <= '0;
      end else if (examine) begin
        errored_run_q <= errored ? errored_run_q + 5'd1 : '0;
      end
    end else begin
      state_q <= PrbsSearch;
      if (examine && loaded_q && run_q == 4'(LockRun - 1)) begin
        state_q       <= PrbsLocked;
        run_q         <= '0;
        errored_run_q <= '0;
      end else if (examine && loaded_q) begin
        run_q <= run_q + 4'd1;
      end else if (examine) begin
        loaded_q <= 1'b1;
        run_q    <= '0;
      end
    end
  end

  always_comb begin
    if (!rst_ni) begin
      seed_is_pattern_word : assume (seed_i[31:1] != '0 && prbs_ref_consistent(seed_i));
    end
    if (examine && !locked) begin
      flips_only_under_lock : assume (!errored);
    end
  end

  // EXPECTED COUNTS
  // A word examined in cycle u is added on the edge that ends u + 2, unless
  // a clear comes in cycle u or u + 1. A clear keeps only the add of its
  // own edge, and a lock loss in the clear cycle.
  logic [ 2:1]      counted_q;  // bit d: word examined d cycles ago counted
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

  logic [31:0] flip_q;

  always_ff @(posedge clk_i) begin
    ones_q <= {ones_q[1], prbs_ref_ones(flip_i)};
    flip_q <= flip_i;
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      state_as_specified : assert (status_i.state == state_q);
      bit_errors_counted : assert (status_i.errors == errors_q);
      words_counted : assert (status_i.words == words_q);
      losses_counted : assert (status_i.losses == losses_q);
    end
  end

  // HELPER INVARIANTS
  // They make the counts inductive, so the proof needs no bound.
  always_comb begin
    if (rst_ni) begin
      generator_not_stuck : assert (pattern_i[31:1] != '0);
      runs_in_range : assert (run_q < 4'(LockRun) && errored_run_q < 5'(LossRun));
      loaded_in_step : assert (state_q == PrbsLocked || check_loaded_i == loaded_q);
      run_in_step : assert (check_run_i == (state_q == PrbsLocked ? errored_run_q[3:0] : run_q));
      generator_in_step :
      assert (!(loaded_q || state_q == PrbsLocked) || check_expect_i == pattern_i);
      first_stage_in_step : assert (check_count1_i == (counted_q[1] && !clear_q[1]));
      first_stage_flips : assert (!check_count1_i || check_diff_i == flip_q);
      second_stage_in_step :
      assert (check_count2_i == (counted_q[2] && !clear_q[2] && !clear_q[1]));
      second_stage_ones : assert (!check_count2_i || check_ones_i == ones_q[2]);
    end
  end

endmodule

// PRBS-31 checker of one lane under test, with its error, word and lock-loss counts.
module dtau_prbs_check #(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common module signature, the checker is the same in every build.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        test_i,   // lane under test, register value
    // verilator lint_off UNUSEDSIGNAL
    // The pattern has no frames, so the start of frame is not read.
    input  dtau_pkg::dtau_link_t        word_i,   // the lane's input register
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        clear_i,  // handshake cycle of a status window write
    output dtau_pkg::dtau_prbs_status_t status_o
);

  import dtau_pkg::*;

  localparam int unsigned RunBits = $clog2(PrbsLossRun);
  localparam int unsigned PopBits = $clog2(PrbsWordBits + 1);
  localparam logic [RunBits-1:0] LockAt = RunBits'(PrbsLockRun - 1);
  localparam logic [RunBits-1:0] LossAt = RunBits'(PrbsLossRun - 1);

  dtau_prbs_state_e                         state_q;
  dtau_prbs_state_e                         state_d;
  logic                                     loaded_q;  // SEARCH holds a state to predict from
  logic                                     loaded_d;
  logic             [          RunBits-1:0] run_q;  // matches in SEARCH, errored words in LOCKED
  logic             [          RunBits-1:0] run_d;
  logic             [     PrbsWordBits-1:0] expect_q;  // next word predicted or generated
  logic             [     PrbsWordBits-1:0] expect_d;

  logic             [     PrbsWordBits-1:0] diff_q;
  logic             [          PopBits-1:0] pop_q;
  logic                                     count1_q;  // enables of the popcount and add stages
  logic                                     count2_q;

  logic             [    PrbsErrorBits-1:0] errors_q;
  logic             [PrbsWordCountBits-1:0] words_q;
  logic             [     PrbsLossBits-1:0] losses_q;

  // COMPARE
  logic                                     examine;
  logic             [     PrbsWordBits-1:0] diff;
  logic                                     errored;
  logic                                     count;
  logic                                     loss;
  logic             [     PrbsWordBits-1:0] after_expect;
  logic             [     PrbsWordBits-1:0] after_word;
  logic                                     word_has_state;

  assign examine        = test_i && word_i.valid;
  assign diff           = word_i.data ^ expect_q;
  assign errored        = |diff;
  assign count          = examine && (state_q == PrbsLocked);
  assign loss           = count && errored && (run_q == LossAt);
  assign word_has_state = |word_i.data[PrbsWordBits-1:1];

  // Both successors are formed beside the compare, and the compare only
  // picks one, so the generator step stays off the OR-reduce path.
  assign after_expect   = prbs_next_word(expect_q[PrbsWordBits-1:1]);
  assign after_word     = prbs_next_word(word_i.data[PrbsWordBits-1:1]);

  // STATE
  always_comb begin
    state_d  = state_q;
    loaded_d = loaded_q;
    run_d    = run_q;
    expect_d = expect_q;

    if (!test_i) begin
      state_d  = PrbsOff;
      loaded_d = 1'b0;
      run_d    = '0;
    end else if (state_q == PrbsLocked) begin
      if (word_i.valid) begin
        expect_d = after_expect;
        if (loss) begin
          state_d  = PrbsSearch;
          loaded_d = 1'b0;
          run_d    = '0;
        end else if (errored) begin
          run_d = run_q + RunBits'(1);
        end else begin
          run_d = '0;
        end
      end
    end else begin
      state_d = PrbsSearch;
      if (word_i.valid) begin
        if (loaded_q && !errored) begin
          expect_d = after_expect;
          if (run_q == LockAt) begin
            state_d = PrbsLocked;
            run_d   = '0;
          end else begin
            run_d = run_q + RunBits'(1);
          end
        end else begin
          expect_d = after_word;
          loaded_d = word_has_state;
          run_d    = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= PrbsOff;
      loaded_q <= 1'b0;
      run_q    <= '0;
    end else begin
      state_q  <= state_d;
      loaded_q <= loaded_d;
      run_q    <= run_d;
    end
  end

  // Read only in LOCKED or with a loaded state, so it needs no reset
  always_ff @(posedge clk_i) begin
    expect_q <= expect_d;
  end

  // POPCOUNT AND ADD PIPELINE
  // The fate of a word is fixed at the compare. Its enable travels with it
  // and a clear drops it from either stage, whatever the test bit does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count1_q <= 1'b0;
      count2_q <= 1'b0;
    end else begin
      count1_q <= count && !clear_i;
      count2_q <= count1_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q <= diff;
    pop_q  <= PopBits'($countones(diff_q));
  end

  // COUNTS
  logic [      PrbsErrorBits:0] errors_sum;
  logic [    PrbsErrorBits-1:0] errors_d;
  logic [PrbsWordCountBits-1:0] words_d;
  logic [     PrbsLossBits-1:0] losses_d;

  assign errors_sum = {1'b0, errors_q} + (PrbsErrorBits + 1)'(pop_q);

  // An add on the clear edge is kept, on its own
  always_comb begin
    if (clear_i) begin
      errors_d = count2_q ? PrbsErrorBits'(pop_q) : '0;
      words_d  = PrbsWordCountBits'(count2_q);
      losses_d = PrbsLossBits'(loss);
    end else begin
      errors_d = errors_q;
      words_d  = words_q;
      losses_d = losses_q;
      if (count2_q) begin
        errors_d = errors_sum[PrbsErrorBits] ? '1 : errors_sum[PrbsErrorBits-1:0];
        if (!(&words_q)) words_d = words_q + PrbsWordCountBits'(1);
      end
      if (loss && !(&losses_q)) losses_d = losses_q + PrbsLossBits'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q <= '0;
      words_q  <= '0;
      losses_q <= '0;
    end else begin
      errors_q <= errors_d;
      words_q  <= words_d;
      losses_q <= losses_d;
    end
  end

  assign status_o = '{state: state_q, losses: losses_q, errors: errors_q, words: words_q};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {PrbsOff, PrbsSearch, PrbsLocked});

  a_off_forgets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == PrbsOff) |-> !loaded_q && (run_q == '0));

  a_off_without_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !test_i |=> state_q == PrbsOff);

  a_search_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == PrbsSearch) |-> (run_q <= LockAt) && (loaded_q || (run_q == '0)));

  a_locked_not_stuck :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == PrbsLocked) |-> expect_q[PrbsWordBits-1:1] != '0);

  a_lock_from_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == PrbsLocked) && ($past(
      state_q
  ) != PrbsLocked) |-> $past(
      state_q == PrbsSearch && loaded_q && examine && !errored && run_q == LockAt
  ));

  a_loss_to_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loss |=> (state_q == PrbsSearch) && !loaded_q);

  a_counted_under_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count1_q |-> $past(
      test_i && word_i.valid && state_q == PrbsLocked && !clear_i
  ));

  a_errors_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> errors_q >= $past(errors_q));

  a_words_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> words_q >= $past(words_q));

  a_losses_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> losses_q >= $past(losses_q));

  a_counts_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && !count2_q |=> $stable(
      errors_q
  ) && $stable(
      words_q
  ));

  a_losses_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && !loss |=> $stable(losses_q));

  a_clear_keeps_one_add :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> (words_q <= PrbsWordCountBits'(1)) && (losses_q <= PrbsLossBits'(1))
      && (errors_q <= PrbsErrorBits'(PrbsWordBits)));

  a_errors_saturate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &errors_q && !clear_i |=> &errors_q);

  a_words_saturate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &words_q && !clear_i |=> &words_q);

  a_losses_saturate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &losses_q && !clear_i |=> &losses_q);

  // verilator lint_on SYNCASYNCNET

endmodule

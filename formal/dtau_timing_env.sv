module dtau_timing_env (
    input logic relock_i,
    input logic first_start
);

  // Keeps a relock out of the cycle in which the first release would start,
  // where the bank swaps without a release carrying it.
  always_comb begin
    relock_apart_from_first_release : assume (!(relock_i && first_start));
  end

endmodule

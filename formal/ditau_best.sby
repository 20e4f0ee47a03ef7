# The claim is proved in parts that run side by side: tests, each pair
# result against the pair rule, and the fold of the pair results, which are
# cut free, as fold_parts, the partial of each part, and fold_result, the
# count and the result from the partials. All are bounded to one crossing
# started in cycle 1, the earliest after reset: 11 cycles for tests, up to
# its last fold cycle, and 16 for the fold tasks, up to its result.
[tasks]
tests
fold_parts fold
fold_result fold

[options]
mode bmc
tests: depth 11
fold: depth 16
timeout 1800

[engines]
tests: abc bmc3
fold: smtbmc yices

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_ditau_env.sv dtau_ditau_rule_pkg.sv dtau_ditau_ref.sv dtau_ditau_props.sv dtau_ditau_test_props.sv dtau_ditau_fold_ref.sv dtau_ditau_fold_props.sv --top dtau_formal_reset --top dtau_ditau_env --top dtau_ditau_props --top dtau_ditau_test_props --top dtau_ditau_fold_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv dtau_held_tag.sv dtau_ditau_best.sv dtau_ditau_parts_bind.sv --top dtau_ditau_best
prep -top dtau_ditau_best
chformal -remove dtau_ditau_props
tests: chformal -remove dtau_ditau_fold_props dtau_ditau_test_props/result_on_time
fold_parts: chformal -remove dtau_ditau_test_props
fold_result: chformal -remove dtau_ditau_test_props/t:$check dtau_ditau_test_props/result_on_time %d
fold_parts: chformal -remove dtau_ditau_fold_props/fold_count_of_pairs dtau_ditau_fold_props/result_*
fold_result: chformal -remove dtau_ditau_fold_props/g_part*
fold: cutpoint w:u_ditau.lane_pass_q w:u_ditau.lane_dr2_q w:u_ditau.own_pass_q w:u_ditau.own_dr2_q

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_ditau_env.sv
formal/dtau_ditau_rule_pkg.sv
formal/dtau_ditau_test_props.sv
formal/dtau_ditau_fold_ref.sv
formal/dtau_ditau_fold_props.sv
formal/dtau_ditau_ref.sv
formal/dtau_ditau_props.sv
formal/dtau_ditau_best.sv
formal/dtau_held_tag.sv
formal/dtau_ditau_parts_bind.sv

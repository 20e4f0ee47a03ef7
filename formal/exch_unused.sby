# Bounded to 16 cycles: one crossing started in cycle 1, the earliest after
# reset, up to its result. The pair results of both finders are cut free
# and agree on the own pairs and on the lanes outside the replaced set, as
# the tests part of ditau_best shows they must.
[options]
mode bmc
depth 16
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_ditau_env.sv dtau_exch_unused_props.sv dtau_exch_unused_cut.sv --top dtau_formal_reset --top dtau_ditau_env --top dtau_exch_unused_props --top dtau_exch_unused_cut
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv dtau_held_tag.sv dtau_exch_unused.sv dtau_exch_unused_bind.sv --top dtau_exch_unused
prep -top dtau_exch_unused
cutpoint w:*u_ditau.lane_pass_q w:*u_ditau.lane_dr2_q w:*u_ditau.own_pass_q w:*u_ditau.own_dr2_q

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_ditau_env.sv
formal/dtau_exch_unused_props.sv
formal/dtau_exch_unused_cut.sv
formal/dtau_exch_unused.sv
formal/dtau_held_tag.sv
formal/dtau_exch_unused_bind.sv

# Task finder is bounded to 26 cycles, two crossings 10 cycles apart, the
# first started in cycle 1. Task lanes is bounded to 24 cycles, the result
# of two such crossings, with the lane state cut free so that any lane can
# be UP.
[tasks]
finder
lanes

[options]
mode bmc
finder: depth 26
lanes: depth 24
timeout 1800

[engines]
finder: abc bmc3
lanes: smtbmc bitwuzla

[script]
finder:
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_ditau_env.sv dtau_exch_unused_props.sv --top dtau_formal_reset --top dtau_ditau_env --top dtau_exch_unused_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv dtau_exch_unused.sv --top dtau_exch_unused
prep -top dtau_exch_unused
lanes:
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_exch_lanes_props.sv --top dtau_formal_reset --top dtau_exch_lanes_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv dtau_exch_lanes.sv --top dtau_exch_lanes
prep -top dtau_exch_lanes
cutpoint w:*u_state.state_q
--

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_ditau_env.sv
formal/dtau_exch_unused_props.sv
formal/dtau_exch_unused.sv
formal/dtau_exch_lanes_props.sv
formal/dtau_exch_lanes.sv

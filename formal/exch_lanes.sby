# Bounded to 24 cycles: the results of two crossings 10 cycles apart, the
# first started in cycle 1. The lane state is cut free so that any lane can
# be UP.
[options]
mode bmc
depth 24
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_exch_lanes_props.sv --top dtau_formal_reset --top dtau_exch_lanes_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv dtau_held_tag.sv dtau_exch_lanes.sv --top dtau_exch_lanes
prep -top dtau_exch_lanes
cutpoint w:*u_state.state_q

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_exch_lanes_props.sv
formal/dtau_exch_lanes.sv
formal/dtau_held_tag.sv

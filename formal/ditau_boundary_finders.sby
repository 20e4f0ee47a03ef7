# Two finders, bounded to 11 cycles: one crossing of both regions started
# in cycle 1, the earliest after reset, up to the last fold cycle of its
# pair results.
[options]
mode bmc
depth 11
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_ditau_env.sv dtau_ditau_rule_pkg.sv dtau_ditau_boundary_props.sv --top dtau_formal_reset --top dtau_ditau_env --top dtau_ditau_boundary_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv dtau_held_tag.sv dtau_ditau_boundary.sv --top dtau_ditau_boundary
prep -top dtau_ditau_boundary

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_ditau_env.sv
formal/dtau_ditau_rule_pkg.sv
formal/dtau_ditau_boundary_props.sv
formal/dtau_ditau_boundary.sv
formal/dtau_held_tag.sv

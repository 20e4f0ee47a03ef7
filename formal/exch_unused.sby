# Bounded to 26 cycles: two crossings 10 cycles apart, the first started in
# cycle 1, the earliest after reset, each up to its result.
[options]
mode bmc
depth 26
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_ditau_env.sv dtau_exch_unused_props.sv --top dtau_formal_reset --top dtau_ditau_env --top dtau_exch_unused_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv dtau_exch_unused.sv --top dtau_exch_unused
prep -top dtau_exch_unused

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_ditau_env.sv
formal/dtau_exch_unused_props.sv
formal/dtau_exch_unused.sv

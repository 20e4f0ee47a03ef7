# Bounded to 39 cycles: one crossing whose strobe comes in cycle 1, the
# earliest after reset, up to word 2 of its sums frame.
[options]
mode bmc
depth 39
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_grid_hold_env.sv dtau_sums_ref.sv dtau_sums_et_props.sv --top dtau_formal_reset --top dtau_grid_hold_env --top dtau_sums_et_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv dtau_sums_et.sv --top dtau_sums_et
prep -top dtau_sums_et
cutpoint w:u_energy_sums.jet_sums w:u_energy_sums.jet_sums_valid

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_grid_hold_env.sv
formal/dtau_sums_ref.sv
formal/dtau_sums_et_props.sv
formal/dtau_sums_et.sv

[options]
mode prove
depth 22
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_grid_hold_env.sv dtau_jet_ref.sv dtau_jet_seeds_props.sv --top dtau_formal_reset --top dtau_grid_hold_env --top dtau_jet_seeds_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv dtau_jet_seeds.sv --top dtau_jet_seeds
prep -top dtau_jet_seeds

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_grid_hold_env.sv
formal/dtau_jet_ref.sv
formal/dtau_jet_seeds_props.sv
formal/dtau_jet_seeds.sv

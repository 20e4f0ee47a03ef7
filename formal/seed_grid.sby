[options]
mode prove
depth 3
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_seed_grid_props.sv --top dtau_formal_reset --top dtau_seed_grid_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv dtau_seed_grid.sv --top dtau_seed_grid
prep -top dtau_seed_grid

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_seed_grid_props.sv
formal/dtau_seed_grid.sv

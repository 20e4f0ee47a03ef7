[options]
mode prove
depth 3
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_prbs_ref_pkg.sv dtau_formal_reset.sv dtau_prbs_count_props.sv --top dtau_formal_reset --top dtau_prbs_count_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv dtau_prbs_ref_pkg.sv dtau_prbs_count.sv --top dtau_prbs_count
prep -top dtau_prbs_count

[files]
rtl
formal/dtau_prbs_ref_pkg.sv
formal/dtau_formal_reset.sv
formal/dtau_prbs_count.sv
formal/dtau_prbs_count_props.sv

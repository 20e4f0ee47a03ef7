[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_prbs_constant_props.sv --top dtau_formal_reset --top dtau_prbs_constant_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv dtau_prbs_constant.sv --top dtau_prbs_constant
prep -top dtau_prbs_constant

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_prbs_constant.sv
formal/dtau_prbs_constant_props.sv

[tasks]
port
gap

[options]
port: mode prove
gap: mode bmc
gap: depth 46
timeout 1800

[engines]
port: abc pdr
gap: abc bmc3

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_readout_hold_props.sv dtau_readout_hold_env.sv --top dtau_formal_reset --top dtau_readout_hold_props --top dtau_readout_hold_env
port: read_slang -D DTAU_BUILD_REDUCED --unroll-limit=10000 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_frag_sender.sv dtau_readout_hold_bind.sv dtau_readout_hold_reset_bind.sv --top dtau_frag_sender
port: prep -top dtau_frag_sender
port: chformal -remove dtau_readout_hold_props/no_gap_in_fragment
gap: read_slang -D DTAU_BUILD_REDUCED --unroll-limit=10000 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_derand.sv dtau_readout_hold_bind.sv dtau_readout_hold_env_bind.sv dtau_readout_hold_derand_reset_bind.sv --top dtau_derand
gap: prep -top dtau_derand
gap: cutpoint -blackbox
# port proves the hold for any inputs, and here it would pull in the whole
# data path of the port word.
gap: chformal -remove dtau_readout_hold_props/port_held

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_readout_hold_props.sv
formal/dtau_readout_hold_env.sv
formal/dtau_readout_hold_bind.sv
formal/dtau_readout_hold_env_bind.sv
formal/dtau_readout_hold_reset_bind.sv
formal/dtau_readout_hold_derand_reset_bind.sv

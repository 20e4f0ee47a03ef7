[tasks]
levels
whole

[options]
levels: mode prove
whole: mode bmc
whole: depth 56
timeout 1800

[engines]
levels: abc pdr
whole: abc bmc3

[script]
# The sender is cut in levels and its guarantee is assumed, which whole
# checks to its depth on the sender itself.
levels: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_readout_busy_props.sv dtau_readout_busy_env.sv --top dtau_formal_reset --top dtau_readout_busy_props --top dtau_readout_busy_env
levels: read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p --blackboxed-module dtau_latency_buffer --blackboxed-module dtau_frag_sender rtl/dtau_readout.sv dtau_readout_busy_bind.sv dtau_readout_busy_env_bind.sv --top dtau_readout
whole: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_readout_busy_props.sv dtau_readout_busy_sent_props.sv --top dtau_formal_reset --top dtau_readout_busy_props --top dtau_readout_busy_sent_props
whole: read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p --blackboxed-module dtau_latency_buffer --blackboxed-module dtau_crc32 --blackboxed-module dtau_secded_dec rtl/dtau_readout.sv dtau_readout_busy_bind.sv dtau_readout_busy_sent_bind.sv --top dtau_readout
prep -top dtau_readout
cutpoint -blackbox

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_readout_busy_props.sv
formal/dtau_readout_busy_bind.sv
formal/dtau_readout_busy_env.sv
formal/dtau_readout_busy_env_bind.sv
formal/dtau_readout_busy_sent_props.sv
formal/dtau_readout_busy_sent_bind.sv

[options]
mode bmc
depth 38
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_readout_order_props.sv --top dtau_formal_reset --top dtau_readout_order_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p --blackboxed-module dtau_latency_buffer --blackboxed-module dtau_crc32 --blackboxed-module dtau_secded_dec rtl/dtau_readout.sv dtau_readout_order_bind.sv --top dtau_readout
prep -top dtau_readout
cutpoint -blackbox

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_readout_order_props.sv
formal/dtau_readout_order_bind.sv

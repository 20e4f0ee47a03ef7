[options]
mode bmc
depth 95
timeout 1800

[engines]
abc bmc3

[script]
# Formal only: the reduced build with a latency buffer of D = 2 crossings
# (CfgReducedShortBuffer), so that an L1A at the oldest edge of the recorded
# window, A = D + 5 + q, is within the depth. The RTL takes D from Cfg.
read_slang -D DTAU_BUILD_REDUCED -G Cfg=dtau_pkg::CfgReducedShortBuffer rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_readout_window_props.sv --top dtau_formal_reset --top dtau_readout_window_props
read_slang -D DTAU_BUILD_REDUCED -G Cfg=dtau_pkg::CfgReducedShortBuffer --unroll-limit=10000 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p dtau_readout_window_env.sv dtau_readout_window_bind.sv dtau_readout_window_reset_bind.sv --top dtau_readout_window_env
prep -top dtau_readout_window_env
cutpoint -blackbox
# The occupancies and the encoded row are cut free, so an L1A may meet any
# occupancy and the buffer may store any data.
cutpoint w:u_readout.payload_occupancy w:u_readout.desc_occupancy w:u_readout.u_latency_buffer.write_row

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_readout_window_env.sv
formal/dtau_readout_window_props.sv
formal/dtau_readout_window_bind.sv
formal/dtau_readout_window_reset_bind.sv

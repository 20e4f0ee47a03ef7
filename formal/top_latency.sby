[options]
mode bmc
depth 150
timeout 1800

[engines]
abc bmc3

[script]
# The SECDED coders of the readout word pairs (64 data bits) unroll past
# the frontend's default limit of 4,000 loop iterations.
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_top_latency_props.sv --top dtau_formal_reset --top dtau_top_latency_props
read_slang -D DTAU_BUILD_REDUCED --unroll-limit=10000 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv rtl/dtau_top.sv dtau_top_latency_bind.sv --top dtau_top
prep -top dtau_top

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_top_latency_props.sv
formal/dtau_top_latency_bind.sv

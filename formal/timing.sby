[tasks]
full
relock_apart

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
full: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_timing_props.sv --top dtau_formal_reset --top dtau_timing_props
full: read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_timing.sv dtau_timing_bind.sv --top dtau_timing
relock_apart: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_timing_props.sv dtau_timing_env.sv --top dtau_formal_reset --top dtau_timing_props --top dtau_timing_env
relock_apart: read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_timing.sv dtau_timing_bind.sv dtau_timing_env_bind.sv --top dtau_timing
prep -top dtau_timing

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_timing_props.sv
formal/dtau_timing_bind.sv
formal/dtau_timing_env.sv
formal/dtau_timing_env_bind.sv

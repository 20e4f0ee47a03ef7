# Bounded to 310 cycles: crossings 0 to 26 of a 16-crossing orbit, with the
# good frames starting at crossing 0 or 1.
[options]
mode bmc
depth 310
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_lane_recovery_env.sv --top dtau_formal_reset --top dtau_lane_recovery_env
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv dtau_lane_recovery.sv --top dtau_lane_recovery
prep -top dtau_lane_recovery

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_lane_recovery_env.sv
formal/dtau_lane_recovery.sv

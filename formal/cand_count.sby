# Bounded to 28 cycles: one crossing whose first row leaves in cycle 1,
# the earliest cycle after reset, up to the summary word of its frame.
[options]
mode bmc
depth 28
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_frame_count.sv dtau_cand_count_env.sv dtau_seed_count_props.sv --top dtau_formal_reset --top dtau_cand_count_env --top dtau_seed_count_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv --blackboxed-module dtau_ram_1p dtau_cand_count.sv --top dtau_cand_count
prep -top dtau_cand_count
cutpoint -blackbox
cutpoint w:u_cand_path.cal_lookup_data w:u_cand_path.cal_lookup_sec w:u_cand_path.cal_lookup_ded
cutpoint w:u_cand_path.iso_lookup_data w:u_cand_path.iso_lookup_sec w:u_cand_path.iso_lookup_ded
cutpoint w:u_cand_path.shape_lookup_data w:u_cand_path.shape_lookup_sec w:u_cand_path.shape_lookup_ded
cutpoint w:u_cand_path.hoe_lookup_data w:u_cand_path.hoe_lookup_sec w:u_cand_path.hoe_lookup_ded

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_frame_count.sv
formal/dtau_cand_count_env.sv
formal/dtau_seed_count_props.sv
formal/dtau_cand_count.sv

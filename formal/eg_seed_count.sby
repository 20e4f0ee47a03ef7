# Bounded to 60 cycles: the summary word of a crossing released in cycle 3
# to 5, the earliest after reset. Not in make formal, for its run time.
[options]
mode bmc
depth 60
timeout 900

[engines]
abc bmc3

[script]
# The SECDED coders of the readout word pairs (64 data bits) unroll past
# the frontend's default limit of 4,000 loop iterations.
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_frame_count.sv dtau_grid_seeds.sv dtau_eg_seed_props.sv dtau_seed_count_props.sv dtau_presort_props.sv --top dtau_formal_reset --top dtau_eg_seed_props --top dtau_seed_count_props --top dtau_presort_props
read_slang -D DTAU_BUILD_REDUCED --unroll-limit=10000 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_top.sv dtau_eg_seed_bind.sv --top dtau_top
prep -top dtau_top
chformal -assert2assume dtau_presort_props
cutpoint -blackbox
cutpoint w:pu_et w:pu_valid w:u_row_pipe.veto_survivor w:u_row_pipe.veto_owner
cutpoint w:lane_word w:lane_col_valid
cutpoint w:seed_thr w:ntt_thr w:link_mask w:release_lat w:orbit_len w:relock w:commit_valid w:commit_orbit
cutpoint w:u_cand_path.cal_lookup_data w:u_cand_path.cal_lookup_sec w:u_cand_path.cal_lookup_ded
cutpoint w:u_cand_path.iso_lookup_data w:u_cand_path.iso_lookup_sec w:u_cand_path.iso_lookup_ded
cutpoint w:u_cand_path.shape_lookup_data w:u_cand_path.shape_lookup_sec w:u_cand_path.shape_lookup_ded
cutpoint w:u_cand_path.hoe_lookup_data w:u_cand_path.hoe_lookup_sec w:u_cand_path.hoe_lookup_ded
cutpoint w:jet_row_valid w:jet_row_index w:jet_row w:jet_xing

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_frame_count.sv
formal/dtau_grid_seeds.sv
formal/dtau_eg_seed_props.sv
formal/dtau_seed_count_props.sv
formal/dtau_presort_props.sv
formal/dtau_eg_seed_bind.sv

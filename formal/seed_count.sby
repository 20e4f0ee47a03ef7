[tasks]
presort
rows

[options]
presort: mode prove
rows: mode bmc
rows: depth 46
timeout 1800

[engines]
presort: abc pdr
rows: abc bmc3

[script]
# The SECDED coders of the readout word pairs (64 data bits) unroll past
# the frontend's default limit of 4,000 loop iterations.
rows: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_grid_seeds.sv dtau_row_count_props.sv dtau_row_contract_props.sv dtau_presort_props.sv --top dtau_formal_reset --top dtau_row_count_props --top dtau_row_contract_props --top dtau_presort_props
rows: read_slang -D DTAU_BUILD_REDUCED --unroll-limit=10000 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_top.sv dtau_row_count_bind.sv --top dtau_top
presort: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_presort_props.sv --top dtau_formal_reset --top dtau_presort_props
presort: read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_seed_finder.sv dtau_presort_bind.sv --top dtau_seed_finder
presort: prep -top dtau_seed_finder
rows: prep -top dtau_top
rows: chformal -assert2assume dtau_presort_props
rows: cutpoint -blackbox
rows: cutpoint w:pu_et w:pu_valid w:u_row_pipe.veto_survivor w:u_row_pipe.veto_owner
rows: cutpoint w:lane_word w:lane_col_valid
rows: cutpoint w:seed_thr w:ntt_thr w:link_mask w:release_lat w:orbit_len w:relock w:commit_valid w:commit_orbit

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_grid_seeds.sv
formal/dtau_row_count_props.sv
formal/dtau_row_contract_props.sv
formal/dtau_presort_props.sv
formal/dtau_presort_bind.sv
formal/dtau_row_count_bind.sv

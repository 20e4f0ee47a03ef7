# Bounded to 40 cycles: one crossing whose strobe comes in cycle 1, the
# earliest after reset, up to the summary word of its jet frame. The seed
# lemma of jet_seeds is assumed, as in jet_count.
[options]
mode bmc
depth 40
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_frame_count.sv dtau_grid_hold_env.sv dtau_jet_ref.sv dtau_jet_seeds_props.sv dtau_jet_count_props.sv dtau_jet_conserve_props.sv --top dtau_formal_reset --top dtau_grid_hold_env --top dtau_jet_seeds_props --top dtau_jet_count_props --top dtau_jet_conserve_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv --blackboxed-module dtau_ram_1p dtau_jet_count.sv --top dtau_jet_count
prep -top dtau_jet_count
chformal -assert2assume dtau_jet_seeds_props
chformal -remove dtau_jet_count_props
cutpoint -blackbox

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_frame_count.sv
formal/dtau_grid_hold_env.sv
formal/dtau_jet_ref.sv
formal/dtau_jet_seeds_props.sv
formal/dtau_jet_count_props.sv
formal/dtau_jet_conserve_props.sv
formal/dtau_jet_count.sv

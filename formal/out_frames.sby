[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_prbs_ref_pkg.sv dtau_formal_reset.sv dtau_out_frames_props.sv --top dtau_formal_reset --top dtau_out_frames_props
read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv dtau_out_frames.sv --top dtau_out_frames
prep -top dtau_out_frames

[files]
rtl
formal/dtau_prbs_ref_pkg.sv
formal/dtau_formal_reset.sv
formal/dtau_out_frames.sv
formal/dtau_out_frames_props.sv

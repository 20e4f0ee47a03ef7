[tasks]
crossings top
sums top
ditau top
cal_lut
iso_lut
shape_lut
hoe_lut
jet_lut

[options]
crossings: mode bmc
crossings: depth 60
sums: mode bmc
sums: depth 60
ditau: mode bmc
ditau: depth 80
cal_lut: mode prove
iso_lut: mode prove
shape_lut: mode prove
hoe_lut: mode prove
jet_lut: mode prove
timeout 1800

[engines]
crossings: abc bmc3
sums: abc bmc3
ditau: abc bmc3
cal_lut: abc pdr
iso_lut: abc pdr
shape_lut: abc pdr
hoe_lut: abc pdr
jet_lut: abc pdr

[script]
# The SECDED coders of the readout word pairs (64 data bits) unroll past
# the frontend's default limit of 4,000 loop iterations.
top: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_bank_props.sv --top dtau_formal_reset --top dtau_bank_props
top: read_slang -D DTAU_BUILD_REDUCED --unroll-limit=10000 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_top.sv dtau_bank_bind.sv --top dtau_top
top: prep -top dtau_top
top: cutpoint -blackbox
top: cutpoint w:u_cand_path.cal_lookup_addr w:u_cand_path.iso_lookup_addr
top: cutpoint w:u_cand_path.shape_lookup_addr w:u_cand_path.hoe_lookup_addr
top: cutpoint w:u_jet_path.lookup_addr
# The jet and energy sums reads and the pair rule have tasks of their own,
# so the three sets run side by side.
crossings: select -set sums dtau_bank_props/*jet_* dtau_bank_props/*sum_* dtau_bank_props/*coef_* dtau_bank_props/*ht_*
crossings: select -set ditau dtau_bank_props/*ditau_*
crossings: chformal -remove @sums @ditau
sums: select -set sums dtau_bank_props/*jet_* dtau_bank_props/*sum_* dtau_bank_props/*coef_* dtau_bank_props/*ht_*
sums: chformal -remove dtau_bank_props/t:$check @sums %d
ditau: select -set ditau dtau_bank_props/*ditau_*
ditau: chformal -remove dtau_bank_props/t:$check @ditau %d
cal_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=256 -G Width=10 -G Ports=2 -G Default=256 rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_lut_bank_props.sv --top dtau_formal_reset --top dtau_lut_bank_props
cal_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=256 -G Width=10 -G Ports=2 -G Default=256 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_lut.sv dtau_lut_bank_bind.sv --top dtau_lut
cal_lut: prep -top dtau_lut
cal_lut: cutpoint -blackbox
iso_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=512 -G Width=18 -G Ports=2 -G Default=0 rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_lut_bank_props.sv --top dtau_formal_reset --top dtau_lut_bank_props
iso_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=512 -G Width=18 -G Ports=2 -G Default=0 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_lut.sv dtau_lut_bank_bind.sv --top dtau_lut
iso_lut: prep -top dtau_lut
iso_lut: cutpoint -blackbox
shape_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=512 -G Width=32 -G Ports=2 -G Default=0 rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_lut_bank_props.sv --top dtau_formal_reset --top dtau_lut_bank_props
shape_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=512 -G Width=32 -G Ports=2 -G Default=0 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_lut.sv dtau_lut_bank_bind.sv --top dtau_lut
shape_lut: prep -top dtau_lut
shape_lut: cutpoint -blackbox
hoe_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=64 -G Width=16 -G Ports=2 -G Default=0 rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_lut_bank_props.sv --top dtau_formal_reset --top dtau_lut_bank_props
hoe_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=64 -G Width=16 -G Ports=2 -G Default=0 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_lut.sv dtau_lut_bank_bind.sv --top dtau_lut
hoe_lut: prep -top dtau_lut
hoe_lut: cutpoint -blackbox
jet_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=64 -G Width=20 -G Ports=2 -G Default=262400 rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_lut_bank_props.sv --top dtau_formal_reset --top dtau_lut_bank_props
jet_lut: read_slang -D DTAU_BUILD_REDUCED -G Words=64 -G Width=20 -G Ports=2 -G Default=262400 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_ram_1p rtl/dtau_lut.sv dtau_lut_bank_bind.sv --top dtau_lut
jet_lut: prep -top dtau_lut
jet_lut: cutpoint -blackbox

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_bank_props.sv
formal/dtau_lut_bank_props.sv
formal/dtau_bank_bind.sv
formal/dtau_lut_bank_bind.sv

[tasks]
input
exchange

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
input: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_lane_test_hold_props.sv --top dtau_formal_reset --top dtau_lane_test_hold_props
input: read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_link_rx --blackboxed-module dtau_deskew dtau_lane_test_hold.sv --top dtau_lane_test_hold
input: prep -top dtau_lane_test_hold
exchange: read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_exch_test_hold_props.sv --top dtau_formal_reset --top dtau_exch_test_hold_props
exchange: read_slang -D DTAU_BUILD_REDUCED --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv --blackboxed-module dtau_crc32 dtau_exch_test_hold.sv --top dtau_exch_test_hold
exchange: prep -top dtau_exch_test_hold
# The input lane's receiver and elastic buffer and the exchange lane's CRC
# are cut, so the state machines see any window, anchor and frame class.
cutpoint -blackbox

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_lane_test_hold.sv
formal/dtau_lane_test_hold_props.sv
formal/dtau_exch_test_hold.sv
formal/dtau_exch_test_hold_props.sv

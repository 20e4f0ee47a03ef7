[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_formal_reset.sv dtau_top_pins_props.sv --top dtau_formal_reset --top dtau_top_pins_props
read_slang -D DTAU_BUILD_REDUCED --unroll-limit=10000 --ignore-assertions -y rtl -Y .sv rtl/dtau_pkg.sv rtl/dtau_cand_pkg.sv rtl/dtau_top.sv dtau_top_pins_bind.sv --top dtau_top
prep -top dtau_top
# The framer words are cut free. top_latency checks their word 0 timing at
# the taps, and here the pins must follow the taps for any words.
cutpoint w:tx_next

[files]
rtl
formal/dtau_formal_reset.sv
formal/dtau_top_pins_props.sv
formal/dtau_top_pins_bind.sv

[tasks]
width8
width10
width16
width18
width32

[options]
mode prove
width32: depth 1
timeout 1800

[engines]
~width32: abc pdr
width32: smtbmc bitwuzla

[script]
width8: read_slang -D DTAU_BUILD_REDUCED -G DataBits=8 -y rtl -Y .sv rtl/dtau_pkg.sv dtau_secded_check.sv --top dtau_secded_check
width10: read_slang -D DTAU_BUILD_REDUCED -G DataBits=10 -y rtl -Y .sv rtl/dtau_pkg.sv dtau_secded_check.sv --top dtau_secded_check
width16: read_slang -D DTAU_BUILD_REDUCED -G DataBits=16 -y rtl -Y .sv rtl/dtau_pkg.sv dtau_secded_check.sv --top dtau_secded_check
width18: read_slang -D DTAU_BUILD_REDUCED -G DataBits=18 -y rtl -Y .sv rtl/dtau_pkg.sv dtau_secded_check.sv --top dtau_secded_check
width32: read_slang -D DTAU_BUILD_REDUCED -G DataBits=32 -y rtl -Y .sv rtl/dtau_pkg.sv dtau_secded_check.sv --top dtau_secded_check
prep -top dtau_secded_check

[files]
rtl
formal/dtau_secded_check.sv

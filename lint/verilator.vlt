`verilator_config

// The package holds the constants of all three builds, and no build reads
// every one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/dtau_pkg.sv"

// The size functions take the whole configuration struct and read a few of
// its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dtau_pkg.sv" -match "*function variable*cfg*"

# The pair rule of the reference, as each region applies it, finds each
# boundary pair once, for any two taus in the core and any rule. The rule
# has no state, so the proof is unbounded.
[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D DTAU_BUILD_REDUCED rtl/dtau_pkg.sv dtau_ditau_rule_pkg.sv dtau_ditau_boundary_rule.sv --top dtau_ditau_boundary_rule
prep -top dtau_ditau_boundary_rule

[files]
rtl
formal/dtau_ditau_rule_pkg.sv
formal/dtau_ditau_boundary_rule.sv

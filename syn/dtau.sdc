# CLOCK, PORTS, DRIVE AND LOAD
# The router reads a copy of this file, so the folder of the shared
# constraints comes from DTAU_SDC_DIR, which the Makefile exports.
source [file join $::env(DTAU_SDC_DIR) dtau_common.sdc]

# RESET EXCEPTION
# rst_ni is asynchronous at the top and reaches only the clear pins of the
# reset synchronizer, so every path from it is false. The release from the
# synchronizer's last flop to every other clear and set pin is still timed,
# as recovery and removal. The layout of the reduced top checks it at both
# corners. Synthesis reports it as well, but leaves the reset net
# unbuffered, so its figures are no check. The unit layouts read
# dtau_unit.sdc, which has no such false path.
set_false_path -from [get_ports rst_ni]

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts $report "setup_slack $corner [sta::worst_slack -max -corner $corner]"
  puts $report "hold_slack $corner [sta::worst_slack -min -corner $corner]"
}

# ROUTING
# A net with two or more pins and no wire is open.
set signal_nets 0
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "open_nets $open_nets"
close $report

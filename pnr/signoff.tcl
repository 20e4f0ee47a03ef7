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

# CLEAR AND SET PINS
# A pin tied to a constant has no check and is left out. A pin that a signal
# drives and no check reaches is untimed, and its name is written.
set tied_nets [dict create]
set clear_pins {}
set untimed_pins {}
foreach pin [all_registers -async_pins] {
  set net [get_property $pin net]
  if {$net eq ""} {
    continue
  }
  set net_name [get_full_name $net]
  if {![dict exists $tied_nets $net_name]} {
    set tied 0
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      if {[string match TIE* [get_property [get_property $driver instance] ref_name]]} {
        set tied 1
      }
    }
    dict set tied_nets $net_name $tied
  }
  if {[dict get $tied_nets $net_name]} {
    continue
  }
  lappend clear_pins $pin
  if {[get_property $pin slack_max] eq "INF" && [get_property $pin slack_min] eq "INF"} {
    lappend untimed_pins [get_full_name $pin]
  }
}
puts $report "clear_pins [llength $clear_pins]"
puts $report "untimed_clear_pins [llength $untimed_pins]"
foreach name [lrange $untimed_pins 0 19] {
  puts $report "untimed_clear_pin $name"
}

# RECOVERY AND REMOVAL PER CORNER
# A corner without a timed clear pin gets none, never a number.
foreach corner $::env(CORNERS) {
  foreach {kind delay} {recovery max removal min} {
    set slack none
    if {[llength $clear_pins] > 0} {
      set ends [find_timing_paths -path_delay $delay -to $clear_pins -corner $corner \
        -group_path_count 1 -sort_by_slack]
      if {[llength $ends] > 0} {
        set slack [get_property [lindex $ends 0] slack]
      }
    }
    puts $report "${kind}_slack $corner $slack"
  }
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

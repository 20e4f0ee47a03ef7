source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

sta::redirect_file_begin $::env(REPORTS_DIR)/paths.rpt

# WORST ENDPOINTS AND PATHS PER CORNER
foreach corner $::env(CORNERS) {
  puts "=== setup $corner"
  report_checks -corner $corner -path_delay max -group_path_count 40 -endpoint_path_count 1 \
    -format end
  report_checks -corner $corner -path_delay max -fields {fanout cap slew} -digits 1
  puts "=== hold $corner"
  report_checks -corner $corner -path_delay min -group_path_count 10 -endpoint_path_count 1 \
    -format end
  report_checks -corner $corner -path_delay min -fields {fanout cap slew} -digits 1
}

# RESET RELEASE PER CORNER
set clear_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {kind delay} {recovery max removal min} {
    puts "=== $kind $corner"
    if {[llength $clear_pins] == 0} {
      puts "no clear or set pin"
    } else {
      report_checks -corner $corner -path_delay $delay -to $clear_pins -fields {fanout cap slew} \
        -digits 1
    }
  }
}

# BETWEEN REGISTERS
puts "=== setup WC, register to register"
report_checks -corner WC -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -digits 1

# NEXT WORDS OF THE FRAMERS
set next_words [get_ports -quiet tx_next_o*]
if {[llength $next_words] > 0} {
  puts "=== setup WC, framer next words"
  report_checks -corner WC -path_delay max -to $next_words -digits 1
}

sta::redirect_file_end

# CLOCK
# Times are in ps and loads in fF, the units of the ASAP7 libraries.
set clock_period 2500.0
create_clock -name clk -period $clock_period [get_ports clk_i]
set setup_uncertainty 100.0
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# PORT DELAYS
# Half the cycle goes to the logic beyond each port, so that two units that
# are built apart still meet the clock together.
set port_budget [expr {0.5 * $clock_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -clock clk -max $port_budget $data_inputs
set_input_delay -clock clk -min 50.0 $data_inputs

# The negative minimum is the hold time of the receiving flop.
set_output_delay -clock clk -max $port_budget [all_outputs]
set_output_delay -clock clk -min -20.0 [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

source [file join [file dirname [info script]] fly_top_budget.tcl]

create_clock -name clk -period $clk_period [get_ports clk]
# setup keeps the layout reserve beyond the clock's own uncertainty, as for the controller
set_clock_uncertainty -setup [expr {$setup_uncertainty + $layout_reserve}] [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# ports, the two resets included as synchronous data inputs
set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_max_delay -clock clk $in_ports
set_input_delay -min $port_min_delay -clock clk $in_ports
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

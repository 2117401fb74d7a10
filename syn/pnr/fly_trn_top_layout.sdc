# the flow runs a copy of this file, so the budgets are found from the design folder
source [file join $::env(DESIGN_DIR) .. fly_top_budget.tcl]

create_clock -name clk -period $clk_period [get_ports clk]

# the controller and the phy registers sit on this block's clock tree, so a virtual clock
# that follows the tree times the ports, as for the controller's layout
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_ports}]

# ports, the two resets included as synchronous data inputs
set in_ports [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_max_delay -clock clk_ports $in_ports
set_input_delay -min $port_min_delay -clock clk_ports $in_ports
set_output_delay -max $port_max_delay -clock clk_ports [all_outputs]
set_output_delay -min $port_min_delay -clock clk_ports [all_outputs]

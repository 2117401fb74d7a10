# the flow runs a copy of this file, so the budgets are found from the design folder
source [file join $::env(DESIGN_DIR) .. fly_top_budget.tcl]

create_clock -name clk -period $clk_period [get_ports clk]

# the soc interconnect and the phy sit on the same clock tree as this block, so their
# registers are modeled by a virtual clock whose latency follows this block's tree, to
# avoid charging the tree's insertion delay to the hold of inputs and the setup of outputs
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_ports}]

# ports
set in_ports [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $port_max_delay -clock clk_ports $in_ports
set_input_delay -min $port_min_delay -clock clk_ports $in_ports
set_output_delay -max $port_max_delay -clock clk_ports [all_outputs]
set_output_delay -min $port_min_delay -clock clk_ports [all_outputs]

# the reset is a synchronous data input with its own distribution tree
set_input_delay -max $port_max_delay -clock clk_ports [get_ports rst_n]
set_input_delay -min $port_min_delay -clock clk_ports [get_ports rst_n]

source [file join [file dirname [info script]] .. fly_top_budget.tcl]

create_clock -name clk -period $clk_period [get_ports clk]
# the netlists carry no wires, so setup keeps the layout reserve as in synthesis
set_clock_uncertainty -setup [expr {$setup_uncertainty + $layout_reserve}] [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# soc resets
set_input_delay -max $port_max_delay -clock clk [get_ports {rst_n trn_rst_n}]
set_input_delay -min $port_min_delay -clock clk [get_ports {rst_n trn_rst_n}]

# phy ports of the training unit
set phy_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n trn_rst_n}]]
set_input_delay -max $phy_share_phy -clock clk $phy_inputs
set_input_delay -min $port_min_delay -clock clk $phy_inputs
set_output_delay -max $phy_share_phy -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

# port drive, load and transitions
set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin [delete_from_list [all_inputs] [get_ports clk]]
set_load $port_load [all_outputs]
set_max_transition $max_transition [current_design]

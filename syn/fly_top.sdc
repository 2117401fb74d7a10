source [file join [file dirname [info script]] fly_top_budget.tcl]

create_clock -name clk -period $clk_period [get_ports clk]
# setup keeps the layout reserve beyond the clock's own uncertainty, so that a synthesis
# estimate meeting this clock leaves that margin at the full period
set_clock_uncertainty -setup [expr {$setup_uncertainty + $layout_reserve}] [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# the training unit's and the phy's registers sit on this block's clock tree, so a virtual
# clock times the phy ports from the registers' edge, as the budget is measured
create_clock -name clk_phy -period $clk_period
set_clock_uncertainty -setup [expr {$setup_uncertainty + $layout_reserve}] [get_clocks clk_phy]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_phy]

# soc ports, the reset included as a synchronous data input with its own distribution tree
set phy_inputs [delete_from_list [get_ports phy_*] [all_outputs]]
set phy_outputs [delete_from_list [get_ports {phy_* dram_reset_n}] [all_inputs]]
set soc_inputs [delete_from_list [delete_from_list [all_inputs] [get_ports clk]] $phy_inputs]
set soc_outputs [delete_from_list [all_outputs] $phy_outputs]
set_input_delay -max $port_max_delay -clock clk $soc_inputs
set_input_delay -min $port_min_delay -clock clk $soc_inputs
set_output_delay -max $port_max_delay -clock clk $soc_outputs
set_output_delay -min $port_min_delay -clock clk $soc_outputs

# phy ports, the training unit and the phy beyond them
set_input_delay -max [expr {$clk_period - $phy_share_controller}] -clock clk_phy $phy_inputs
set_input_delay -min $port_min_delay -clock clk_phy $phy_inputs
set_output_delay -max [expr {$clk_period - $phy_share_controller}] -clock clk_phy $phy_outputs
set_output_delay -min $port_min_delay -clock clk_phy $phy_outputs

# port drive, load and transitions
set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin [delete_from_list [all_inputs] [get_ports clk]]
set_load $port_load [all_outputs]
set_max_transition $max_transition [current_design]

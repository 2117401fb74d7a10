# the flow runs a copy of this file, so the budgets are found from the design folder
source [file join $::env(DESIGN_DIR) .. fly_top_budget.tcl]

create_clock -name clk -period $clk_period [get_ports clk]

# the soc interconnect, the training unit and the phy sit on the same clock tree as this
# block, so their registers are modeled by a virtual clock whose latency follows this block's
# tree, to avoid charging the tree's insertion delay to the hold of inputs and the setup of
# outputs
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_ports}]

# soc ports, the reset included as a synchronous data input with its own distribution tree
set phy_inputs [delete_from_list [get_ports phy_*] [all_outputs]]
set phy_outputs [delete_from_list [get_ports {phy_* dram_reset_n}] [all_inputs]]
set soc_inputs [delete_from_list [delete_from_list [all_inputs] [get_ports clk]] $phy_inputs]
set soc_outputs [delete_from_list [all_outputs] $phy_outputs]
set_input_delay -max $port_max_delay -clock clk_ports $soc_inputs
set_input_delay -min $port_min_delay -clock clk_ports $soc_inputs
set_output_delay -max $port_max_delay -clock clk_ports $soc_outputs
set_output_delay -min $port_min_delay -clock clk_ports $soc_outputs

# phy ports, the training unit and the phy beyond them
set_input_delay -max [expr {$clk_period - $phy_share_controller}] -clock clk_ports $phy_inputs
set_input_delay -min $port_min_delay -clock clk_ports $phy_inputs
set_output_delay -max [expr {$clk_period - $phy_share_controller}] -clock clk_ports $phy_outputs
set_output_delay -min $port_min_delay -clock clk_ports $phy_outputs

# port-to-port paths run between registers of the neighbours, whose skew the uncertainty
# covers, so they are timed without the port clock's latency, which follows this block's
# tree. the exception drops the uncertainty along with the latency, so its limits hold it
set through_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_max_delay -ignore_clock_latency -from $through_inputs -to [all_outputs] [expr {$clk_period - $setup_uncertainty}]
set_min_delay -ignore_clock_latency -from $through_inputs -to [all_outputs] $hold_uncertainty

# port drive, load and transitions
set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin [delete_from_list [all_inputs] [get_ports clk]]
set_load $port_load [all_outputs]
set_max_transition $max_transition [current_design]

# the flow runs a copy of this file, so the budgets are found from the design folder
source [file join $::env(DESIGN_DIR) .. fly_top_budget.tcl]

create_clock -name clk -period $clk_period [get_ports clk]

# the controller and the phy registers sit on this block's clock tree, so a virtual clock
# that follows the tree times the ports, as for the controller's layout
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_ports}]

# port groups
set controller_inputs [delete_from_list [delete_from_list [get_ports mc_*] [get_ports mc_rst_n]] [all_outputs]]
set controller_outputs [delete_from_list [get_ports mc_*] [all_inputs]]
set mission_inputs [delete_from_list [get_ports phy_rddata*] [all_outputs]]
set mission_outputs [get_ports {phy_cmd* phy_prim* phy_cs* phy_bank* phy_row* phy_col* phy_ma* phy_op*
  phy_wrdata* phy_rddata_en*}]
set mission_outputs [delete_from_list $mission_outputs [get_ports phy_*_code]]
set other_inputs [delete_from_list [delete_from_list [all_inputs] [get_ports clk]] $controller_inputs]
set other_inputs [delete_from_list $other_inputs $mission_inputs]
set other_outputs [delete_from_list [delete_from_list [all_outputs] $controller_outputs] $mission_outputs]

# soc ports, the two resets as synchronous data inputs, and the phy's codes, samples, votes
# and pll handshake, each with 30% of the cycle
set_input_delay -max $port_max_delay -clock clk_ports $other_inputs
set_input_delay -min $port_min_delay -clock clk_ports $other_inputs
set_output_delay -max $port_max_delay -clock clk_ports $other_outputs
set_output_delay -min $port_min_delay -clock clk_ports $other_outputs

# phy interface, the controller on one side and the phy on the other
set_input_delay -max $phy_share_controller -clock clk_ports $controller_inputs
set_input_delay -min $port_min_delay -clock clk_ports $controller_inputs
set_output_delay -max $phy_share_controller -clock clk_ports $controller_outputs
set_output_delay -min $port_min_delay -clock clk_ports $controller_outputs
set_input_delay -max $phy_share_phy -clock clk_ports $mission_inputs
set_input_delay -min $port_min_delay -clock clk_ports $mission_inputs
set_output_delay -max $phy_share_phy -clock clk_ports $mission_outputs
set_output_delay -min $port_min_delay -clock clk_ports $mission_outputs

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

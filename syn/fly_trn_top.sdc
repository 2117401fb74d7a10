source [file join [file dirname [info script]] fly_top_budget.tcl]

create_clock -name clk -period $clk_period [get_ports clk]
# setup keeps the layout reserve beyond the clock's own uncertainty, as for the controller
set_clock_uncertainty -setup [expr {$setup_uncertainty + $layout_reserve}] [get_clocks clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# the controller's and the phy's registers sit on this block's clock tree, so a virtual
# clock times the ports of the phy interface from the registers' edge, as for the controller
create_clock -name clk_phy -period $clk_period
set_clock_uncertainty -setup [expr {$setup_uncertainty + $layout_reserve}] [get_clocks clk_phy]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_phy]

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
set_input_delay -max $port_max_delay -clock clk $other_inputs
set_input_delay -min $port_min_delay -clock clk $other_inputs
set_output_delay -max $port_max_delay -clock clk $other_outputs
set_output_delay -min $port_min_delay -clock clk $other_outputs

# phy interface, the controller on one side and the phy on the other
set_input_delay -max $phy_share_controller -clock clk_phy $controller_inputs
set_input_delay -min $port_min_delay -clock clk_phy $controller_inputs
set_output_delay -max $phy_share_controller -clock clk_phy $controller_outputs
set_output_delay -min $port_min_delay -clock clk_phy $controller_outputs
set_input_delay -max $phy_share_phy -clock clk_phy $mission_inputs
set_input_delay -min $port_min_delay -clock clk_phy $mission_inputs
set_output_delay -max $phy_share_phy -clock clk_phy $mission_outputs
set_output_delay -min $port_min_delay -clock clk_phy $mission_outputs

# port drive, load and transitions
set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin [delete_from_list [all_inputs] [get_ports clk]]
set_load $port_load [all_outputs]
set_max_transition $max_transition [current_design]

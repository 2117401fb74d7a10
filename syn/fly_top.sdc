# 533 MHz controller clock, times in picoseconds
set clk_period 1875
create_clock -name clk -period $clk_period [get_ports clk]
# setup keeps 150 ps beyond the clock's own 50 ps for placement and routing, so that the
# synthesis estimate meeting this clock leaves that margin at 1875 ps
set_clock_uncertainty -setup 200 [get_clocks clk]
set_clock_uncertainty -hold 50 [get_clocks clk]

# the soc interconnect and the phy register their sides, so each port gets 30% of the cycle
set in_ports [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk $in_ports
set_input_delay -min 20 -clock clk $in_ports
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# the reset is a synchronous data input with its own distribution tree
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk [get_ports rst_n]
set_input_delay -min 20 -clock clk [get_ports rst_n]

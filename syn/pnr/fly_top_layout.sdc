# layout constraints, the budgets of syn/fly_top.sdc with the ports on a virtual clock
set clk_period 1875
create_clock -name clk -period $clk_period [get_ports clk]

# the soc interconnect and the phy sit on the same clock tree as this block, so their
# registers are modeled by a virtual clock whose latency follows this block's tree, to
# avoid charging the tree's insertion delay to the hold of inputs and the setup of outputs
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# each port gets 30% of the cycle, as in synthesis
set in_ports [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_ports $in_ports
set_input_delay -min 20 -clock clk_ports $in_ports
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_ports [all_outputs]
set_output_delay -min 20 -clock clk_ports [all_outputs]

# the reset is a synchronous data input with its own distribution tree
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_ports [get_ports rst_n]
set_input_delay -min 20 -clock clk_ports [get_ports rst_n]

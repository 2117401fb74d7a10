# 533 MHz controller clock, times in picoseconds
set clk_period 1875

# clock uncertainty after routing, the same for setup and hold
set setup_uncertainty 50
set hold_uncertainty 50

# setup time that synthesis keeps for placement and routing
set layout_reserve 150

# the soc interconnect and the phy register their sides, so each port gets 30% of the cycle
set port_max_delay [expr {0.3 * $clk_period}]
set port_min_delay 20

# 533 MHz controller clock, times in picoseconds
set clk_period 1875

# clock uncertainty after routing
set setup_uncertainty 50
# hold compares two branches of one clock edge, so jitter drops out, and 20 ps is kept for
# the skew variation of the routed tree that the fast corner alone does not model
set hold_uncertainty 20

# setup time that synthesis keeps for placement and routing
set layout_reserve 150

# the soc interconnect and the phy register their sides, so each port gets 30% of the cycle
set port_max_delay [expr {0.3 * $clk_period}]
set port_min_delay 20

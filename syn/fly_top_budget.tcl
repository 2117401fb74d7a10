# 533 MHz controller clock, times in picoseconds
set clk_period 1875

# clock uncertainty after routing, the same for setup and hold
set setup_uncertainty 50
set hold_uncertainty 50

# setup time that synthesis keeps for placement and routing
set layout_reserve 150

# the soc interconnect registers its side, so each of its ports gets 30% of the cycle
set port_max_delay [expr {0.3 * $clk_period}]
set port_min_delay 20

# the phy interface passes the controller, the training unit and the phy in one cycle, each
# way, from register to register on the same clock tree. the unit's share also holds the hold
# buffers of its port-to-port paths
set phy_share_controller 900
set phy_share_unit 525
set phy_share_phy [expr {$clk_period - $phy_share_controller - $phy_share_unit}]

# ports are driven and loaded like those of a neighbouring block of the same library, and a
# tenth of the period bounds every transition, well inside the cells' 320 ps tables
set port_driving_cell BUFx2_ASAP7_75t_R
set port_driving_pin Y
set port_load 4
set max_transition [expr {0.1 * $clk_period}]

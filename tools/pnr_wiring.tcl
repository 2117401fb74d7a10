# opens, dead ends, rings and joints of the routed wires, for the layout report
set faults [check_wiring]
set out [open $::env(REPORTS_DIR)/5_route_wiring.rpt w]
puts $out "wiring faults $faults"
close $out

proc fail { message } {
  puts stderr "chain.tcl: $message"
  exit 1
}

foreach name {CHAIN_LIBS CHAIN_CONTROLLER CHAIN_UNIT CHAIN_REPORTS} {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    fail "$name is not set"
  }
}
foreach netlist [list $::env(CHAIN_CONTROLLER) $::env(CHAIN_UNIT)] {
  if { ![file exists $netlist] } {
    fail "no netlist $netlist"
  }
}

# both netlists under one wrapper
set here [file dirname [file normalize [info script]]]
foreach lib $::env(CHAIN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CHAIN_CONTROLLER)
read_verilog $::env(CHAIN_UNIT)
read_verilog [file join $here fly_chain.v]
link_design fly_chain
read_sdc [file join $here fly_chain.sdc]

# worst setup path of each group of nets between the blocks
set groups {
  command {mc_cmd_valid* mc_cmd[*] mc_cs* mc_bank* mc_row* mc_col* mc_ma* mc_op*}
  write {mc_wrdata_en* mc_wrdata[*] mc_wrdata_mask* mc_rddata_en*}
  read {mc_rddata_valid* mc_rddata[*]}
  handshake {mc_init_* mc_phyupd_*}
}
file mkdir $::env(CHAIN_REPORTS)
set summary [file join $::env(CHAIN_REPORTS) summary.txt]
set path_report [file join $::env(CHAIN_REPORTS) paths.txt]
file delete -force $summary $path_report
set report [open $summary w]
puts $report [format "%-10s %9s  %-60s %s" group slack_ps from to]
set worst ""
dict for {group patterns} $groups {
  set nets [get_nets $patterns]
  if { [llength $nets] == 0 } {
    fail "no net of group $group"
  }
  set paths [find_timing_paths -through $nets -path_delay max -group_path_count 1]
  if { [llength $paths] == 0 } {
    fail "no timed path through group $group"
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  set from [get_full_name [get_property $path startpoint]]
  set to [get_full_name [get_property $path endpoint]]
  puts $report [format "%-10s %9.1f  %-60s %s" $group $slack $from $to]
  if { $worst eq "" || $slack < [lindex $worst 1] } {
    set worst [list $group $slack $from $to]
  }
}

close $report

# latest paths through any of them
report_checks -through [get_nets {mc_*}] -path_delay max -group_path_count 5 -fields {fanout cap slew} > $path_report

lassign $worst group slack from to
if { $slack < 0 } {
  fail [format "negative slack: the %s path from %s to %s misses the clock by %.1f ps" $group $from $to [expr {-$slack}]]
}
puts [format "chain: worst slack %.1f ps, %s path from %s to %s" $slack $group $from $to]

proc corner_figures { out } {
  foreach clock [all_clocks] {
    puts $out "clock [get_name $clock] period [get_property $clock period]"
  }

  foreach corner {WC BC} {
    foreach side {max min} {
      set failing [find_timing_paths -path_delay $side -corner $corner -slack_max 0 \
        -group_path_count 1000000 -endpoint_path_count 1]
      set tns 0.0
      foreach path $failing {
        set tns [expr {$tns + [get_property $path slack]}]
      }
      set worst ""
      foreach path [find_timing_paths -path_delay $side -corner $corner] {
        set slack [get_property $path slack]
        if { $worst eq "" || $slack < $worst } {
          set worst $slack
        }
      }
      if { $worst eq "" } {
        puts $out "corner $corner $side no paths"
      } else {
        puts $out [format "corner %s %s worst_slack %.2f tns %.2f failing %d" \
          $corner $side $worst $tns [llength $failing]]
      }
    }
  }
}

# an error goes into the report, whose reader then fails
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set out [open $corner_report w]
if { [catch { corner_figures $out } message] } {
  puts $out "error $message"
}
close $out

# limiting paths
set path_report $::env(REPORTS_DIR)/6_corners_paths.rpt
report_checks -path_delay max -corner WC -group_path_count 5 > $path_report
report_checks -path_delay min -corner BC -group_path_count 5 >> $path_report

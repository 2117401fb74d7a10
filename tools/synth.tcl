proc fail { message } {
  puts stderr "synth.tcl: $message"
  exit 1
}

proc read_file_list { name } {
  set files {}
  set list [open $name]
  foreach line [split [read $list] "\n"] {
    regsub {(//|#).*} $line {} line
    foreach word $line {
      if { [string match {[-+]*} $word] } {
        fail "$name: only file names are taken, not $word"
      }
      lappend files $word
    }
  }
  close $list
  return $files
}

# options
set libs {}
set dont_use {}
set defines {}
set sdcs {}
set files {}
set top ""
set threads 1
set effort ""
set same_polarity 0
set stages ""
set netlist ""
set stat ""
set reports ""

set words $argv
while { [llength $words] > 0 } {
  set words [lassign $words flag]
  if { $flag eq "--same-polarity" } {
    set same_polarity 1
    continue
  }
  if { [llength $words] == 0 } {
    fail "$flag needs a value"
  }
  set words [lassign $words value]
  switch -exact -- $flag {
    --lib { lappend libs $value }
    --dont-use { lappend dont_use $value }
    -D { lappend defines $value }
    --sdc { lappend sdcs $value }
    -f { lappend files {*}[read_file_list $value] }
    --top { set top $value }
    --threads { set threads $value }
    --effort { set effort $value }
    --stages { set stages $value }
    -o { set netlist $value }
    --stat { set stat $value }
    --reports { set reports $value }
    default { fail "unknown option $flag" }
  }
}
if { $top eq "" || $netlist eq "" || $reports eq "" || [llength $libs] == 0 || [llength $files] == 0 } {
  fail "--top, --lib, -o, --reports and -f are needed"
}

# a run that fails leaves no older result behind
set estimate_report [file join $reports estimate.txt]
set path_report [file join $reports paths.txt]
file mkdir $reports
foreach result [list $netlist $stat $estimate_report $path_report] {
  if { $result ne "" } {
    file delete -force $result
  }
}

# libraries, settings and sources
foreach lib $libs {
  read_liberty $lib
}
foreach pattern $dont_use {
  set_dont_use $pattern
}
set_thread_count $threads
if { $same_polarity } {
  set_design_rules -same_polarity
}
set rtl_options [list -top $top]
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options $files
foreach sdc $sdcs {
  read_sdc $sdc
}

# build and write
set build_options {}
if { $effort ne "" } {
  lappend build_options -effort $effort
}
if { $stages ne "" } {
  lappend build_options -stages $stages
}
synthesize {*}$build_options
write_netlist $netlist
if { $stat ne "" } {
  report_cell_usage > $stat
}

# estimate of the layout, four paths of each kind from or to a port or a register
report_estimate -path_count 4 > $estimate_report

set paths {}
set channel [open $estimate_report]
set path ""
foreach line [split [read $channel] "\n"] {
  if { [regexp {^Path from (\S+) to (\S+): starts at (\S+), arrives at (\S+), is needed at \S+, slack (\S+)$} \
      $line -> from to start arrival slack] } {
    set path [list $slack [expr {$arrival - $start}] -1 $from $to]
    continue
  }
  if { $path eq "" } {
    continue
  }
  if { [string trim $line] eq "" } {
    lappend paths $path
    set path ""
  } elseif { [regexp {^\s+[-0-9.]+\s+[-0-9.]+\s+[-0-9.]+\s+\d+\s+\S+ \(} $line] } {
    # the first cell drives the start: the register or the port's buffer
    lset path 2 [expr {[lindex $path 2] + 1}]
  }
}
if { $path ne "" } {
  lappend paths $path
}
close $channel
if { [llength $paths] == 0 } {
  fail "no path found in $estimate_report"
}

# ten latest paths
set kind_count [dict create]
set kind_fourth [dict create]
set table [open $path_report w]
puts $table [format "%-4s %9s %9s %6s  %-50s %s" rank slack_ps delay_ps levels from to]
set rank 0
foreach path [lrange [lsort -real -index 0 $paths] 0 9] {
  lassign $path slack delay levels from to
  incr rank
  set kind [expr {[string first / $from] < 0 ? "port" : "register"}]-[expr {[string first / $to] < 0 ? "port" : "register"}]
  dict incr kind_count $kind
  if { [dict get $kind_count $kind] == 4 } {
    dict set kind_fourth $kind $rank
  }
  puts $table [format "%-4d %9.1f %9.1f %6d  %-50s %s" $rank $slack $delay $levels $from $to]
}
dict for {kind fourth} $kind_fourth {
  if { $fourth < 10 } {
    puts $table "note: the estimate lists four paths of kind $kind, so a later one of that kind may be missing"
  }
}
close $table

# the clock is met only with no negative slack in the estimate, and a netlist that misses it is removed
lassign [lindex [lsort -real -index 0 $paths] 0] slack delay levels from to
if { $slack < 0 } {
  file delete -force $netlist
  fail [format "negative slack: the estimate misses the clock by %.1f ps on the path from %s to %s (%s)" \
    [expr {-$slack}] $from $to $path_report]
}

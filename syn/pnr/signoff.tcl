# Worst slack per corner and check, and unrouted nets of the routed design

set report [open $::env(REPORTS_DIR)/6_klv_signoff.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [sta::worst_slack -corner $corner $min_max]
    puts $report [format "slack %s %s %.1f" $corner $check $slack]
  }
}

# Recovery and removal of the reset pins, or "none" where no check is timed
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    set path_ends [find_timing_paths -path_group asynchronous -path_delay $min_max \
                     -corner $corner -group_path_count 1]
    if {[llength $path_ends] == 0} {
      puts $report "slack $corner $check none"
    } else {
      puts $report [format "slack %s %s %.1f" $corner $check \
        [get_property [lindex $path_ends 0] slack]]
    }
  }
}

# A signal net with two or more pins and no wire is unrouted
set checked 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr checked
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $report "unrouted [$net getName]"
  }
}
puts $report "nets_checked $checked"
puts $report "nets_unrouted $unrouted"
close $report

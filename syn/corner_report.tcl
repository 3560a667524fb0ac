# CORNER SLACKS AND ROUTING
# The flow's own report gives setup and hold over all corners together, so each corner is
# timed again here on the extracted parasitics, with the worst slacks at the ports apart, and
# nets left without wire are counted.

proc corner_slacks { corner delay } {
  set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach end $ends {
    set total [expr { $total + [$end slack] }]
  }
  set worst [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0]
  if { $worst == "" } {
    error "no timed $delay path at corner $corner"
  }
  return [format "worst_ps %.1f total_ps %.1f failing_ends %d" \
    [expr { [$worst slack] * 1e12 }] [expr { $total * 1e12 }] [llength $ends]]
}

proc port_slack { corner delay direction } {
  if { $direction == "input" } {
    set ports [list -from [all_inputs -no_clocks]]
  } else {
    set ports [list -to [all_outputs]]
  }
  set worst [lindex [find_timing_paths {*}$ports -path_delay $delay -corner $corner \
    -sort_by_slack] 0]
  if { $worst == "" } {
    error "no timed $delay path at the ${direction}s at corner $corner"
  }
  return [format "%.1f" [expr { [$worst slack] * 1e12 }]]
}

proc unrouted_net_count { } {
  set count 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in { POWER GROUND } } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] == "NULL" } {
      incr count
    }
  }
  return $count
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "corner $corner setup [corner_slacks $corner max]"
  puts $report "corner $corner hold [corner_slacks $corner min]"
  set slacks {}
  foreach {delay check} { min hold max setup } {
    foreach direction { input output } {
      lappend slacks ${direction}_$check [port_slack $corner $delay $direction]
    }
  }
  puts $report "corner $corner ports $slacks"
}
puts $report "unrouted_nets [unrouted_net_count]"
close $report

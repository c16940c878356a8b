# worst slack per corner and unrouted nets of the final layout, for make pnr-report

proc worst_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [expr {[[lindex $paths 0] slack] * 1e12}]]
}

proc total_negative_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path $paths {
    set total [expr {$total + [$path slack]}]
  }
  return [format %.1f [expr {$total * 1e12}]]
}

set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup_ws %s setup_tns %s hold_ws %s hold_tns %s" $corner \
    [worst_slack $corner max] [total_negative_slack $corner max] \
    [worst_slack $corner min] [total_negative_slack $corner min]]
}
puts $report end
close $report

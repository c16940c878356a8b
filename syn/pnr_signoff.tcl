# worst slack per corner and unrouted nets of the final layout, for make pnr-report

# The flow defines no path groups, so recovery and removal ends form a group of
# their own and the first end of the wanted kind is the worst of that kind.
proc worst_slack {corner delay async args} {
  foreach path [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack {*}$args] {
    if {([$path check_role] in {recovery removal}) == $async} {
      return [format %.1f [expr {[$path slack] * 1e12}]]
    }
  }
  return none
}

proc total_negative_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path $paths {
    if {[$path check_role] ni {recovery removal}} {
      set total [expr {$total + [$path slack]}]
    }
  }
  return [format %.1f [expr {$total * 1e12}]]
}

# asynchronous pins with a recovery check, which should be every one
proc recovery_pins {corner clears} {
  set checked {}
  foreach path [find_timing_paths -path_delay max -scenes $corner -to $clears \
    -group_path_count [llength $clears] -endpoint_path_count 1] {
    if {[$path check_role] == "recovery"} {
      dict set checked [get_full_name [[$path path] pin]] 1
    }
  }
  return [dict size $checked]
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

# asynchronous set and clear pins not tied off, but for those of u_rst_sync
# that the SDC exempts
set clears {}
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] == "X" && ![string match u_rst_sync?* [get_full_name $pin]]} {
    lappend clears $pin
  }
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"
puts $report "async_pins [llength $clears]"
foreach corner $::env(CORNERS) {
  set recovery none
  set removal none
  set checked 0
  if {[llength $clears] > 0} {
    set recovery [worst_slack $corner max 1 -to $clears]
    set removal [worst_slack $corner min 1 -to $clears]
    set checked [recovery_pins $corner $clears]
  }
  puts $report [format "corner %s setup_ws %s setup_tns %s hold_ws %s hold_tns %s" $corner \
    [worst_slack $corner max 0] [total_negative_slack $corner max] \
    [worst_slack $corner min 0] [total_negative_slack $corner min]]
  puts $report [format "async %s recovery_ws %s removal_ws %s checked_pins %d" $corner \
    $recovery $removal $checked]
}
puts $report end
close $report

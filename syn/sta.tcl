set top $::env(SYN_TOP)
set out $::env(SYN_OUT)

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYN_NETLISTS) {
  read_verilog $netlist
}
link_design $top
read_sdc $::env(SYN_SDC)

# asynchronous set and clear pins, and those not tied off
set async {}
set clears {}
foreach pin [all_registers -async_pins] {
  dict set async $pin 1
  if {[sta::pin_sim_logic_value $pin] == "X"} {
    lappend clears $pin
  }
}

# Groups end at data pins, so recovery and removal ends stay in a group of
# their own. The data pins of the tool include the asynchronous ones.
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*" *]
set storage [concat [all_registers] $macros]
set captures $macros
foreach pin [all_registers -data_pins] {
  if {![dict exists $async $pin]} {
    lappend captures $pin
  }
}
group_path -name in2out -from [all_inputs] -to [all_outputs]
group_path -name in2reg -from [all_inputs] -to $captures
group_path -name reg2out -from $storage -to [all_outputs]

# A search frees the path ends of the previous one, so every slack is read
# before the next search starts. The search gives the worst end of each group,
# and the first of the wanted kind is the worst of that kind.
proc worst_slack_of {delay async args} {
  foreach end [find_timing_paths -path_delay $delay -sort_by_slack {*}$args] {
    if {([$end check_role] in {recovery removal}) == $async} {
      return [format %.1f [expr {[$end slack] * 1e12}]]
    }
  }
  return -
}

proc worst_setup {args} {
  return [worst_slack_of max 0 {*}$args]
}

# cells, area and registers by first-level instance
set cells_of {}
set area_of {}
set storage_of {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
  set name [get_full_name $cell]
  set block (top)
  if {[string first / $name] > 0} {
    set block [lindex [split $name /] 0]
  }
  dict incr cells_of $block
  if {![dict exists $area_of $block]} {
    dict set area_of $block 0.0
  }
  if {$lib_cell != ""} {
    dict set area_of $block [expr {[dict get $area_of $block] + [get_property $lib_cell area]}]
  }
  if {[regexp {^(DFF|ASYNC_DFF|fake)} $ref]} {
    dict lappend storage_of $block $cell
  }
}

set summary [open $out/summary.txt w]
puts $summary "$top, clk_i [format %.0f [get_property [get_clocks clk_i] period]] ps, slow corner"
puts $summary ""
puts $summary "blocks"
puts $summary [format "%-28s %10s %14s %12s" block cells "area (um2)" "setup (ps)"]
foreach block [lsort -dictionary [dict keys $cells_of]] {
  set slack -
  if {[dict exists $storage_of $block]} {
    set slack [worst_setup -to [dict get $storage_of $block]]
  }
  puts $summary [format "%-28s %10d %14.1f %12s" $block [dict get $cells_of $block] \
    [dict get $area_of $block] $slack]
}
puts $summary ""
puts $summary "path groups"
foreach group {clk_i in2reg reg2out in2out} {
  puts $summary [format "%-10s %12s" $group [worst_setup -path_group $group]]
}
puts $summary [format "%-10s %12s" hold [worst_slack_of min 0]]
if {[llength $clears] > 0} {
  set recovery [worst_slack_of max 1 -to $clears]
  set removal [worst_slack_of min 1 -to $clears]
  if {$recovery == "-" || $removal == "-"} {
    error "[llength $clears] asynchronous pins and no recovery or removal check"
  }
  puts $summary [format "%-10s %12s" recovery $recovery]
  puts $summary [format "%-10s %12s" removal $removal]
}
puts $summary [format "%-10s %12d" "async pins" [llength $clears]]
puts $summary ""
puts $summary "watched registers"
foreach pattern $::env(SYN_WATCH) {
  set ends [get_cells -hierarchical -quiet -filter "full_name =~ $pattern" *]
  set slack -
  if {[llength $ends] > 0} {
    set slack [worst_setup -to $ends]
  }
  puts $summary [format "%-40s %12s" $pattern $slack]
}
puts $summary ""
puts $summary "end"
close $summary

report_checks -path_delay max -group_path_count 5 -sort_by_slack -fields {fanout cap slew} \
  -digits 1 > $out/setup_paths.rpt
report_checks -path_delay min -group_path_count 1 -digits 1 > $out/hold_paths.rpt
check_setup -verbose -unconstrained_endpoints > $out/unconstrained.rpt

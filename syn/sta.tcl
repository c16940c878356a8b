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

# reset nets stay unbuffered until placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

# port paths apart from the register-to-register group clk_i
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*" *]
set storage [concat [all_registers] $macros]
group_path -name in2out -from [all_inputs] -to [all_outputs]
group_path -name in2reg -from [all_inputs] -to $storage
group_path -name reg2out -from $storage -to [all_outputs]

proc ps {seconds} {
  return [expr {$seconds * 1e12}]
}

# Nets over the library slew limit are unbuffered fanout that layout repairs, so the
# paths through them are summed up apart.
set slew_limit 320

proc over_slew {path_end} {
  foreach pin [[$path_end path] pins] {
    if {[get_property $pin slew_max] > $::slew_limit} {
      return 1
    }
  }
  return 0
}

proc path_cells {path_end} {
  set cells {}
  foreach pin [[$path_end path] pins] {
    if {[get_property $pin direction] == "output" && ![get_property $pin is_port]} {
      lappend cells [get_property [$pin instance] ref_name]
    }
  }
  return $cells
}

proc pin_label {pin} {
  if {[get_property $pin is_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

# the ideal clock path starts at clk_i, so a register launch is the next pin
proc path_start {path_end} {
  set pins [[$path_end path] pins]
  set start [lindex $pins end]
  if {[get_full_name $start] == "clk_i" && [llength $pins] > 1} {
    set start [lindex $pins end-1]
  }
  return $start
}

# area, cells, registers and macros by first-level instance
set area_of {}
set cells_of {}
set storage_of {}
set macro_of {}
set array_of {}
set shell_of {}
set lib_area {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![dict exists $lib_area $ref]} {
    set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
    if {$lib_cell == ""} {
      dict incr shell_of $ref
      continue
    }
    dict set lib_area $ref [get_property $lib_cell area]
  }
  set name [get_full_name $cell]
  set block (top)
  if {[string first / $name] > 0} {
    set block [lindex [split $name /] 0]
  }
  if {![dict exists $cells_of $block]} {
    dict set cells_of $block 0
    dict set area_of $block 0.0
    dict set storage_of $block {}
  }
  dict incr cells_of $block
  dict set area_of $block [expr {[dict get $area_of $block] + [dict get $lib_area $ref]}]
  if {[regexp {^(DFF|ASYNC_DFF|fake)} $ref]} {
    dict lappend storage_of $block $cell
  }
  if {[string match fake* $ref]} {
    dict incr macro_of $ref
    regsub {[./]g_store[./].*$} $name {} array
    dict incr array_of "$array $ref"
  }
}

set summary [open $out/summary.txt w]
puts $summary "$top, clk_i [format %.0f [get_property [get_clocks clk_i] period]] ps, slow corner"

puts $summary ""
puts $summary [format "%-24s %10s %14s %10s %12s" block cells "area (um2)" registers "setup (ps)"]
set total_cells 0
set total_area 0.0
foreach block [lsort -dictionary [dict keys $cells_of]] {
  set ends [dict get $storage_of $block]
  set slack -
  if {[llength $ends] > 0} {
    set worst [find_timing_paths -path_delay max -to $ends -sort_by_slack]
    if {[llength $worst] > 0} {
      set slack [format %.1f [ps [[lindex $worst 0] slack]]]
    }
  }
  puts $summary [format "%-24s %10d %14.1f %10d %12s" $block [dict get $cells_of $block] \
    [dict get $area_of $block] [llength $ends] $slack]
  incr total_cells [dict get $cells_of $block]
  set total_area [expr {$total_area + [dict get $area_of $block]}]
}
puts $summary [format "%-24s %10d %14.1f" total $total_cells $total_area]
foreach ref [dict keys $shell_of] {
  puts $summary "[dict get $shell_of $ref] instances of $ref without a netlist, left untimed"
}

puts $summary ""
puts $summary [format "%-56s %-20s %6s" array macro count]
foreach key [lsort -dictionary [dict keys $array_of]] {
  puts $summary [format "%-56s %-20s %6d" {*}$key [dict get $array_of $key]]
}
foreach ref [lsort [dict keys $macro_of]] {
  puts $summary [format "%-56s %-20s %6d" total $ref [dict get $macro_of $ref]]
}

puts $summary ""
puts $summary "setup by path group, then over the paths within the slew limit"
puts $summary [format "%-10s %12s %12s %10s %12s %10s" group "setup (ps)" "tns (ps)" failing \
  "setup (ps)" failing]
foreach group {clk_i in2reg reg2out in2out} {
  set ends [find_timing_paths -path_delay max -path_group $group -group_path_count 1000000 \
    -slack_max 0 -sort_by_slack]
  if {[llength $ends] == 0} {
    set ends [find_timing_paths -path_delay max -path_group $group -group_path_count 1 -sort_by_slack]
  }
  if {[llength $ends] == 0} {
    puts $summary [format "%-10s %12s" $group "no paths"]
    continue
  }
  set worst [ps [[lindex $ends 0] slack]]
  set tns 0.0
  set count 0
  set clean_slack {}
  set clean_count 0
  foreach path_end $ends {
    set slack [ps [$path_end slack]]
    if {$slack >= 0} {
      break
    }
    set tns [expr {$tns + $slack}]
    incr count
    if {![over_slew $path_end]} {
      if {$clean_count == 0} {
        set clean_slack [format %.1f $slack]
      }
      incr clean_count
    }
  }
  if {$count == 0} {
    set clean_slack [format %.1f $worst]
  } elseif {$clean_count == 0} {
    set clean_slack met
  }
  puts $summary [format "%-10s %12.1f %12.1f %10d %12s %10d" $group $worst $tns $count $clean_slack \
    $clean_count]
}
puts $summary [format "%-10s %12.1f" hold [worst_slack -min]]

# failing endpoints folded onto their RTL registers
set failing [find_timing_paths -path_delay max -group_path_count 1000000 -slack_max 0 -sort_by_slack]
set worst_of {}
set ends_of {}
foreach path_end $failing {
  set register [pin_label [$path_end pin]]
  regsub {\$.*$} $register {} register
  regsub -all {\[[0-9]+\]} $register {} register
  dict incr ends_of $register
  if {![dict exists $worst_of $register]} {
    dict set worst_of $register $path_end
  }
}
puts $summary ""
puts $summary "failing registers, worst first (slack, levels, slew over limit, failing bits, register <- start)"
set rank 0
foreach register [dict keys $worst_of] {
  set path_end [dict get $worst_of $register]
  puts $summary [format "%8.1f %3d %s %5d  %s <- %s" [ps [$path_end slack]] \
    [llength [path_cells $path_end]] [lindex {- *} [over_slew $path_end]] [dict get $ends_of $register] \
    $register [pin_label [path_start $path_end]]]
  if {[incr rank] == 40} {
    break
  }
}

puts $summary ""
puts $summary "watched registers (slack, levels, slew over limit, pattern <- start)"
foreach pattern $::env(SYN_WATCH) {
  set ends [get_cells -hierarchical -quiet -filter "full_name =~ $pattern" *]
  set worst {}
  if {[llength $ends] > 0} {
    set worst [find_timing_paths -path_delay max -to $ends -sort_by_slack]
  }
  if {[llength $worst] == 0} {
    puts $summary [format "%8s %3s %s  %s" - - - $pattern]
    continue
  }
  set path_end [lindex $worst 0]
  puts $summary [format "%8.1f %3d %s  %s <- %s" [ps [$path_end slack]] [llength [path_cells $path_end]] \
    [lindex {- *} [over_slew $path_end]] $pattern [pin_label [path_start $path_end]]]
}

puts $summary ""
puts $summary "worst endpoints within the slew limit (slack, levels, start -> end)"
set rank 0
foreach path_end [concat $failing [find_timing_paths -path_delay max -group_path_count 20 -slack_min 0 \
    -sort_by_slack]] {
  if {[over_slew $path_end]} {
    continue
  }
  puts $summary [format "%8.1f %3d  %s -> %s" [ps [$path_end slack]] [llength [path_cells $path_end]] \
    [pin_label [path_start $path_end]] [pin_label [$path_end pin]]]
  if {[incr rank] == 20} {
    break
  }
}
close $summary

report_checks -path_delay max -group_path_count 5 -sort_by_slack -fields {fanout cap slew} \
  -digits 1 > $out/setup_paths.rpt
report_checks -path_delay min -group_path_count 1 -digits 1 > $out/hold_paths.rpt

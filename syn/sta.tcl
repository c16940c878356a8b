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

# port paths apart from the register-to-register group clk_i
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*" *]
set storage [concat [all_registers] $macros]
group_path -name in2out -from [all_inputs] -to [all_outputs]
group_path -name in2reg -from [all_inputs] -to $storage
group_path -name reg2out -from $storage -to [all_outputs]

proc ps {seconds} {
  return [expr {$seconds * 1e12}]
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

# Area is summed over the whole design, because mapped gates lose their RTL names in a
# flat netlist. Registers and macros keep them and are counted by block.
set area 0.0
set cells 0
set storage_of {}
set macro_of {}
set array_of {}
set lib_area {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![dict exists $lib_area $ref]} {
    dict set lib_area $ref [get_property [lindex [get_lib_cells */$ref] 0] area]
  }
  set area [expr {$area + [dict get $lib_area $ref]}]
  incr cells
  if {![regexp {^(DFF|ASYNC_DFF|fake)} $ref]} {
    continue
  }
  set name [get_full_name $cell]
  set block [lindex [split $name ./] 0]
  if {[string first / $name] > 0} {
    set block [lindex [split $name /] 0]
  } elseif {$block == $name} {
    set block (top)
  }
  dict lappend storage_of $block $cell
  if {[string match fake* $ref]} {
    dict incr macro_of $ref
    regsub {\.g_store\..*$} $name {} array
    dict incr array_of "$array $ref"
  }
}

set summary [open $out/summary.txt w]
puts $summary "$top, clk_i [format %.0f [get_property [get_clocks clk_i] period]] ps, slow corner"
puts $summary [format "%d cells, %.1f um2" $cells $area]

puts $summary ""
puts $summary [format "%-24s %10s %12s" block registers "setup (ps)"]
foreach block [lsort -dictionary [dict keys $storage_of]] {
  set ends [dict get $storage_of $block]
  set worst [find_timing_paths -path_delay max -to $ends -sort_by_slack]
  set slack -
  if {[llength $worst] > 0} {
    set slack [format %.1f [ps [[lindex $worst 0] slack]]]
  }
  puts $summary [format "%-24s %10d %12s" $block [llength $ends] $slack]
}

puts $summary ""
puts $summary [format "%-56s %-20s %6s" array macro count]
foreach key [lsort -dictionary [dict keys $array_of]] {
  if {[string first / $key] < 0} {
    puts $summary [format "%-56s %-20s %6d" {*}$key [dict get $array_of $key]]
  }
}
foreach ref [lsort [dict keys $macro_of]] {
  puts $summary [format "%-56s %-20s %6d" total $ref [dict get $macro_of $ref]]
}

puts $summary ""
puts $summary [format "%-10s %12s %12s %10s" group "setup (ps)" "tns (ps)" failing]
foreach group {clk_i in2reg reg2out in2out} {
  set ends [find_timing_paths -path_delay max -path_group $group -group_path_count 1000000 -slack_max 0]
  set tns 0.0
  foreach path_end $ends {
    set tns [expr {$tns + [ps [$path_end slack]]}]
  }
  set worst [find_timing_paths -path_delay max -path_group $group]
  if {[llength $worst] == 0} {
    puts $summary [format "%-10s %12s" $group "no paths"]
    continue
  }
  puts $summary [format "%-10s %12.1f %12.1f %10d" $group [ps [[lindex $worst 0] slack]] $tns \
    [llength $ends]]
}
puts $summary [format "%-10s %12.1f" hold [worst_slack -min]]

# failing endpoints folded onto their RTL registers
set worst_of {}
set ends_of {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 -slack_max 0 \
    -sort_by_slack] {
  set register [pin_label [$path_end pin]]
  regsub {\$.*$} $register {} register
  regsub -all {\[[0-9]+\]} $register {} register
  dict incr ends_of $register
  if {![dict exists $worst_of $register]} {
    dict set worst_of $register $path_end
  }
}
puts $summary ""
puts $summary "failing registers, worst first (slack, levels, failing bits, register <- worst start)"
set rank 0
foreach register [dict keys $worst_of] {
  set path_end [dict get $worst_of $register]
  puts $summary [format "%8.1f %3d %5d  %s <- %s" [ps [$path_end slack]] \
    [llength [path_cells $path_end]] [dict get $ends_of $register] $register \
    [pin_label [path_start $path_end]]]
  if {[incr rank] == 40} {
    break
  }
}

puts $summary ""
puts $summary "worst endpoints (slack, levels, start -> end)"
set rank 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 20 -sort_by_slack] {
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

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

set unit u_lookup
set inputs {row_i line_i lock_i alloc_mask_i nonheld_first_i nonheld_only_i guard_i
            part_mask_i retired_i repl_i valid_i}
set outputs {look_o}

# leaf pins on the far side of a port bit of the unit
proc far_pins {pin driver} {
  global unit
  set pins {}
  set iter [$pin connected_pin_iterator]
  while {[$iter has_next]} {
    set other [$iter next]
    if {[$other is_hierarchical]} {
      continue
    }
    if {[string match $unit/* [get_full_name $other]]} {
      continue
    }
    if {$driver ? [$other is_driver] : [$other is_load]} {
      lappend pins $other
    }
  }
  $iter finish
  return $pins
}

proc ps {time} {
  return [format %.1f [expr {$time * 1e12}]]
}

sta::find_requireds

set report [open $out/budget.txt w]
puts $report "$top/$unit, clk_i [format %.0f [get_property [get_clocks clk_i] period]] ps, slow corner"
puts $report ""
puts $report [format "%-18s %6s %8s %14s  %s" input bits constant "arrival (ps)" "latest from"]

# Arrival at an input bit is that of its driver, since the netlist has no wires.
set latest_of {}
foreach group $inputs {
  set worst -1e30
  set worst_pin -
  set worst_start -
  set constant 0
  set bits [get_pins -quiet $unit/$group*]
  if {[llength $bits] == 0} {
    error "$unit/$group: no such port"
  }
  foreach bit $bits {
    set drivers [far_pins $bit 1]
    set arrival -1e30
    foreach driver $drivers {
      foreach vertex [$driver vertices] {
        set path [sta::vertex_worst_arrival_path $vertex max]
        if {$path != "NULL" && [$path arrival] > $arrival} {
          set arrival [$path arrival]
          set start [get_full_name [[$path start_path] pin]]
        }
      }
    }
    if {$arrival == -1e30} {
      incr constant
      continue
    }
    if {$arrival > $worst} {
      set worst $arrival
      set worst_pin [get_full_name $bit]
      set worst_start $start
    }
  }
  if {$worst_pin == "-"} {
    puts $report [format "%-18s %6d %8d %14s  %s" $group [llength $bits] $constant - -]
  } else {
    puts $report [format "%-18s %6d %8d %14s  %s" $group [llength $bits] $constant [ps $worst] $worst_start]
    dict set latest_of $group $worst_pin
  }
}

# Required time at an output bit is the earliest at its loads outside the unit.
puts $report ""
puts $report [format "%-18s %6s %14s  %s" output bits "required (ps)" "earliest at"]
set earliest_of {}
foreach group $outputs {
  set earliest 1e30
  set earliest_pin -
  set bits [get_pins -quiet $unit/$group*]
  if {[llength $bits] == 0} {
    error "$unit/$group: no such port"
  }
  foreach bit $bits {
    foreach load [far_pins $bit 0] {
      foreach vertex [$load vertices] {
        set path [sta::vertex_worst_slack_path $vertex max]
        if {$path != "NULL" && [$path required] < $earliest} {
          set earliest [$path required]
          set earliest_pin [get_full_name $bit]
          set end [get_full_name $load]
        }
      }
    }
  }
  if {$earliest_pin == "-"} {
    error "$unit/$group: no required time"
  }
  puts $report [format "%-18s %6d %14s  %s" $group [llength $bits] [ps $earliest] \
    "$earliest_pin to $end"]
  dict set earliest_of $group $earliest_pin
}
puts $report ""
puts $report "end"
close $report

# worst paths through the latest and earliest bits
set paths [open $out/budget_paths.rpt w]
close $paths
foreach {group pin} [concat $latest_of $earliest_of] {
  report_checks -path_delay max -through [get_pins $pin] -fields {fanout cap slew} -digits 1 \
    >> $out/budget_paths.rpt
}

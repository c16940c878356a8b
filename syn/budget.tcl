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

set period [[get_clocks clk_i] period]

# leaf pins on the far side of a port bit of a unit
proc far_pins {unit pin driver} {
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

# a port bit read by a cell of the unit or passed straight to one of its outputs
proc read_inside {unit pin} {
  set read 0
  set iter [$pin connected_pin_iterator]
  while {[$iter has_next]} {
    set other [$iter next]
    if {[$other is_hierarchical]} {
      set read [expr {[get_full_name [$other instance]] == $unit && [sta::pin_direction $other] == "output"}]
    } else {
      set read [expr {[$other is_load] && [string match $unit/* [get_full_name $other]]}]
    }
    if {$read} {
      break
    }
  }
  $iter finish
  return $read
}

proc ps {time} {
  return [format %.1f [expr {$time * 1e12}]]
}

# 50 ps for the wires the synthesized netlist lacks, rounded up to 10 ps
proc budget {time} {
  return [expr {int(ceil(([ps $time] + 50) / 10)) * 10}]
}

# The clock and reset of a unit without registers reach only its assertions.
proc unit_ports {unit} {
  set inputs {}
  set outputs {}
  set iter [[[get_cells $unit] cell] port_iterator]
  while {[$iter has_next]} {
    set port [$iter next]
    set name [get_name $port]
    if {$name == "clk_i" || $name == "rst_ni"} {
      continue
    }
    if {[sta::port_direction $port] == "input"} {
      lappend inputs [list $name [$port is_bus]]
    } else {
      lappend outputs [list $name [$port is_bus]]
    }
  }
  $iter finish
  return [list $inputs $outputs]
}

proc port_pattern {name bus} {
  return [expr {$bus ? "$name*" : $name}]
}

sta::find_requireds

set report [open $out/budget.txt w]
set paths {}

foreach unit $::env(SYN_BUDGET_UNITS) {
  if {[get_cells -quiet $unit] == ""} {
    error "$top/$unit: no such instance"
  }
  foreach register [all_registers -cells] {
    if {[string match $unit/* [get_full_name $register]]} {
      error "$top/$unit: has registers, so its ports have no single arrival"
    }
  }
  set module [regsub {\$.*} [get_name [[get_cells $unit] cell]] ""]
  lassign [unit_ports $unit] inputs outputs
  set sdc [open $out/$module.sdc w]

  puts $report "$top/$unit ($module), clk_i [format %.0f [ps $period]] ps, slow corner"
  puts $report ""
  puts $report [format "%-18s %6s %8s %8s %14s %14s %8s  %s" input bits unused constant \
    "earliest (ps)" "latest (ps)" delay "latest from"]
  puts $sdc "# latest arrival of make pnr-budget plus 50 ps, rounded up to 10 ps"

  # Arrival at an input bit is that of its driver, since the netlist has no wires. Bits
  # that no logic of the unit reads are left out, because the unit laid out alone drops them.
  foreach input $inputs {
    lassign $input group bus
    set latest -1e30
    set earliest 1e30
    set latest_pin -
    set unused 0
    set constant 0
    set bits [get_pins $unit/[port_pattern $group $bus]]
    foreach bit $bits {
      if {![read_inside $unit $bit]} {
        incr unused
        continue
      }
      set arrival -1e30
      foreach driver [far_pins $unit $bit 1] {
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
      set earliest [expr {min($earliest, $arrival)}]
      if {$arrival > $latest} {
        set latest $arrival
        set latest_pin [get_full_name $bit]
        set latest_start $start
      }
    }
    if {$latest_pin == "-"} {
      puts $report [format "%-18s %6d %8d %8d %14s %14s %8s  %s" $group [llength $bits] $unused \
        $constant - - - -]
      continue
    }
    puts $report [format "%-18s %6d %8d %8d %14s %14s %8d  %s" $group [llength $bits] $unused $constant \
      [ps $earliest] [ps $latest] [budget $latest] $latest_start]
    puts $sdc "set_input_delay -max [budget $latest] -clock clk_i \[get_ports [port_pattern $group $bus]\]"
    lappend paths $latest_pin
  }

  # Required time at an output bit is the earliest at its loads outside the unit.
  puts $report ""
  puts $report [format "%-18s %6s %8s %8s %14s %14s %8s  %s" output bits unloaded "" \
    "earliest (ps)" "latest (ps)" delay "earliest required at"]
  puts $sdc ""
  puts $sdc "# period less the earliest required time of make pnr-budget plus 50 ps, rounded up to 10 ps"
  foreach output $outputs {
    lassign $output group bus
    set earliest 1e30
    set latest -1e30
    set earliest_pin -
    set unloaded 0
    set bits [get_pins $unit/[port_pattern $group $bus]]
    foreach bit $bits {
      set required 1e30
      foreach load [far_pins $unit $bit 0] {
        foreach vertex [$load vertices] {
          set path [sta::vertex_worst_slack_path $vertex max]
          if {$path != "NULL" && [$path required] < $required} {
            set required [$path required]
            set end [get_full_name $load]
          }
        }
      }
      if {$required == 1e30} {
        incr unloaded
        continue
      }
      set latest [expr {max($latest, $required)}]
      if {$required < $earliest} {
        set earliest $required
        set earliest_pin [get_full_name $bit]
        set earliest_end $end
      }
    }
    if {$earliest_pin == "-"} {
      error "$top/$unit/$group: no required time"
    }
    set delay [budget [expr {$period - $earliest}]]
    puts $report [format "%-18s %6d %8d %8s %14s %14s %8d  %s" $group [llength $bits] $unloaded "" \
      [ps $earliest] [ps $latest] $delay "$earliest_pin to $earliest_end"]
    puts $sdc "set_output_delay -max $delay -clock clk_i \[get_ports [port_pattern $group $bus]\]"
    lappend paths $earliest_pin
  }
  puts $report ""
  close $sdc
}
puts $report "end"
close $report

# worst paths through the latest and earliest bits
close [open $out/budget_paths.rpt w]
foreach pin $paths {
  report_checks -path_delay max -through [get_pins $pin] -fields {fanout cap slew} -digits 1 \
    >> $out/budget_paths.rpt
}

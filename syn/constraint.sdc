set clk_period 1739
create_clock -name clk_i -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# The neighbour launches from and captures into flops and keeps 30% of the
# period for its own logic and the route. Min values cover a bare flop at the
# fast corner (about 35 ps clock to output, 10 to 16 ps hold).
set input_max [expr {0.3 * $clk_period}]
set output_max [expr {0.3 * $clk_period}]
set input_min 30
set output_min -20

# Port delays are taken from the clock pin of one flop of the block, because the
# neighbour sits on the same balanced tree. Against the ideal clock, every input
# to flop path of a block laid out alone misses hold by the depth of its clock tree.
set flops [all_registers -edge_triggered -clock_pins]
if {[llength $flops] > 0} {
  set reference [list -reference_pin [lindex $flops 0]]
} else {
  set reference {}
}

set_input_delay -max $input_max -clock clk_i {*}$reference $inputs
set_input_delay -min $input_min -clock clk_i {*}$reference $inputs
set_output_delay -max $output_max -clock clk_i {*}$reference $outputs
set_output_delay -min $output_min -clock clk_i {*}$reference $outputs

# unit delays in place of the budgets
if {[info exists ::env(SOL_PORT_DELAYS)] && $::env(SOL_PORT_DELAYS) != ""} {
  source $::env(SOL_PORT_DELAYS)
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# Only the clear pins of u_rst_sync are exempt from rst_ni, because its second
# stage resolves a release that misses recovery. A unit laid out alone gets the
# synchronized reset on rst_ni and times it like any other input.
set sync_clears {}
foreach pin [all_registers -async_pins] {
  if {[string match u_rst_sync?* [get_full_name $pin]]} {
    lappend sync_clears $pin
  }
}
if {[llength $sync_clears] > 0} {
  set_false_path -from [get_ports rst_ni] -to $sync_clears
}

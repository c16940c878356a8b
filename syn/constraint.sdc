set clk_period 1739
create_clock -name clk_i -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# the neighbour launches from and captures into flops and keeps 30% of the
# period for its own logic and the route, min values cover a bare flop at the
# fast corner (about 35 ps clock to output, 10 to 16 ps hold)
set_input_delay -max [expr {0.3 * $clk_period}] -clock clk_i $inputs
set_input_delay -min 30 -clock clk_i $inputs
set_output_delay -max [expr {0.3 * $clk_period}] -clock clk_i $outputs
set_output_delay -min -20 -clock clk_i $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs

# rst_ni is asserted asynchronously and released through sol_rst_sync, and its
# fanout is buffered only in layout, so it is not timed as data
set_false_path -from [get_ports rst_ni]

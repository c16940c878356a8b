# latest arrival of make pnr-budget plus 50 ps, rounded up to 10 ps
set_input_delay -max 180 -clock clk_i [get_ports op_i*]
set_input_delay -max 580 -clock clk_i [get_ports repl_i]
set_input_delay -max 170 -clock clk_i [get_ports tag_i*]
set_input_delay -max 180 -clock clk_i [get_ports dir_i*]
set_input_delay -max 690 -clock clk_i [get_ports facts_i*]

# period less the earliest required time of make pnr-budget plus 50 ps, rounded up to 10 ps
set_output_delay -max 340 -clock clk_i [get_ports decision_o*]

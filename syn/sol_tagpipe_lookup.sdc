# latest arrival of make pnr-budget plus 50 ps, rounded up to 10 ps
set_input_delay -max 500 -clock clk_i [get_ports row_i*]
set_input_delay -max 160 -clock clk_i [get_ports line_i*]
set_input_delay -max 470 -clock clk_i [get_ports lock_i*]
set_input_delay -max 790 -clock clk_i [get_ports alloc_mask_i*]
set_input_delay -max 690 -clock clk_i [get_ports nonheld_first_i]
set_input_delay -max 250 -clock clk_i [get_ports nonheld_only_i]
set_input_delay -max 310 -clock clk_i [get_ports guard_i]
set_input_delay -max 580 -clock clk_i [get_ports part_mask_i*]
set_input_delay -max 580 -clock clk_i [get_ports retired_i*]
set_input_delay -max 580 -clock clk_i [get_ports repl_i]

# period less the earliest required time of make pnr-budget plus 50 ps, rounded up to 10 ps
set_output_delay -max 80 -clock clk_i [get_ports look_o*]

`verilator_config

// the testbench indexes its model with 32-bit locations of which the reduced build uses the low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/mem/tb_sol_data.sv" -match "*function variable*"

`verilator_config

// the assertion macros' disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// package constants and helpers serve every unit, and the address helpers take a whole line to return one field
lint_off -rule UNUSEDPARAM -file "*rtl/sol_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sol_pkg.sv" -match "*function variable*"

// the macro store class lives in the simulation package, and its memory is reached through handles
lint_off -rule DECLFILENAME -file "*rtl/sim/sol_sim_pkg.sv" -match "*CLASS name*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sim/sol_sim_pkg.sv" -match "*'mem'*"

// the synchronizer's own assertion samples its output on the clock to check that it follows the reset
lint_off -rule SYNCASYNCNET -file "*rtl/sol_rst_sync.sv"

// the macro black boxes only declare pins for the lint of the synthesis view
lint_off -rule UNUSEDSIGNAL -file "*rtl/lint/bbox/*"
lint_off -rule UNDRIVEN -file "*rtl/lint/bbox/*"

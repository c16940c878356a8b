`verilator_config

// each model file holds the package of the model's class next to the model's module
lint_off -rule DECLFILENAME -file "*dv*"

// testbench processes update class objects with blocking assignments at the clock edge, they are not logic
lint_off -rule BLKSEQ -file "*dv*"

// class members and interface signals are written and read through handles in other scopes, which the per-scope check does not follow
lint_off -rule UNDRIVEN -file "*dv*"
lint_off -rule UNUSEDSIGNAL -file "*dv*"

// class handles are created at their declaration and their members are written later
lint_off -rule PROCASSINIT -file "*dv*"

// a cover group becomes a class whose members repeat its sample arguments
lint_off -rule VARHIDDEN -file "*sol_ref_model.sv"

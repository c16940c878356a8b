`verilator_config

// the harnesses leave the outputs of the unit that their checks do not read
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/fv_*"

// the port harness leaves the core's return channels and the delivery reports open
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/fv_ingress_port.sv"

// the unit packages size the whole ingress and tracker, of which a harness takes one block
lint_off -rule UNUSEDPARAM -file "*rtl/sol_ingress_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/sol_tracker_pkg.sv"

// the decision harness takes the pipeline package for its row types only
lint_off -rule UNUSEDPARAM -file "*rtl/sol_tagpipe_pkg.sv"

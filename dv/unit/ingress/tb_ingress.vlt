`verilator_config

// the core and slice models take whole payloads and check only the fields their side defines
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/ingress/*"

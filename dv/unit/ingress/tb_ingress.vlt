`verilator_config

// the core and slice models take whole payloads and check only the fields their side defines
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/ingress/*"

// the models update their own state with blocking assignments inside clocked processes, and seed it where it is declared
lint_off -rule BLKSEQ -file "*dv/unit/ingress/*"
lint_off -rule PROCASSINIT -file "*dv/unit/ingress/*"

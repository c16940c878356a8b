+incdir+rtl
rtl/sol_pkg.sv
rtl/sol_csr_commit.sv
rtl/sol_csr_errlog.sv
rtl/sol_csr_count.sv
rtl/sol_csr.sv
dv/unit/csr/tb_csr.sv
dv/unit/csr/sol_llc_regs_dpi.c

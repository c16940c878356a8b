-f rtl/sol_common.f
rtl/sol_mem_write.sv
rtl/sol_mem.sv
dv/unit/mem/tb_sol_mem.sv

-f rtl/sol_sim_macros.f
-f rtl/sol_common.f
dv/unit/common/tb_common.sv
dv/unit/common/tb_ram_1p_check.sv
dv/unit/common/tb_ram_1r1w_check.sv
dv/unit/common/tb_fifo_check.sv
dv/unit/common/tb_rr_arb_check.sv

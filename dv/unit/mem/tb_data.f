+define+SOL_LLC_SET_BITS=4
-f rtl/sol_sim_macros.f
-f rtl/sol_common.f
rtl/sol_data.sv
dv/unit/mem/tb_sol_data.sv

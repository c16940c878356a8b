-f rtl/sol_llc.f
-f rtl/sol_sim_macros.f

+define+SOL_LLC_SET_BITS=4
-f rtl/sol_llc_sim.f

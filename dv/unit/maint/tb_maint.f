+define+SOL_LLC_SET_BITS=4
+incdir+rtl
+incdir+dv/unit/common
rtl/sol_pkg.sv
rtl/sol_maint_job.sv
rtl/sol_maint_walk.sv
rtl/sol_maint.sv
dv/unit/maint/tb_maint.sv

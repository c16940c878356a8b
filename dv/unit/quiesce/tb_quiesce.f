+incdir+rtl
+incdir+dv/unit/common
rtl/sol_pkg.sv
rtl/sol_quiesce.sv
dv/unit/quiesce/tb_quiesce.sv

+incdir+rtl
rtl/sol_pkg.sv
rtl/sol_fifo.sv
rtl/sol_rr_arb.sv
rtl/sol_ingress_pkg.sv
rtl/sol_ingress_outq.sv
rtl/sol_ingress_port.sv
rtl/sol_ingress_match.sv
rtl/sol_ingress_retxbar.sv
rtl/sol_ingress_reqxbar.sv
rtl/sol_ingress.sv
dv/unit/ingress/tb_ingress_pkg.sv
dv/unit/ingress/tb_ingress_core.sv
dv/unit/ingress/tb_ingress_slice.sv
dv/unit/ingress/tb_ingress.sv

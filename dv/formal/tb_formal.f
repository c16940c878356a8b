-f rtl/sol_common.f
dv/formal/fv_secded.sv
dv/formal/fv_fifo.sv
dv/formal/fv_rr_arb.sv
dv/formal/fv_tops.sv
dv/formal/tb_formal.sv

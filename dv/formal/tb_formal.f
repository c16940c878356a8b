-f rtl/sol_common.f
rtl/sol_ingress_pkg.sv
rtl/sol_tagpipe_lock.sv
rtl/sol_ingress_reqxbar.sv
rtl/sol_ingress_outq.sv
rtl/sol_ingress_port.sv
rtl/sol_tracker_pkg.sv
rtl/sol_tracker_cam_match.sv
rtl/sol_tracker_cam.sv
rtl/sol_reloc_bitmap.sv
rtl/sol_tagpipe_pkg.sv
rtl/sol_tagpipe_decide_read.sv
rtl/sol_tagpipe_decide_notice.sv
rtl/sol_tagpipe_decide_move.sv
rtl/sol_tagpipe_decide_maint.sv
rtl/sol_tagpipe_decide.sv
rtl/sol_quiesce.sv
dv/formal/fv_secded.sv
dv/formal/fv_fifo.sv
dv/formal/fv_rr_arb.sv
dv/formal/fv_tagpipe_lock.sv
dv/formal/fv_ingress_credit.sv
dv/formal/fv_tracker_cam.sv
dv/formal/fv_reloc_bitmap.sv
dv/formal/fv_tagpipe_decide.sv
dv/formal/fv_quiesce.sv
dv/formal/fv_ingress_port.sv
dv/formal/fv_tops.sv
dv/formal/tb_formal.sv

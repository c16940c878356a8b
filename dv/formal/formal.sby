[tasks]
secded_data code
secded_tag code
secded_dir code
fifo_registered sequential
fifo_fall_through sequential
rr_arb sequential
tagpipe_lock bounded
ingress_credit sequential
tracker_cam bounded
reloc_bitmap sequential
tagpipe_decide code
quiesce_bound sequential
ingress_port sequential

[options]
code: mode bmc
sequential: mode prove
code: depth 1
sequential: depth 12
bounded: mode bmc
tagpipe_lock: depth 8
tracker_cam: depth 7

[engines]
code: smtbmc bitwuzla
sequential: abc pdr
tagpipe_lock: smtbmc yices
tracker_cam: smtbmc yices

[script]
secded_data: read_slang -DFORMAL -I. sol_pkg.sv sol_secded_pkg.sv sol_secded_enc.sv sol_secded_dec.sv fv_secded.sv fv_tops.sv --top fv_secded_data
secded_tag: read_slang -DFORMAL -I. sol_pkg.sv sol_secded_pkg.sv sol_secded_enc.sv sol_secded_dec.sv fv_secded.sv fv_tops.sv --top fv_secded_tag
secded_dir: read_slang -DFORMAL -I. sol_pkg.sv sol_secded_pkg.sv sol_secded_enc.sv sol_secded_dec.sv fv_secded.sv fv_tops.sv --top fv_secded_dir
fifo_registered: read_slang -DFORMAL -I. sol_pkg.sv sol_fifo.sv fv_fifo.sv fv_tops.sv --top fv_fifo_registered
fifo_fall_through: read_slang -DFORMAL -I. sol_pkg.sv sol_fifo.sv fv_fifo.sv fv_tops.sv --top fv_fifo_fall_through
rr_arb: read_slang -DFORMAL -I. sol_pkg.sv sol_rr_arb.sv fv_rr_arb.sv fv_tops.sv --top fv_rr_arb_5
tagpipe_lock: read_slang -DFORMAL -DSOL_LLC_SET_BITS=2 -I. sol_pkg.sv sol_tagpipe_lock.sv fv_tagpipe_lock.sv fv_tops.sv --top fv_tagpipe_lock_10
secded_data: prep -top fv_secded_data
secded_tag: prep -top fv_secded_tag
secded_dir: prep -top fv_secded_dir
fifo_registered: prep -top fv_fifo_registered
fifo_fall_through: prep -top fv_fifo_fall_through
rr_arb: prep -top fv_rr_arb_5
tagpipe_lock: prep -top fv_tagpipe_lock_10
ingress_credit: read_slang -DFORMAL -I. sol_pkg.sv sol_rr_arb.sv sol_ingress_pkg.sv sol_ingress_reqxbar.sv fv_ingress_credit.sv fv_tops.sv --top fv_ingress_credit_full
ingress_credit: prep -top fv_ingress_credit_full
tracker_cam: read_slang -DFORMAL -DSOL_NO_ASSERT -I. sol_pkg.sv sol_rr_arb.sv sol_tracker_pkg.sv sol_tracker_cam_match.sv sol_tracker_cam.sv fv_tracker_cam.sv fv_tops.sv --top fv_tracker_cam_four
tracker_cam: prep -top fv_tracker_cam_four
reloc_bitmap: read_slang -DFORMAL -DSOL_LLC_SET_BITS=4 -I. sol_pkg.sv sol_reloc_bitmap.sv fv_reloc_bitmap.sv fv_tops.sv --top fv_reloc_bitmap_sets
reloc_bitmap: prep -top fv_reloc_bitmap_sets
tagpipe_decide: read_slang -DFORMAL -DSOL_NO_ASSERT -DSOL_LLC_SET_BITS=4 -I. sol_pkg.sv sol_secded_pkg.sv sol_tagpipe_pkg.sv sol_tagpipe_decide_read.sv sol_tagpipe_decide_notice.sv sol_tagpipe_decide_move.sv sol_tagpipe_decide_maint.sv sol_tagpipe_decide.sv fv_tagpipe_decide.sv --top fv_tagpipe_decide
tagpipe_decide: prep -top fv_tagpipe_decide
quiesce_bound: read_slang -DFORMAL -DSOL_NO_ASSERT -I. sol_pkg.sv sol_quiesce.sv fv_quiesce.sv --top fv_quiesce
quiesce_bound: prep -top fv_quiesce
ingress_port: read_slang -DFORMAL -DSOL_NO_ASSERT -I. sol_pkg.sv sol_fifo.sv sol_ingress_pkg.sv sol_ingress_outq.sv sol_ingress_port.sv fv_ingress_port.sv fv_tops.sv --top fv_ingress_port_zero
ingress_port: prep -top fv_ingress_port_zero

[files]
rtl/sol_assert.svh
rtl/sol_pkg.sv
rtl/sol_secded_pkg.sv
rtl/sol_secded_enc.sv
rtl/sol_secded_dec.sv
rtl/sol_fifo.sv
rtl/sol_rr_arb.sv
rtl/sol_tagpipe_lock.sv
rtl/sol_ingress_pkg.sv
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

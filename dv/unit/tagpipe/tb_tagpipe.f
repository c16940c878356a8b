+define+SOL_LLC_SET_BITS=4
-f rtl/sol_common.f
-f rtl/sol_sim_macros.f
rtl/sol_tagpipe_pkg.sv
rtl/sol_tagpipe_issue.sv
rtl/sol_tagpipe_lock.sv
rtl/sol_tag_row_dec.sv
rtl/sol_dir_row_dec.sv
rtl/sol_tagpipe_lookup.sv
rtl/sol_tagpipe_decide_read.sv
rtl/sol_tagpipe_decide_notice.sv
rtl/sol_tagpipe_decide_move.sv
rtl/sol_tagpipe_decide_maint.sv
rtl/sol_tagpipe_decide.sv
rtl/sol_dir.sv
rtl/sol_tagpipe.sv
dv/unit/tagpipe/tb_tagpipe.sv

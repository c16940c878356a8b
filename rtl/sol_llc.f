-f rtl/sol_common.f
rtl/sol_ingress_pkg.sv
rtl/sol_tracker_pkg.sv
rtl/sol_tagpipe_pkg.sv
rtl/sol_ingress_port.sv
rtl/sol_ingress_reqxbar.sv
rtl/sol_ingress_match.sv
rtl/sol_ingress_outq.sv
rtl/sol_ingress_retxbar.sv
rtl/sol_ingress.sv
rtl/sol_tracker_cam_match.sv
rtl/sol_tracker_cam.sv
rtl/sol_tracker_entry_lookup.sv
rtl/sol_tracker_entry.sv
rtl/sol_tracker_lbuf.sv
rtl/sol_tracker_out.sv
rtl/sol_tracker_alloc.sv
rtl/sol_tracker_request.sv
rtl/sol_tracker_write.sv
rtl/sol_tracker.sv
rtl/sol_snoop.sv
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
rtl/sol_reloc_bitmap.sv
rtl/sol_reloc_slot.sv
rtl/sol_reloc.sv
rtl/sol_data.sv
rtl/sol_mem_write.sv
rtl/sol_mem.sv
rtl/sol_maint_job.sv
rtl/sol_maint_walk.sv
rtl/sol_maint.sv
rtl/sol_quiesce.sv
rtl/sol_csr_commit.sv
rtl/sol_csr_errlog.sv
rtl/sol_csr_count.sv
rtl/sol_csr.sv
rtl/sol_slice.sv
rtl/sol_llc.sv

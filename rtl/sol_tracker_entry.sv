`include "sol_assert.svh"

module sol_tracker_entry
  import sol_pkg::*;
  import sol_tracker_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // allocation and start
    input  logic      alloc_i,
    input  slc_req_t  alloc_req_i,
    input  logic      alloc_maint_i,
    input  maint_op_e alloc_maint_op_i,
    input  logic      alloc_evacuate_i,
    input  logic      start_i,
    output logic      busy_o,
    output logic      waiting_o,
    output slc_req_t  req_o,
    output logic      wb_lacking_o,
    output logic      free_o,

    // internal request
    output logic maint_o,
    output logic maint_err_o,
    input  logic wr_resp_valid_i,
    input  logic wr_resp_err_i,

    // secondary line and released locations
    output logic  sec_valid_o,
    output line_t sec_line_o,
    output logic  sec_set_o,
    output logic  sec_drop_o,
    output logic  loc_drop_o,

    // tag pipeline
    output logic     op_valid_o,
    output tp_op_t   op_o,
    input  logic     op_grant_i,
    input  logic     kick_i,
    input  logic     res_valid_i,
    input  tp_res_t  res_i,
    output loc_rec_t loc_o,
    input  logic     hold_i,
    output logic     owed_o,
    output way_rec_t reserve_o,

    // line buffer
    output logic             lbuf_clear_o,
    input  logic [BEATS-1:0] present_i,
    input  logic             array_valid_i,
    input  logic             array_beat_i,
    input  logic             array_next_i,
    input  logic             fill_valid_i,
    input  logic             fill_beat_i,
    input  logic             fill_err_i,

    // fills and writeback entries
    output logic            ar_req_o,
    input  logic            ar_grant_i,
    input  logic            ar_sent_i,
    output logic            rel_req_o,
    output mem_wb_release_t rel_o,
    input  logic            rel_grant_i,
    output logic            snp_to_wb_o,
    output wb_id_t          vic_wb_o,

    // array writes
    output logic    [BEATS-1:0] wr_req_o,
    output trk_wr_t             wr_o,
    input  logic                wr_grant_i,
    input  logic                wr_beat_i,
    input  logic                wr_done_i,
    input  logic                wr_done_beat_i,

    // snoops
    output logic      snp_req_o,
    output trk_snp_t  snp_o,
    input  logic      snp_grant_i,
    input  logic      snp_done_i,
    input  logic      snp_dirty_i,
    input  core_vec_t snp_held_i,

    // response
    output trk_rsp_t rsp_o,
    input  logic     sent_i,
    input  logic     deliver_i,
    output logic     ack_req_o,
    input  logic     ack_grant_i
);

  entry_t                entry_q;
  entry_t                entry_d;

  logic                  busy;
  logic                  snp_pend;
  logic                  work_done;
  core_vec_t             snp_targets;
  logic                  prim_open;
  logic                  data_final;
  logic                  wb_lacking;
  logic                  fill_last;
  logic                  fill_failed;
  logic                  offer_ready;
  logic                  fill_offer;
  logic                  free;
  snp_job_e              next_job;
  logic      [BEATS-1:0] fill_beats_next;
  logic                  pass_next;
  entry_t                entry_lookup;
  logic                  loc_update;
  logic                  sec_drop_lookup;
  logic                  lbuf_clear_lookup;

  assign busy = entry_q.state != ENTRY_FREE;

  assign snp_pend = entry_q.dvic_pend || entry_q.prim_pend || entry_q.vic_pend;
  assign prim_open = entry_q.prim_pend || (entry_q.snp_busy && entry_q.snp_job == SNP_JOB_PRIMARY);
  assign wb_lacking = busy && entry_q.req.op == REQ_WRITEBACK && present_i != '1;

  // the line buffer holds what goes to the core and the array once every source has landed
  assign data_final = present_i == '1 && !entry_q.fill_wait && !prim_open;

  assign fill_beats_next = entry_q.fill_beats | (fill_valid_i ? BEATS'(1) << fill_beat_i : '0);
  assign fill_last = fill_valid_i && entry_q.fill_wait && fill_beats_next == '1;
  assign fill_failed = entry_q.fill_err || (fill_valid_i && fill_err_i);

  // a fill is offered in the cycle its last beat is written, because a grant comes two cycles
  // later at the earliest
  assign fill_offer = entry_q.chan == CHAN_RDATA && fill_last && !prim_open;

  always_comb begin
    unique case (entry_q.chan)
      CHAN_RDATA: offer_ready = entry_q.err || (entry_q.early && array_next_i) || data_final;
      CHAN_RSP: offer_ready = !prim_open;
      default: offer_ready = 1'b0;
    endcase
  end

  // nothing the tracker started is still outstanding
  assign work_done = !entry_q.op_req && !entry_q.op_busy && !entry_q.replay_wait &&
      !entry_q.snp_busy && !snp_pend && !entry_q.ar_req && !entry_q.fill_wait &&
      !entry_q.array_wait && !entry_q.wr_need && entry_q.wr_pend == '0 && !entry_q.rel_req &&
      !entry_q.ret_pend && !wb_lacking && !entry_q.pass_again && !entry_q.mem_wait;

  // the second pass goes once the snoop is answered and its dirty data written
  assign pass_next = entry_q.pass_again && !entry_q.snp_busy && !snp_pend &&
      !entry_q.wr_need && entry_q.wr_pend == '0;

  // a tracker frees in the cycle of its delivery report, or of its acknowledgement's push
  assign ack_req_o = entry_q.state == ENTRY_SERVE && entry_q.chan == CHAN_ACK &&
      entry_q.out == OUT_WAIT && work_done;
  assign free = entry_q.state == ENTRY_SERVE && work_done &&
      (entry_q.out == OUT_DELIVERED || (entry_q.out == OUT_SENT && deliver_i) || ack_grant_i);

  always_comb begin
    if (entry_q.dvic_pend) begin
      next_job = SNP_JOB_DIR_VICTIM;
    end else if (entry_q.prim_pend) begin
      next_job = SNP_JOB_PRIMARY;
    end else begin
      next_job = SNP_JOB_VICTIM;
    end
  end

  // start, issue and results
  sol_tracker_entry_lookup #(
      .INDEX(INDEX)
  ) u_lookup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .entry_i(entry_q),
      .start_i(start_i),
      .op_valid_o(op_valid_o),
      .op_o(op_o),
      .op_grant_i(op_grant_i),
      .kick_i(kick_i),
      .res_valid_i(res_valid_i),
      .res_i(res_i),
      .ar_sent_i(ar_sent_i),
      .entry_o(entry_lookup),
      .loc_update_o(loc_update),
      .sec_set_o(sec_set_o),
      .sec_drop_o(sec_drop_lookup),
      .loc_drop_o(loc_drop_o),
      .lbuf_clear_o(lbuf_clear_lookup)
  );

  // These updates are applied on top of the next entry of the lookup part, and release and
  // allocation come last, so a later update of the same field wins.
  always_comb begin
    entry_d      = entry_lookup;
    sec_drop_o   = sec_drop_lookup;
    lbuf_clear_o = lbuf_clear_lookup;

    // snoops
    if (snp_grant_i) begin
      entry_d.snp_busy = 1'b1;
      entry_d.snp_job  = next_job;
      unique case (next_job)
        SNP_JOB_DIR_VICTIM: entry_d.dvic_pend = 1'b0;
        SNP_JOB_PRIMARY: entry_d.prim_pend = 1'b0;
        default: entry_d.vic_pend = 1'b0;
      endcase
    end
    if (snp_done_i) begin
      entry_d.snp_busy = 1'b0;
      unique case (entry_q.snp_job)
        SNP_JOB_DIR_VICTIM: begin
          entry_d.dvic_dirty = snp_dirty_i && !entry_q.dvic_absent;
          entry_d.op_req     = 1'b1;
          entry_d.op_kind    = TP_DIR_RELEASE;
          if (entry_q.dvic_absent) begin
            entry_d.rel_req  = 1'b1;
            entry_d.rel_drop = !snp_dirty_i;
          end
        end
        SNP_JOB_PRIMARY: begin
          if (entry_q.maint) begin
            // dirty data of an invalidate is dropped, clean keeps it in the LLC
            entry_d.pass_dirty = snp_dirty_i && entry_q.maint_op != MAINT_INVALIDATE;
            if (snp_dirty_i && entry_q.maint_op != MAINT_INVALIDATE && entry_q.way_valid) begin
              entry_d.wr_need = 1'b1;
            end

            // the dirty answer for an absent line is already in its writeback entry
            if (entry_q.maint_absent) begin
              entry_d.rel_req  = 1'b1;
              entry_d.rel_drop = !snp_dirty_i;
              entry_d.mem_wait = snp_dirty_i;
            end
          end else if (entry_q.req.op == REQ_WRITEBACK) begin
            entry_d.pass_dirty = snp_dirty_i;
          end else if (snp_dirty_i && !fill_failed) begin
            entry_d.wr_need = 1'b1;
          end

          // an absent line fills from memory only after clean answers
          if (entry_q.fill_after_snoop) begin
            entry_d.fill_after_snoop = 1'b0;
            if (!snp_dirty_i) begin
              entry_d.ar_req    = 1'b1;
              entry_d.fill_wait = 1'b1;
            end
          end
        end
        default: begin
          entry_d.rel_req  = 1'b1;
          entry_d.rel_drop = !(entry_q.vic_llc_dirty || snp_dirty_i);
        end
      endcase
    end

    // An inclusion victim's secondary line goes with its writeback entry. A directory victim
    // keeps its line until its entry is released as well.
    if (rel_grant_i) begin
      entry_d.rel_req = 1'b0;
      if (entry_q.state != ENTRY_DIR_VICTIM) begin
        entry_d.sec_valid = 1'b0;
        sec_drop_o = entry_q.sec_valid;
      end
    end

    // fill
    if (ar_grant_i) begin
      entry_d.ar_req = 1'b0;
    end
    if (fill_valid_i) begin
      entry_d.fill_beats = fill_beats_next;
      entry_d.fill_err   = fill_failed;
    end
    if (fill_last) begin
      entry_d.fill_wait = 1'b0;
      if (fill_failed) begin
        entry_d.err     = 1'b1;
        entry_d.wr_need = 1'b0;
        entry_d.op_req  = 1'b1;
        entry_d.op_kind = TP_UNDO;
      end
    end

    if (array_valid_i && array_beat_i) begin
      entry_d.array_wait = 1'b0;
    end

    // final maintenance pass and its memory write
    if (pass_next) begin
      entry_d.pass_again   = 1'b0;
      entry_d.pass_snooped = 1'b1;
      entry_d.op_req       = 1'b1;
    end
    if (wr_resp_valid_i && entry_q.mem_wait) begin
      entry_d.mem_wait = 1'b0;
      entry_d.err      = entry_q.err || wr_resp_err_i;
    end

    // array writes, or the beats of a WriteBack that goes to memory
    // Beats for memory take set 0, which sends them through the even write stage, the only one
    // with a lane to the writeback buffer.
    if (entry_q.wr_need && data_final && !fill_failed) begin
      entry_d.wr_need = 1'b0;
      entry_d.wr_pend = '1;
      entry_d.wr_sec  = 1'b0;
      entry_d.wr_set  = entry_q.wr_mem ? '0 : entry_q.data_set;
      entry_d.wr_way  = entry_q.way;
    end
    if (wr_grant_i) begin
      entry_d.wr_queued[wr_beat_i] = 1'b1;
    end
    if (wr_done_i) begin
      entry_d.wr_pend[wr_done_beat_i]   = 1'b0;
      entry_d.wr_queued[wr_done_beat_i] = 1'b0;
    end

    // writeback entry released after its last beat
    if (wr_done_i && entry_q.wr_mem && entry_d.wr_pend == '0) begin
      entry_d.wr_mem   = 1'b0;
      entry_d.rel_req  = 1'b1;
      entry_d.rel_drop = 1'b0;
    end

    // response
    // A hit without snoops is offered one cycle before its beat 0 reaches the line buffer,
    // when the data array announces that beat, because a queued read can return later than u+9.
    if (entry_q.out == OUT_WAIT && (offer_ready || fill_offer)) begin
      entry_d.out   = OUT_OFFER;
      entry_d.early = 1'b0;
    end
    if (sent_i) begin
      entry_d.out = OUT_SENT;
    end
    if (deliver_i) begin
      entry_d.out = OUT_DELIVERED;
    end

    // release
    if (free) begin
      entry_d.state   = ENTRY_FREE;
      entry_d.loc     = '0;
      entry_d.reserve = '0;
      entry_d.out     = OUT_IDLE;
      entry_d.chan    = CHAN_NONE;
      entry_d.maint   = 1'b0;
    end

    // allocation, every field not named here starts at zero
    if (alloc_i) begin
      entry_d          = '0;
      entry_d.state    = start_i ? ENTRY_LOOKUP : ENTRY_WAIT;
      entry_d.req      = alloc_req_i;
      entry_d.op_req   = start_i;
      entry_d.op_kind  = alloc_maint_i ? TP_MAINT : tp_op_of(alloc_req_i.op);
      entry_d.maint    = alloc_maint_i;
      entry_d.maint_op = alloc_maint_op_i;
      entry_d.evacuate = alloc_maint_i && alloc_evacuate_i;
      lbuf_clear_o     = 1'b1;
    end

    // internal requests are never parked
    entry_d.parked = hold_i && !entry_d.issued && !entry_d.maint;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // status
  assign busy_o = busy;
  assign waiting_o = entry_q.state == ENTRY_WAIT;
  assign req_o = entry_q.req;
  assign wb_lacking_o = wb_lacking;
  assign free_o = free;
  assign maint_o = busy && entry_q.maint;
  assign maint_err_o = entry_q.err;
  assign sec_valid_o = entry_q.sec_valid;
  assign sec_line_o = entry_q.sec_line;

  assign loc_o = loc_update ? entry_d.loc : entry_q.loc;

  // The reservation is seen from the take's result, as the record it takes over from.
  assign reserve_o = loc_update ? entry_d.reserve : entry_q.reserve;
  assign owed_o = entry_q.owed;

  // memory side
  assign ar_req_o = entry_q.ar_req;
  assign rel_req_o = entry_q.rel_req;
  assign rel_o.entry = entry_q.vic_wb;
  assign rel_o.drop = entry_q.rel_drop;
  assign snp_to_wb_o = entry_q.snp_busy && (entry_q.snp_job == SNP_JOB_VICTIM ||
      (entry_q.snp_job == SNP_JOB_DIR_VICTIM && entry_q.dvic_absent) ||
      (entry_q.snp_job == SNP_JOB_PRIMARY && entry_q.maint_absent));
  assign vic_wb_o = entry_q.vic_wb;

  assign wr_req_o = entry_q.wr_pend & ~entry_q.wr_queued;
  assign wr_o.set = entry_q.wr_set;
  assign wr_o.way = entry_q.wr_way;
  assign wr_o.mem = entry_q.wr_mem;
  assign wr_o.wb_entry = entry_q.vic_wb;

  // snoop request
  assign snp_targets = entry_q.snp_job == SNP_JOB_PRIMARY ? entry_q.prim_targets :
      entry_q.vic_targets;
  // The sender of a WriteBack is snooped only once its data has landed, so that the answer's
  // copy of the line cannot reach the line buffer ahead of the WriteBack beats.
  assign snp_req_o = !entry_q.snp_busy && snp_pend && !wb_lacking;
  always_comb begin
    unique case (next_job)
      SNP_JOB_PRIMARY: begin
        snp_o.op      = entry_q.snp_op;
        snp_o.line    = entry_q.req.line;
        snp_o.targets = entry_q.prim_targets;
      end
      default: begin
        snp_o.op      = SNP_INVALIDATE;
        snp_o.line    = entry_q.sec_line;
        snp_o.targets = entry_q.vic_targets;
      end
    endcase
  end

  // response
  assign rsp_o.rdata_offer = entry_q.out == OUT_OFFER && entry_q.chan == CHAN_RDATA;
  assign rsp_o.rdata_early = entry_q.out == OUT_WAIT && entry_q.chan == CHAN_RDATA && entry_q.early;
  assign rsp_o.rsp_offer = entry_q.out == OUT_OFFER && entry_q.chan == CHAN_RSP;
  assign rsp_o.core = entry_q.req.core;
  assign rsp_o.txn = entry_q.req.txn;
  assign rsp_o.grant = entry_q.err ? GRANT_S : entry_q.grant;
  assign rsp_o.err = entry_q.err;
  assign rsp_o.kind = entry_q.kind;

  // assertions
  `SOL_ASSERT(alloc_when_free, alloc_i |-> !busy, clk_i, rst_ni)
  `SOL_ASSERT(start_when_waiting, start_i |-> alloc_i || entry_q.state == ENTRY_WAIT, clk_i, rst_ni)
  `SOL_ASSERT(absent_fill_waits_for_snoop, entry_q.fill_after_snoop |-> prim_open, clk_i, rst_ni)
  `SOL_ASSERT(fill_expected, fill_valid_i |-> entry_q.fill_wait && !entry_q.fill_beats[fill_beat_i],
              clk_i, rst_ni)
  `SOL_ASSERT(array_data_expected, array_valid_i |-> entry_q.array_wait, clk_i, rst_ni)
  `SOL_ASSERT(snoop_done_expected, snp_done_i |-> entry_q.snp_busy, clk_i, rst_ni)
  `SOL_ASSERT(snoop_held_in_targets, snp_done_i |-> (snp_held_i & ~snp_targets) == '0, clk_i,
              rst_ni)
  `SOL_ASSERT(snoop_grant_when_requested, snp_grant_i |-> snp_req_o, clk_i, rst_ni)
  `SOL_ASSERT(ar_grant_when_requested, ar_grant_i |-> entry_q.ar_req, clk_i, rst_ni)
  `SOL_ASSERT(release_grant_when_requested, rel_grant_i |-> entry_q.rel_req, clk_i, rst_ni)
  `SOL_ASSERT(write_grant_when_requested,
              wr_grant_i |-> entry_q.wr_pend[wr_beat_i] && !entry_q.wr_queued[wr_beat_i], clk_i,
              rst_ni)
  `SOL_ASSERT(write_done_when_queued, wr_done_i |-> entry_q.wr_queued[wr_done_beat_i], clk_i,
              rst_ni)
  `SOL_ASSERT(write_data_present, |entry_q.wr_pend |-> present_i == '1, clk_i, rst_ni)
  `SOL_ASSERT(
      write_target_kept,
      entry_q.wr_pend != '0 |-> entry_d.wr_set == entry_q.wr_set && entry_d.wr_way == entry_q.wr_way,
      clk_i, rst_ni)
  `SOL_ASSERT(memory_beats_of_writeback, entry_q.wr_mem |-> entry_q.req.op == REQ_WRITEBACK && !entry_q.rel_req,
              clk_i, rst_ni)
  `SOL_ASSERT(sent_when_offered, sent_i |-> entry_q.out == OUT_OFFER, clk_i, rst_ni)
  `SOL_ASSERT(ack_grant_when_requested, ack_grant_i |-> ack_req_o, clk_i, rst_ni)
  `SOL_ASSERT(ack_only_for_evictions,
              entry_q.chan == CHAN_ACK |-> entry_q.req.op inside {REQ_EVICT, REQ_WRITEBACK}, clk_i,
              rst_ni)
  `SOL_ASSERT(deliver_when_sent, deliver_i |-> busy && entry_q.out == OUT_SENT, clk_i, rst_ni)
  `SOL_ASSERT(loc_only_when_busy, !busy |-> !entry_q.loc.llc_valid && !entry_q.loc.dir_valid,
              clk_i, rst_ni)
  `SOL_ASSERT(reserve_only_when_busy, entry_q.reserve.valid |-> busy && !entry_q.maint, clk_i,
              rst_ni)
  `SOL_ASSERT(owed_only_when_busy, entry_q.owed |-> busy, clk_i, rst_ni)
  `SOL_ASSERT(free_after_hand_over, free |-> !entry_q.owed, clk_i, rst_ni)
  `SOL_ASSERT(issued_when_operating, entry_q.op_busy || entry_q.replay_wait |-> entry_q.issued,
              clk_i, rst_ni)
  `SOL_ASSERT(free_without_secondary, entry_q.state == ENTRY_FREE |-> !entry_q.sec_valid, clk_i,
              rst_ni)
  `SOL_ASSERT(secondary_given_up_before_free, free |-> !entry_q.sec_valid, clk_i, rst_ni)
  `SOL_ASSERT(waiter_has_no_operation,
              entry_q.state == ENTRY_WAIT |-> !entry_q.op_busy && !entry_q.replay_wait, clk_i,
              rst_ni)
  `SOL_ASSERT(maint_write_response_expected,
              wr_resp_valid_i && entry_q.maint && entry_q.state != ENTRY_WAIT |-> entry_q.mem_wait,
              clk_i, rst_ni)
  `SOL_ASSERT(maint_without_response, entry_q.maint |-> entry_q.chan == CHAN_NONE, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(state_known, entry_q.state, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_tracker_entry_lookup
  import sol_pkg::*;
  import sol_tracker_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input entry_t entry_i,
    input logic   start_i,

    // tag pipeline
    output logic op_valid_o,
    output tp_op_t op_o,
    input logic op_grant_i,
    input logic kick_i,
    input logic res_valid_i,
    input tp_res_t res_i,
    input logic ar_sent_i,

    // next entry before snoops, fills, writes and the response
    output entry_t entry_o,
    output logic   loc_update_o,
    output logic   sec_set_o,
    output logic   sec_drop_o,
    output logic   loc_drop_o,
    output logic   lbuf_clear_o
);

  entry_t entry_d;

  logic   result;
  logic   replayed;
  logic   lookup_done;
  logic   take_open;
  logic   take_ready;
  logic   dvic_finish;
  logic   parked;
  logic   take_done;

  assign result = res_valid_i && entry_i.op_busy;
  assign replayed = result && res_i.status == RES_REPLAY;
  assign lookup_done = result && res_i.status == RES_DONE &&
      entry_i.op_kind inside {TP_READ, TP_EVICT, TP_WRITEBACK, TP_MAINT};

  // a take goes out once the line's data is in its relocated way
  assign take_open = entry_i.op_kind == TP_MOVE_TAKE &&
      (entry_i.op_req || entry_i.op_busy || entry_i.replay_wait);
  assign take_ready = entry_i.ret_pend && !entry_i.wr_need && entry_i.wr_pend == '0 &&
      !entry_i.op_req && !entry_i.op_busy && !entry_i.replay_wait;

  assign take_done = result && res_i.status == RES_DONE && entry_i.op_kind == TP_MOVE_TAKE;

  // while a relocating slot holds, a core request with no granted operation yet does not issue
  assign parked = entry_i.parked;

  assign dvic_finish = entry_i.state == ENTRY_DIR_VICTIM && entry_i.wr_sec && entry_i.wr_pend == '0 &&
      !entry_i.ret_pend && !take_open && !entry_i.rel_req;

  always_comb begin
    entry_d      = entry_i;
    sec_set_o    = 1'b0;
    sec_drop_o   = 1'b0;
    loc_drop_o   = 1'b0;
    lbuf_clear_o = 1'b0;

    // start of the lookup
    if (entry_i.state == ENTRY_WAIT && start_i) begin
      entry_d.state  = ENTRY_LOOKUP;
      entry_d.op_req = 1'b1;
    end

    // issue and replay
    if (op_grant_i) begin
      entry_d.op_req    = 1'b0;
      entry_d.op_busy   = 1'b1;
      entry_d.kick_seen = 1'b0;
      entry_d.issued    = 1'b1;
      if (entry_i.op_kind == TP_READ) begin
        lbuf_clear_o = 1'b1;
      end
    end
    if (entry_i.op_busy && kick_i) begin
      entry_d.kick_seen = 1'b1;
    end
    if (entry_i.replay_wait && kick_i) begin
      entry_d.replay_wait = 1'b0;
      entry_d.op_req = 1'b1;
    end

    // a replayed operation goes again at once when a lock was released while it was in flight
    if (result) begin
      entry_d.op_busy = 1'b0;
    end
    if (replayed) begin
      if (entry_i.kick_seen || kick_i) begin
        entry_d.op_req = 1'b1;
      end else begin
        entry_d.replay_wait = 1'b1;
      end
    end

    // lookup result
    if (result && entry_i.op_kind == TP_READ && res_i.status == RES_DIR_VICTIM) begin
      entry_d.state         = ENTRY_DIR_VICTIM;
      entry_d.sec_valid     = 1'b1;
      entry_d.sec_line      = res_i.dvic_line;
      sec_set_o             = 1'b1;
      entry_d.loc           = '0;
      entry_d.loc.dir_valid = 1'b1;
      entry_d.loc.dir_set   = line_dir_set(entry_i.req.line);
      entry_d.loc.dir_way   = res_i.dvic_way;
      entry_d.dvic_way      = res_i.dvic_way;
      entry_d.dvic_dirty    = 1'b0;
      entry_d.dvic_absent   = res_i.dvic_absent;
      entry_d.vic_wb        = res_i.vic_wb;
      if (|res_i.dvic_targets) begin
        entry_d.dvic_pend   = 1'b1;
        entry_d.vic_targets = res_i.dvic_targets;
      end else begin
        entry_d.op_req  = 1'b1;
        entry_d.op_kind = TP_DIR_RELEASE;
        if (res_i.dvic_absent) begin
          entry_d.rel_req  = 1'b1;
          entry_d.rel_drop = 1'b1;
        end
      end
    end

    // A relocated line is moved out of the way the read needs. It is held like a directory
    // victim, and the home pass on its own row comes first.
    if (result && entry_i.op_kind == TP_READ && res_i.status == RES_MOVE_ON) begin
      entry_d.state         = ENTRY_DIR_VICTIM;
      entry_d.sec_valid     = 1'b1;
      entry_d.sec_line      = res_i.dvic_line;
      sec_set_o             = 1'b1;
      entry_d.loc           = '0;
      entry_d.loc.llc_valid = 1'b1;
      entry_d.loc.set       = res_i.data_set;
      entry_d.loc.way       = res_i.way;
      entry_d.ret_set       = res_i.data_set;
      entry_d.ret_way       = res_i.way;
      entry_d.dvic_dirty    = 1'b0;
      entry_d.dvic_absent   = 1'b0;
      entry_d.move_on       = 1'b1;
      entry_d.move_drop     = 1'b0;
      entry_d.moving        = 1'b1;
      entry_d.op_req        = 1'b1;
      entry_d.op_kind       = TP_DIR_RELEASE;
    end

    // reserved way of an earlier move-on
    if (result && entry_i.op_kind == TP_READ && res_i.status inside {RES_DONE, RES_MOVE_ON}) begin
      entry_d.reserve = '0;
    end

    if (lookup_done) begin
      entry_d.state         = ENTRY_SERVE;
      entry_d.loc.llc_valid = res_i.way_valid;
      entry_d.loc.set       = res_i.data_set;
      entry_d.loc.way       = res_i.way;
      entry_d.data_set      = res_i.data_set;
      entry_d.loc.dir_valid = res_i.dir_valid;
      entry_d.loc.dir_set   = line_dir_set(entry_i.req.line);
      entry_d.loc.dir_way   = res_i.dir_way;
      entry_d.way           = res_i.way;
      entry_d.way_valid     = res_i.way_valid;
      entry_d.dir_way       = res_i.dir_way;
      entry_d.dir_created   = res_i.dir_created;
      entry_d.out           = OUT_WAIT;
      if (res_i.ret_valid) begin
        entry_d.ret_pend  = 1'b1;
        entry_d.ret_dirty = res_i.ret_dirty;
        entry_d.ret_set   = res_i.data_set;
        entry_d.ret_way   = res_i.way;
      end
      entry_d.grant = res_i.grant;
      unique case (entry_i.op_kind)
        TP_EVICT: begin
          entry_d.chan = CHAN_ACK;
          entry_d.kind = RSP_EVICT_ACK;
        end
        TP_WRITEBACK: begin
          entry_d.chan = CHAN_ACK;
          entry_d.kind = RSP_WB_ACK;
          if (!res_i.stale && res_i.way_valid) begin
            entry_d.wr_need = 1'b1;
          end
          if (res_i.mem_write) begin
            entry_d.wr_need = 1'b1;
            entry_d.wr_mem  = 1'b1;
            entry_d.vic_wb  = res_i.vic_wb;
          end
          if (|res_i.snp_targets) begin
            entry_d.prim_pend    = 1'b1;
            entry_d.prim_targets = res_i.snp_targets;
            entry_d.snp_op       = res_i.snp_op;
            entry_d.pass_again   = 1'b1;
          end
        end
        TP_MAINT: begin
          entry_d.out = OUT_DELIVERED;
          // an evacuation whose pointed line is not moved takes it out like an invalidate
          if (res_i.ret_valid && !res_i.stale) begin
            entry_d.evacuate = 1'b0;
          end
          if (entry_i.evacuate && res_i.ret_valid && res_i.stale) begin
            entry_d.owed = 1'b1;
          end
          if (res_i.poison_err) begin
            entry_d.err = 1'b1;
          end
          if (|res_i.snp_targets) begin
            entry_d.prim_pend    = 1'b1;
            entry_d.prim_targets = res_i.snp_targets;
            entry_d.snp_op       = res_i.snp_op;
            entry_d.pass_again   = 1'b1;
            entry_d.maint_absent = res_i.absent;
            entry_d.vic_wb       = res_i.vic_wb;
          end
          if (res_i.mem_write) begin
            entry_d.mem_wait = 1'b1;
          end
        end
        default: begin
          entry_d.chan = res_i.dataless && !res_i.poison_err ? CHAN_RSP : CHAN_RDATA;
          entry_d.kind = RSP_GRANT_E;
          if (res_i.poison_err) begin
            entry_d.err = 1'b1;
          end else begin
            if (|res_i.snp_targets) begin
              entry_d.prim_pend    = 1'b1;
              entry_d.prim_targets = res_i.snp_targets;
              entry_d.snp_op       = res_i.snp_op;
            end
            if (res_i.data_read) begin
              entry_d.array_wait = 1'b1;
              entry_d.early      = !(|res_i.snp_targets) && !res_i.fill && !res_i.dataless;
            end
            if (res_i.fill) begin
              entry_d.ar_req    = !ar_sent_i;
              entry_d.fill_wait = 1'b1;
              entry_d.wr_need   = 1'b1;
            end
            if (res_i.absent && !res_i.fill) begin
              entry_d.fill_after_snoop = 1'b1;
              entry_d.wr_need          = 1'b1;
            end
            if (res_i.vic_valid) begin
              entry_d.sec_valid     = 1'b1;
              entry_d.sec_line      = res_i.vic_line;
              sec_set_o             = 1'b1;
              entry_d.vic_wb        = res_i.vic_wb;
              entry_d.vic_llc_dirty = res_i.vic_llc_dirty;
              if (|res_i.vic_targets) begin
                entry_d.vic_pend    = 1'b1;
                entry_d.vic_targets = res_i.vic_targets;
              end else begin
                entry_d.rel_req  = 1'b1;
                entry_d.rel_drop = !res_i.vic_llc_dirty;
              end
            end
          end
        end
      endcase
    end

    // directory victim released, its dirty data goes to the way returned
    // and a relocated one is taken out of its way after that
    if (result && res_i.status == RES_DONE && entry_i.op_kind == TP_DIR_RELEASE) begin
      entry_d.loc.dir_valid = 1'b0;
      loc_drop_o            = 1'b1;
      if (res_i.ret_valid) begin
        entry_d.loc.llc_valid = 1'b1;
        entry_d.loc.set       = res_i.data_set;
        entry_d.loc.way       = res_i.way;
        entry_d.ret_pend      = 1'b1;
        entry_d.ret_dirty     = res_i.ret_dirty;
        entry_d.ret_set       = res_i.data_set;
        entry_d.ret_way       = res_i.way;
      end
      // The home pass of a move-on locks the entry on the line's own row. In the classic policy
      // the holders are snooped and the line is released as a directory victim.
      if (entry_i.move_on) begin
        entry_d.loc.dir_valid = res_i.dir_valid;
        entry_d.loc.dir_set   = line_dir_set(entry_i.sec_line);
        entry_d.loc.dir_way   = res_i.dir_way;
        entry_d.dvic_way      = res_i.dir_way;
        entry_d.move_drop     = !res_i.stale;
        entry_d.owed          = res_i.ret_valid && res_i.stale;
        entry_d.wr_sec        = 1'b1;
        if (!res_i.ret_valid && res_i.dir_valid) begin
          entry_d.move_on = 1'b0;
          entry_d.wr_sec  = 1'b0;
          if (|res_i.snp_targets) begin
            entry_d.dvic_pend   = 1'b1;
            entry_d.vic_targets = res_i.snp_targets;
          end else begin
            entry_d.op_req  = 1'b1;
            entry_d.op_kind = TP_DIR_RELEASE;
          end
        end
      end else if (entry_i.dvic_dirty && res_i.way_valid) begin
        entry_d.loc.llc_valid = 1'b1;
        entry_d.loc.set       = res_i.data_set;
        entry_d.loc.way       = res_i.way;
        entry_d.wr_pend       = '1;
        entry_d.wr_sec        = 1'b1;
        entry_d.wr_set        = res_i.data_set;
        entry_d.wr_way        = res_i.way;
      end else begin
        entry_d.wr_sec = 1'b1;
      end
    end

    // return of a relocated line, the line passes to a slot with the result
    if (take_ready) begin
      entry_d.ret_pend = 1'b0;
      entry_d.op_req   = 1'b1;
      entry_d.op_kind  = TP_MOVE_TAKE;
    end
    // The way of a move-on passes from the record to the reservation at the take's result.
    if (take_done) begin
      entry_d.loc.llc_valid = 1'b0;
      loc_drop_o            = 1'b1;
      entry_d.owed          = 1'b0;
      if (entry_i.moving) begin
        entry_d.reserve.valid = 1'b1;
        entry_d.reserve.set   = entry_i.ret_set;
        entry_d.reserve.way   = entry_i.ret_way;
      end
    end

    // back to the lookup once the directory victim or the moved line is gone
    if (dvic_finish) begin
      entry_d.move_on     = 1'b0;
      entry_d.move_drop   = 1'b0;
      entry_d.moving      = 1'b0;
      entry_d.state       = ENTRY_LOOKUP;
      entry_d.sec_valid   = 1'b0;
      sec_drop_o          = 1'b1;
      entry_d.loc         = '0;
      loc_drop_o          = 1'b1;
      entry_d.wr_sec      = 1'b0;
      entry_d.dvic_dirty  = 1'b0;
      entry_d.dvic_absent = 1'b0;
      entry_d.op_req      = 1'b1;
      entry_d.op_kind     = TP_READ;
    end
  end

  assign entry_o = entry_d;

  // the tag pipeline sees a new record in the cycle of its result
  assign loc_update_o = result && !replayed;

  // operation
  assign op_valid_o = entry_i.op_req && !parked;
  always_comb begin
    op_o = '0;
    op_o.op = entry_i.op_kind;
    op_o.req = entry_i.req.op;
    op_o.src = SRC_TRACKER;
    op_o.line        = entry_i.op_kind == TP_DIR_RELEASE ||
                       (entry_i.op_kind == TP_MOVE_TAKE && entry_i.state == ENTRY_DIR_VICTIM) ?
                       entry_i.sec_line : entry_i.req.line;
    op_o.core = entry_i.req.core;
    op_o.part = entry_i.req.part;
    op_o.tracker = trk_id_t'(INDEX);
    op_o.dirty       = entry_i.op_kind == TP_MOVE_TAKE ? entry_i.ret_dirty :
                       entry_i.maint || entry_i.req.op == REQ_WRITEBACK ? entry_i.pass_dirty :
                       entry_i.dvic_dirty;
    op_o.set = entry_i.ret_set;
    op_o.way = entry_i.op_kind == TP_MOVE_TAKE || entry_i.move_on ? entry_i.ret_way : entry_i.way;
    op_o.dir_way = entry_i.op_kind == TP_DIR_RELEASE || entry_i.move_on ? entry_i.dvic_way :
                   entry_i.dir_way;
    op_o.way_valid = entry_i.way_valid;
    op_o.dir_created = entry_i.dir_created;
    op_o.maint = entry_i.maint ? entry_i.maint_op : MAINT_NONE;
    op_o.snooped = entry_i.pass_snooped;
    op_o.evacuate = entry_i.evacuate;
    op_o.move_on = entry_i.move_on;
    op_o.place = entry_i.move_on && entry_i.move_drop ? PLACE_DROP : PLACE_MASK;
  end

  // assertions
  `SOL_ASSERT(grant_when_valid, op_grant_i |-> op_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(parked_request_kept, entry_i.op_req && parked |=> entry_i.op_req, clk_i, rst_ni)
  `SOL_ASSERT(cancel_replays, result && res_i.cancel |-> res_i.status == RES_REPLAY, clk_i, rst_ni)
  `SOL_ASSERT(result_for_this,
              res_valid_i |-> res_i.tracker == trk_id_t'(INDEX) && res_i.src == SRC_TRACKER, clk_i,
              rst_ni)
  `SOL_ASSERT(
      hand_over_from_read_or_take,
      result && res_i.rel_valid |-> entry_i.op_kind inside {TP_READ, TP_MOVE_TAKE, TP_MAINT},
      clk_i, rst_ni)
  `SOL_ASSERT(result_when_busy, res_valid_i |-> entry_i.op_busy, clk_i, rst_ni)
  `SOL_ASSERT(take_after_entry_freed,
              take_ready |-> entry_i.state inside {ENTRY_SERVE, ENTRY_DIR_VICTIM}, clk_i, rst_ni)
  `SOL_ASSERT(return_only_once, result && res_i.ret_valid |-> !entry_i.ret_pend && !take_open,
              clk_i, rst_ni)
  `SOL_ASSERT(dir_victim_only_for_read,
              result && entry_i.op_kind != TP_READ |-> !(res_i.status inside {RES_DIR_VICTIM, RES_MOVE_ON}),
              clk_i, rst_ni)
  `SOL_ASSERT(move_on_only_in_lookup,
              entry_i.move_on |-> entry_i.state == ENTRY_DIR_VICTIM && !entry_i.maint, clk_i,
              rst_ni)
  `SOL_ASSERT(move_on_take_from_read_way,
              result && entry_i.move_on && entry_i.op_kind == TP_DIR_RELEASE && res_i.ret_valid |->
                  res_i.data_set == entry_i.ret_set && res_i.way == entry_i.ret_way,
              clk_i, rst_ni)
  `SOL_ASSERT(read_result_kind,
              result && entry_i.op_kind == TP_READ && res_i.status == RES_DONE |-> $onehot
              ({res_i.poison_err, res_i.dataless, res_i.data_read, res_i.fill || res_i.absent}),
              clk_i, rst_ni)
  `SOL_ASSERT(fill_is_miss, result && res_i.fill |-> !res_i.llc_hit, clk_i, rst_ni)
  `SOL_ASSERT(
      absent_read_has_way,
      result && res_i.status == RES_DONE && res_i.absent && entry_i.op_kind != TP_MAINT |-> entry_i.op_kind == TP_READ && res_i.way_valid,
      clk_i, rst_ni)
  `SOL_ASSERT(absent_victim_release_once,
              result && res_i.status == RES_DIR_VICTIM && res_i.dvic_absent |-> !entry_i.rel_req,
              clk_i, rst_ni)
  `SOL_ASSERT(victim_has_holders,
              result && res_i.status == RES_DONE && res_i.vic_valid |-> |res_i.vic_targets, clk_i,
              rst_ni)
  `SOL_ASSERT(one_secondary_line, sec_set_o |-> !entry_i.sec_valid, clk_i, rst_ni)
  `SOL_ASSERT(fill_only_for_read,
              result && res_i.fill |-> lookup_done && entry_i.op_kind == TP_READ, clk_i, rst_ni)
  `SOL_ASSERT(maint_code_only_internal, op_valid_o && op_o.maint != MAINT_NONE |-> entry_i.maint,
              clk_i, rst_ni)
  `SOL_ASSERT(
      owed_from_state,
      entry_i.owed == ((entry_i.ret_pend || take_open) && ((entry_i.move_on && !entry_i.move_drop) || entry_i.evacuate)),
      clk_i, rst_ni)
  `SOL_ASSERT(owed_take_hands_over, take_done && entry_i.owed |-> res_i.rel_valid, clk_i, rst_ni)
  `SOL_ASSERT(moving_only_in_lookup,
              entry_i.moving |-> entry_i.state == ENTRY_DIR_VICTIM && !entry_i.maint, clk_i, rst_ni)
  `SOL_ASSERT(
      reserve_from_record,
      take_done && entry_i.moving |-> entry_i.loc.llc_valid && entry_i.loc.set == entry_i.ret_set && entry_i.loc.way == entry_i.ret_way,
      clk_i, rst_ni)
  `SOL_ASSERT(reserve_in_read_set, entry_i.reserve.valid |-> entry_i.reserve.set == line_set(
                                   entry_i.req.line), clk_i, rst_ni)
  `SOL_ASSERT(maint_snoops_once, result && entry_i.pass_snooped |-> res_i.snp_targets == '0, clk_i,
              rst_ni)

endmodule

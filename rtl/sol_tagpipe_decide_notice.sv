`include "sol_assert.svh"

module sol_tagpipe_decide_notice
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          valid_i,
    input  tp_op_t        op_i,
    input  tag_look_t     tag_i,
    input  dir_look_t     dir_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  decide_facts_t facts_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  repl_policy_e  repl_i,
    input  incl_policy_e  incl_i,
    output decision_t     decision_o
);

  localparam logic [RRPV_W-1:0] RRPV_INSERT = RRPV_W'(2);

  set_t       set;
  core_vec_t  requester;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_entry_t dir_entry;
  logic       lost;
  logic       victim_priv;
  logic       victim_dirty;
  line_t      victim_line;
  logic       victim_dir_found;
  dir_way_t   victim_dir_way;
  logic       ptr_hit;
  logic       absent;
  logic       alloc_valid;
  way_t       alloc_way;
  logic       alloc_from_victim;
  logic       listed;
  logic       owner_writeback;
  logic       sender_dirty;
  logic       drop_allowed;
  logic       last_holder;
  logic       moved_here;
  logic       way_locked;
  dir_entry_t dir_new;

  assign set               = facts_i.set;
  assign requester         = facts_i.requester;
  assign hit_entry         = facts_i.hit_entry;
  assign dir_entry         = facts_i.dir_entry;
  assign lost              = facts_i.lost;
  assign victim_priv       = facts_i.victim_priv;
  assign victim_dirty      = facts_i.victim_dirty;
  assign victim_line       = facts_i.victim_line;
  assign victim_dir_found  = facts_i.victim_dir_found;
  assign victim_dir_way    = facts_i.victim_dir_way;
  assign ptr_hit           = facts_i.ptr_hit;
  assign absent            = facts_i.absent;
  assign alloc_valid       = facts_i.alloc_valid;
  assign alloc_way         = facts_i.alloc_way;
  assign alloc_from_victim = facts_i.alloc_from_victim;
  assign way_locked        = facts_i.way_locked;

  // a listed sender of an Evict or of a stale WriteBack leaves, the last one frees the entry
  assign listed            = dir_i.hit && dir_entry.sharers[op_i.core];

  assign owner_writeback   = dir_i.hit && dir_entry.state == DIR_EXCLUSIVE && dir_entry.sharers == requester;
  assign sender_dirty      = dir_i.marked && op_i.snooped && op_i.dirty;
  assign drop_allowed      = incl_i == POLICY_NON_INCLUSIVE;

  // the entry of a line being moved out still points at the way the read wants
  assign moved_here = dir_i.hit && dir_entry.ptr_valid && dir_entry.ptr_set == op_i.set &&
      dir_entry.ptr_way == op_i.way && !tag_i.hit;

  always_comb begin
    dir_new = dir_entry;
    dir_new.sharers = dir_entry.sharers & ~requester;
    last_holder = dir_new.sharers == '0;
    if (last_holder) begin
      dir_new = '0;
    end
  end

  always_comb begin
    decision_t  d;
    tag_entry_t tag_new;
    dir_entry_t undo_entry;
    way_t       way;
    logic       from_victim;

    d           = decision_init(op_i, tag_i, dir_i);
    tag_new     = '0;
    undo_entry  = '0;
    way         = '0;
    from_victim = 1'b0;

    unique case (op_i.op)

      // evict notice
      TP_EVICT: begin
        if (listed) begin
          if (last_holder) begin
            if (tag_i.hit) begin
              d.tag_entries[tag_i.hit_way].priv = 1'b0;
            end
            if (ptr_hit) begin
              d.res.ret_valid = 1'b1;
              d.res.ret_dirty = dir_entry.reloc_dirty;
            end
          end
          d.dir_entries[dir_i.hit_way] = dir_new;
        end else begin
          d.res.stale = 1'b1;
        end
      end

      // writeback notice
      TP_WRITEBACK: begin
        if (owner_writeback || lost || sender_dirty) begin
          if (dir_i.hit) begin
            d.dir_entries[dir_i.hit_way] = dir_new;
          end
          if (ptr_hit) begin
            d.res.ret_valid = 1'b1;
            d.res.ret_dirty = 1'b1;
          end else if (tag_i.hit) begin
            d.tag_entries[tag_i.hit_way].dirty = 1'b1;
            d.tag_entries[tag_i.hit_way].priv  = dir_i.hit && !last_holder;
            d.res.way                          = tag_i.hit_way;
            d.res.way_valid                    = 1'b1;
          end else if (absent || sender_dirty) begin
            // An absent line is placed in the LLC again, dirty and without holders. A held
            // victim is dropped to an absent entry, which only the non-inclusive policy keeps
            // and only while its entry is there. With no way to take, the line goes to memory
            // through the entry reserved at issue, because relocated, quarantined and held ways
            // can stay so indefinitely. Only a lock outside the retired ways makes it replay.
            if (alloc_valid && !(alloc_from_victim && victim_priv && (!victim_dir_found || !drop_allowed))) begin
              way           = alloc_way;
              from_victim   = alloc_from_victim;
              tag_new.valid = 1'b1;
              tag_new.dirty = 1'b1;
              tag_new.part  = op_i.part;
              tag_new.tag   = line_llc_tag(op_i.line);
              tag_new.home  = set;
              if (from_victim) begin
                d.cam_llc        = 1'b1;
                d.victim_line    = victim_line;
                d.victim_read    = victim_dirty;
                d.victim_release = victim_dirty;
                if (victim_priv) begin
                  d.dir_entries[victim_dir_way] = dir_make_absent(d.dir_entries[victim_dir_way]);
                end
              end
              d.tag_entries[way] = tag_new;
              d.res.way          = way;
              d.res.way_valid    = 1'b1;
              d.repl             = repl_insert(repl_i, tag_i, from_victim, way, RRPV_INSERT);
            end else if (way_locked) begin
              d.dir_entries = dir_i.entries;
              d.res.status  = RES_REPLAY;
            end else begin
              d.wb_only       = 1'b1;
              d.victim_line   = op_i.line;
              d.res.mem_write = 1'b1;
            end
          end else begin
            // the tag was quarantined, so the data has no place left
            d.res.stale = 1'b1;
          end

          // In a marked set the entry that names the owner may be lost, so the sender is
          // snooped and its WriteBack is kept on a dirty answer in a second pass.
        end else if (dir_i.marked && !op_i.snooped) begin
          d.res.snp_targets = requester;
          d.res.snp_op      = SNP_INVALIDATE;

          // A stale sender that is still listed lost its data to a SnpDowngrade and holds
          // nothing now, so it is removed.
        end else begin
          d.res.stale = 1'b1;
          if (listed) begin
            if (last_holder) begin
              if (tag_i.hit) begin
                d.tag_entries[tag_i.hit_way].priv = 1'b0;
              end
              if (ptr_hit) begin
                d.res.ret_valid = 1'b1;
                d.res.ret_dirty = dir_entry.reloc_dirty;
              end
            end
            d.dir_entries[dir_i.hit_way] = dir_new;
          end
        end
      end

      // Home pass of a relocated line that a read moves out of (op.set, op.way). The location
      // comes from the op, because the entry may be gone.
      TP_DIR_RELEASE: if (op_i.move_on) begin
        d.res.data_set = op_i.set;
        d.res.way      = op_i.way;
        if (moved_here) begin
          d.res.dir_way   = dir_i.hit_way;
          d.res.dir_valid = 1'b1;
          unique case (incl_i)
            POLICY_CLASSIC: begin
              d.res.snp_targets   = dir_entry.sharers;
              d.res.snp_op        = SNP_INVALIDATE;
              d.count_incl_victim = 1'b1;
            end
            POLICY_NON_INCLUSIVE: begin
              d.dir_entries[dir_i.hit_way] = dir_make_absent(dir_entry);
              d.res.ret_valid              = 1'b1;
              d.res.ret_dirty              = dir_entry.reloc_dirty;
              d.res.way_valid              = 1'b1;
            end
            default: begin
              d.dir_entries[dir_i.hit_way] = dir_clear_pointer(dir_entry);
              d.res.ret_valid              = 1'b1;
              d.res.ret_dirty              = dir_entry.reloc_dirty;
              d.res.stale                  = 1'b1;
              d.res.way_valid              = 1'b1;
            end
          endcase

          // The entry was lost, so the line is dropped to memory. Beside a home copy or an entry
          // elsewhere the relocated copy is the older one and is dropped without a write.
        end else begin
          d.res.ret_valid = 1'b1;
          d.res.ret_dirty = !dir_i.hit && !tag_i.hit;
          d.res.way_valid = 1'b1;
          d.move_lost     = !dir_i.hit && !tag_i.hit;
        end

        // directory victim released after its snoops
      end else begin
        if (dir_i.hit) begin
          d.dir_entries[dir_i.hit_way] = '0;
        end
        if (ptr_hit) begin
          d.res.ret_valid = 1'b1;
          d.res.ret_dirty = dir_entry.reloc_dirty || op_i.dirty;
        end else if (tag_i.hit) begin
          d.tag_entries[tag_i.hit_way].priv  = 1'b0;
          d.tag_entries[tag_i.hit_way].dirty = hit_entry.dirty || op_i.dirty;
          d.res.way                          = tag_i.hit_way;
          d.res.way_valid                    = op_i.dirty;
        end
      end

      // undo of a read miss whose fill failed
      TP_UNDO: begin
        if (tag_i.hit && op_i.way_valid && tag_i.hit_way == op_i.way) begin
          d.tag_entries[tag_i.hit_way] = '0;
        end
        if (dir_i.hit && dir_entry.sharers[op_i.core]) begin
          undo_entry = dir_entry;
          undo_entry.sharers = dir_entry.sharers & ~requester;
          if (op_i.dir_created || undo_entry.sharers == '0) begin
            undo_entry = '0;
          end else begin
            // a read of an absent line kept its entry, which loses the way again
            undo_entry.llc_absent = 1'b1;
          end
          d.dir_entries[dir_i.hit_way] = undo_entry;
        end
      end

      default: ;
    endcase

    decision_o = d;
  end

  // the issue stage reserves an entry for exactly these WriteBacks
  `SOL_ASSERT(writeback_to_memory_reserved,
              valid_i && op_i.op == TP_WRITEBACK && decision_o.wb_only |->
                  incl_i == POLICY_NON_INCLUSIVE || op_i.snooped,
              clk_i, rst_ni)
  `SOL_ASSERT(notice_takes_no_slot,
              valid_i |-> !decision_o.take_valid && !decision_o.reloc_read && !decision_o.ptr_read,
              clk_i, rst_ni)

endmodule

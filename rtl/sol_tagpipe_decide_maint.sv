`include "sol_assert.svh"

module sol_tagpipe_decide_maint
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
    input  incl_policy_e  incl_i,
    input  way_vec_t      retired_i,
    input  logic          cache_walk_i,
    output decision_t     decision_o
);

  set_t         set;
  dir_set_t     dir_set;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t   hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_entry_t   dir_entry;
  core_vec_t    holders;
  core_vec_t    maint_snoops;
  logic         relocated_left;
  logic         maint_dirty;
  logic         ptr_hit;
  logic         found;
  way_t         found_way;
  set_t         found_set;
  logic         reloc_slot_any;
  slot_id_t     reloc_slot_pick;
  logic         absent;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t   walk_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_way_vec_t pointer_hit;
  dir_way_t     pointer_way;
  dir_way_vec_t orphan;
  dir_way_t     orphan_way;
  logic         orphan_locked;
  logic         home_row;
  logic         orphan_line;
  logic         answer_to_entry;
  dir_way_vec_t dir_listed;
  dir_way_t     dir_listed_way;
  way_vec_t     tag_listed;
  way_t         tag_listed_way;

  assign set             = facts_i.set;
  assign dir_set         = facts_i.dir_set;
  assign hit_entry       = facts_i.hit_entry;
  assign dir_entry       = facts_i.dir_entry;
  assign holders         = facts_i.holders;
  assign maint_snoops    = facts_i.maint_snoops;
  assign maint_dirty     = facts_i.maint_dirty;
  assign ptr_hit         = facts_i.ptr_hit;
  assign found           = facts_i.found;
  assign found_way       = facts_i.found_way;
  assign found_set       = facts_i.found_set;
  assign reloc_slot_any  = facts_i.reloc_slot_any;
  assign reloc_slot_pick = facts_i.reloc_slot_pick;
  assign absent          = facts_i.absent;
  assign walk_entry      = tag_i.entries[op_i.way];

  // walker checks on the directory row: entries that point at the op's way, and entries of this
  // set that are at home but match no tag
  always_comb begin
    for (int e = 0; e < DIR_WAYS; e++) begin
      line_t entry_line;
      logic  tag_match;
      entry_line = {dir_i.entries[e].tag, dir_set};
      tag_match  = 1'b0;
      for (int w = 0; w < LLC_WAYS; w++) begin
        tag_match |= tag_i.entries[w].valid && !tag_i.quarantine[w] && !tag_i.entries[w].relocated &&
                     tag_i.entries[w].tag == line_llc_tag(entry_line);
      end
      pointer_hit[e] = dir_i.entries[e].valid && !dir_i.quarantine[e] && dir_i.entries[e].ptr_valid &&
                       dir_i.entries[e].ptr_set == op_i.set && dir_i.entries[e].ptr_way == op_i.way;
      orphan[e] = dir_i.entries[e].valid && !dir_i.quarantine[e] && !dir_i.entries[e].ptr_valid &&
                  !dir_i.entries[e].llc_absent && line_set(entry_line) == set && !tag_match;
    end
  end

  assign pointer_way   = first_way(pointer_hit);
  assign orphan_way    = first_way(orphan);
  assign orphan_locked = |(orphan & dir_i.lock);
  assign home_row      = set == op_i.set;

  // The line's entry is at home but its tag is gone, which only a quarantined tag of the set
  // leaves behind. The command serves it as LLC-absent, and a dirty answer goes to memory for
  // invalidate as well, because the LLC copy that invalidate would discard is already lost.
  assign orphan_line     = dir_i.hit && !dir_entry.llc_absent && !found;
  assign answer_to_entry = orphan_line || (absent && op_i.maint != MAINT_INVALIDATE);

  // Scan candidates at or after the op's index. A private line of an unmarked set has an entry,
  // so the directory scan reached it. A relocated line is reached only through its home entry.
  always_comb begin
    for (int e = 0; e < DIR_WAYS; e++) begin
      dir_listed[e] = dir_i.entries[e].valid && !dir_i.quarantine[e] && dir_way_t'(e) >= op_i.dir_way;
    end
    for (int w = 0; w < LLC_WAYS; w++) begin
      tag_listed[w] = tag_i.entries[w].valid && !tag_i.quarantine[w] && !tag_i.entries[w].relocated &&
                      (!tag_i.entries[w].priv || dir_i.marked) && way_t'(w) >= op_i.way;
    end
  end

  assign dir_listed_way = first_way(dir_listed);
  assign tag_listed_way = first_way(tag_listed);

  // relocated ways left for the tag scan of a whole-cache invalidation
  always_comb begin
    relocated_left = 1'b0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      relocated_left |= tag_i.entries[w].valid && !tag_i.quarantine[w] && tag_i.entries[w].relocated;
    end
  end

  always_comb begin
    decision_t d;

    d = decision_init(op_i, tag_i, dir_i);

    unique case (op_i.op)

      // maintenance by address, first the snoops, then the final rows and the writeback
      TP_MAINT: begin
        d.res.way       = found_way;
        d.res.way_valid = found;
        d.res.data_set  = found_set;
        d.res.dir_way   = dir_i.hit_way;
        d.res.dir_valid = dir_i.hit;

        // An evacuation whose line has already left the retired ways does nothing. In the
        // relocating policy a held line with an entry moves instead of being back-invalidated.
        if (op_i.evacuate && !(found && retired_i[found_way])) begin
          d.res.way_valid = 1'b0;
        end else if (op_i.evacuate && !op_i.snooped && incl_i == POLICY_RELOCATING && dir_i.hit &&
                     holders != '0) begin
          if (ptr_hit) begin
            d.dir_entries[dir_i.hit_way] = dir_clear_pointer(dir_entry);
            d.res.ret_valid              = 1'b1;
            d.res.ret_dirty              = dir_entry.reloc_dirty;
            d.res.stale                  = 1'b1;
          end else if (reloc_slot_any) begin
            d.tag_entries[tag_i.hit_way] = '0;
            d.take_valid                 = 1'b1;
            d.take.slot                  = reloc_slot_pick;
            d.take.kind                  = MOVE_RELOCATE;
            d.take.line                  = op_i.line;
            d.take.part                  = hit_entry.part;
            d.take.dirty                 = hit_entry.dirty;
            d.take.dir_way               = dir_i.hit_way;
            d.take.source                = set;
            d.reloc_read                 = 1'b1;
            d.res.rel_valid              = 1'b1;
            d.res.vic_line               = op_i.line;
            d.hold_dir_valid             = 1'b1;
            d.hold_dir_way               = dir_i.hit_way;
          end else begin
            d.res.status = RES_REPLAY;
          end
        end else if (!op_i.snooped && maint_snoops != '0) begin
          d.res.snp_targets = maint_snoops;
          d.res.snp_op      = op_i.maint == MAINT_CLEAN ? SNP_DOWNGRADE : SNP_INVALIDATE;

          // an absent line has no way, so a dirty answer goes to memory through an entry
          if (answer_to_entry) begin
            d.res.absent  = 1'b1;
            d.wb_only     = 1'b1;
            d.victim_line = op_i.line;
          end
        end else begin
          if (op_i.maint == MAINT_CLEAN) begin
            if (dir_i.hit) begin
              d.dir_entries[dir_i.hit_way].state       = DIR_SHARED;
              d.dir_entries[dir_i.hit_way].reloc_dirty = 1'b0;
            end
            if (tag_i.hit) begin
              d.tag_entries[tag_i.hit_way].dirty = 1'b0;
            end
          end else begin
            if (dir_i.hit) begin
              d.dir_entries[dir_i.hit_way] = '0;
            end
            if (tag_i.hit) begin
              d.tag_entries[tag_i.hit_way] = '0;
            end

            // the relocated way is invalidated by the tracker's take on its own row
            if (ptr_hit) begin
              d.res.ret_valid = 1'b1;
            end
          end
          // without a dirty answer memory may be older than the lost LLC copy
          if (orphan_line && op_i.maint != MAINT_INVALIDATE && !op_i.dirty) begin
            d.res.poison_err = 1'b1;
          end
          if (op_i.maint != MAINT_INVALIDATE && maint_dirty) begin
            d.victim_line    = op_i.line;
            d.victim_read    = 1'b1;
            d.victim_release = 1'b1;
            d.res.mem_write  = 1'b1;
            d.ptr_read       = ptr_hit;
          end
        end
      end

      // Walker operations. A found line comes back in vic_line with llc_hit, and way_valid stays
      // clear so that the write register claims no way for it.
      TP_WALK: begin
        d.res.way = op_i.way;
        unique case (op_i.walk)
          // On the target's home row an entry of the target set without a tag comes after
          // the pointers. One that is locked may be a line on the move, so the row is read again.
          WALK_POINTER: begin
            if (|pointer_hit) begin
              d.res.llc_hit  = 1'b1;
              d.res.dir_way  = pointer_way;
              d.res.vic_line = {dir_i.entries[pointer_way].tag, dir_set};
            end else if (home_row && orphan_locked) begin
              d.res.status = RES_REPLAY;
            end else if (home_row && |orphan) begin
              d.res.llc_hit  = 1'b1;
              d.res.absent   = 1'b1;
              d.res.dir_way  = orphan_way;
              d.res.vic_line = {dir_i.entries[orphan_way].tag, dir_set};
            end
          end

          // A scan flags a row whose lost contents no pass can reach. In the non-inclusive policy
          // a marked set may have lost an absent entry, which has no tag either.
          WALK_DIR: begin
            d.res.llc_hit = |dir_listed;
            d.res.dir_way = dir_listed_way;
            d.res.vic_line = {dir_i.entries[dir_listed_way].tag, dir_set};
            d.res.absent = dir_i.entries[dir_listed_way].llc_absent;

            // A whole-cache invalidation releases quarantined entries. The set stays marked
            // through its record until the job ends, so the tag scan still serves its private
            // lines with a snoop of every core.
            if (cache_walk_i) begin
              for (int e = 0; e < DIR_WAYS; e++) begin
                if (dir_i.quarantine[e]) begin
                  d.dir_entries[e]    = '0;
                  d.dir_quarantine[e] = 1'b0;
                end
              end
            end else begin
              d.res.poison_err = |dir_i.quarantine || (incl_i == POLICY_NON_INCLUSIVE && dir_i.marked);
            end
          end

          // After the directory scan of a whole-cache invalidation every pointer has been
          // served, so a relocated way still valid has lost its pointer and is flagged.
          WALK_TAGS: begin
            d.res.llc_hit    = |tag_listed;
            d.res.way        = tag_listed_way;
            d.res.vic_line   = {tag_i.entries[tag_listed_way].tag, set};
            d.res.poison_err = tag_i.quarantine_any || (cache_walk_i && relocated_left);
          end

          // The release writes nothing to memory. The pointer walk has served every entry of
          // this set without a tag, and one found now is refused, because its line may be here.
          WALK_RELEASE: begin
            if (tag_i.quarantine[op_i.way]) begin
              if (tag_i.lock[op_i.way] || orphan_locked) begin
                d.res.status = RES_REPLAY;
              end else if (|orphan) begin
                d.res.poison_err = 1'b1;
              end else begin
                d.tag_entries[op_i.way]    = '0;
                d.tag_quarantine[op_i.way] = 1'b0;
              end
            end
          end

          default: begin
            d.res.llc_hit    = walk_entry.valid && !tag_i.quarantine[op_i.way];
            d.res.vic_line   = {walk_entry.tag, walk_entry.relocated ? walk_entry.home : set};
            d.res.poison_err = tag_i.quarantine[op_i.way];
          end
        endcase
      end

      default: ;
    endcase

    decision_o = d;
  end

  `SOL_ASSERT(
      walk_leaves_directory,
      valid_i && op_i.op == TP_WALK && !(cache_walk_i && op_i.walk == WALK_DIR) |-> decision_o.dir_entries == dir_i.entries && !decision_o.take_valid,
      clk_i, rst_ni)
  `SOL_ASSERT(entry_without_tag_only_beside_quarantine,
              valid_i && op_i.op == TP_MAINT && orphan_line |-> tag_i.quarantine_any, clk_i, rst_ni)
  `SOL_ASSERT(cache_walk_releases_quarantine,
              valid_i && op_i.op == TP_WALK && op_i.walk == WALK_DIR && cache_walk_i |->
                  decision_o.dir_quarantine == '0,
              clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_tagpipe_decide_read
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

  localparam logic [RRPV_W-1:0] RRPV_HIT = '0;
  localparam logic [RRPV_W-1:0] RRPV_INSERT = RRPV_W'(2);

  set_t       set;
  dir_set_t   dir_set;
  core_vec_t  requester;
  tag_entry_t hit_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  dir_entry_t dir_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  core_vec_t  others;
  logic       owned;
  logic       unknown_holders;
  logic       victim_priv;
  logic       victim_dirty;
  line_t      victim_line;
  dir_way_t   victim_dir_way;
  logic       ptr_hit;
  logic       found;
  logic       found_dirty;
  way_t       found_way;
  set_t       found_set;
  logic       reloc_slot_any;
  slot_id_t   reloc_slot_pick;
  logic       absent_read;
  logic       absent_lost;
  logic       alloc_valid;
  way_t       alloc_way;
  logic       alloc_from_victim;
  logic       slot_needed;
  logic       victim_dir_found;

  assign set               = facts_i.set;
  assign dir_set           = facts_i.dir_set;
  assign requester         = facts_i.requester;
  assign hit_entry         = facts_i.hit_entry;
  assign dir_entry         = facts_i.dir_entry;
  assign others            = facts_i.others;
  assign owned             = facts_i.owned;
  assign unknown_holders   = facts_i.unknown_holders;
  assign victim_priv       = facts_i.victim_priv;
  assign victim_dirty      = facts_i.victim_dirty;
  assign victim_line       = facts_i.victim_line;
  assign victim_dir_way    = facts_i.victim_dir_way;
  assign ptr_hit           = facts_i.ptr_hit;
  assign found             = facts_i.found;
  assign found_dirty       = facts_i.found_dirty;
  assign found_way         = facts_i.found_way;
  assign found_set         = facts_i.found_set;
  assign reloc_slot_any    = facts_i.reloc_slot_any;
  assign reloc_slot_pick   = facts_i.reloc_slot_pick;
  assign absent_read       = facts_i.absent_read;
  assign absent_lost       = facts_i.absent_lost;
  assign alloc_valid       = facts_i.alloc_valid;
  assign alloc_way         = facts_i.alloc_way;
  assign alloc_from_victim = facts_i.alloc_from_victim;
  assign victim_dir_found  = facts_i.victim_dir_found;

  always_comb begin
    decision_t  d;
    tag_entry_t tag_new;
    dir_entry_t dir_new;
    way_t       way;
    dir_way_t   entry_way;
    logic       entry_needed;
    logic       entry_placed;
    logic       from_victim;
    logic       llc_dirty;
    logic       allocating;
    logic       way_taken;
    logic       drop_valid;
    dir_way_t   drop_way;

    d            = decision_init(op_i, tag_i, dir_i);

    tag_new      = '0;
    dir_new      = '0;
    way          = '0;
    entry_way    = '0;
    entry_needed = 1'b0;
    entry_placed = 1'b0;
    slot_needed  = 1'b0;
    from_victim  = 1'b0;
    llc_dirty    = 1'b0;
    allocating   = 1'b0;
    way_taken    = 1'b1;
    drop_valid   = 1'b0;
    drop_way     = '0;

    unique case (op_i.op)

      // read hit, or a read that finds its line LLC-absent
      TP_READ: begin
        if (found || absent_read || absent_lost) begin
          dir_new.valid   = 1'b1;
          dir_new.tag     = line_dir_tag(op_i.line);
          dir_new.state   = DIR_EXCLUSIVE;
          dir_new.sharers = requester;
          if (found) begin
            way            = found_way;
            tag_new        = hit_entry;
            llc_dirty      = found_dirty;
            d.res.data_set = found_set;
          end

          if (op_i.req == REQ_READ_SHARED && !unknown_holders) begin
            if (others == '0) begin
              d.res.grant = GRANT_E;
            end else if (owned) begin
              d.res.grant       = GRANT_S;
              d.res.snp_op      = SNP_DOWNGRADE;
              d.res.snp_targets = others;
              dir_new.state     = DIR_SHARED;
              dir_new.sharers   = others | requester;
              llc_dirty         = 1'b1;
            end else begin
              d.res.grant     = GRANT_S;
              dir_new.state   = DIR_SHARED;
              dir_new.sharers = others | requester;
            end
          end else begin
            d.res.snp_targets = others;
            d.res.dataless = op_i.req == REQ_UPGRADE && dir_i.hit && dir_entry.sharers[op_i.core];
            llc_dirty = (found && found_dirty) || owned;
          end

          if (dir_i.hit) begin
            entry_way           = dir_i.hit_way;
            dir_new.ptr_valid   = dir_entry.ptr_valid;
            dir_new.ptr_set     = dir_entry.ptr_set;
            dir_new.ptr_way     = dir_entry.ptr_way;
            dir_new.reloc_dirty = dir_entry.reloc_dirty;
            entry_placed        = 1'b1;
          end else begin
            entry_needed = 1'b1;
          end

          // a dataless upgrade leaves an absent line absent, any other read takes a way for it
          if (absent_read || absent_lost) begin
            dir_new.llc_absent = d.res.dataless;
            allocating         = !d.res.dataless;
            way_taken          = !d.res.dataless;
          end

          // read miss in a set holding a quarantined tag, which may be the lost line
        end else if (tag_i.quarantine_any) begin
          d.res.poison_err = 1'b1;
          d.count_miss     = 1'b1;

          // read miss
        end else begin
          allocating      = 1'b1;
          dir_new.valid   = 1'b1;
          dir_new.tag     = line_dir_tag(op_i.line);
          dir_new.state   = DIR_EXCLUSIVE;
          dir_new.sharers = requester;
        end

        // way and victim of a miss or of an absent line
        if (allocating && alloc_valid) begin
          way           = alloc_way;
          from_victim   = alloc_from_victim;
          tag_new       = '0;
          tag_new.valid = 1'b1;
          tag_new.priv  = 1'b1;
          tag_new.part  = op_i.part;
          tag_new.tag   = line_llc_tag(op_i.line);
          tag_new.home  = set;

          if (from_victim) begin
            d.cam_llc     = 1'b1;
            d.victim_line = victim_line;
            // Held victim handed to a slot with its beats, its entry stays and is claimed. One
            // whose entry was lost to a quarantine has no entry for a pointer, so it falls through
            // to the inclusion victim below and every core is snooped.
            if (victim_priv && victim_dir_found && incl_i == POLICY_RELOCATING && !absent_read) begin
              d.take_valid     = 1'b1;
              d.take.slot      = reloc_slot_pick;
              d.take.kind      = MOVE_RELOCATE;
              d.take.line      = victim_line;
              d.take.part      = tag_i.entries[tag_i.victim_way].part;
              d.take.dirty     = victim_dirty;
              d.take.dir_way   = victim_dir_way;
              d.take.source    = set;
              d.reloc_read     = 1'b1;
              d.res.rel_valid  = 1'b1;
              d.res.vic_line   = victim_line;
              d.hold_dir_valid = 1'b1;
              d.hold_dir_way   = victim_dir_way;
              entry_needed     = 1'b1;
              slot_needed      = !reloc_slot_any;
            end else if (victim_priv && victim_dir_found &&
                         (incl_i == POLICY_NON_INCLUSIVE || absent_read)) begin
              // held victim dropped without a snoop, its entry kept as LLC-absent
              drop_valid       = 1'b1;
              drop_way         = victim_dir_way;
              d.victim_read    = victim_dirty;
              d.victim_release = victim_dirty;
              entry_needed     = !absent_read;
            end else if (victim_priv) begin
              // inclusion victim, its entry passes to the new line
              d.res.vic_valid     = 1'b1;
              d.res.vic_line      = victim_line;
              d.res.vic_llc_dirty = victim_dirty;
              d.victim_read       = 1'b1;
              if (victim_dir_found) begin
                d.res.vic_targets = dir_i.entries[victim_dir_way].sharers;
                entry_way    = victim_dir_way;
                entry_placed = 1'b1;
                entry_needed = 1'b0;
              end else begin
                d.res.vic_targets = dir_i.marked ? '1 : '0;
                entry_needed = !absent_read;
              end
            end else begin
              d.victim_read    = victim_dirty;
              d.victim_release = victim_dirty;
              entry_needed     = !absent_read;
            end
          end else begin
            entry_needed = !absent_read;
          end

          // The partition has only relocated ways left in this set, so one of them is moved out
          // and the read comes again. The line goes on the compare like a directory victim.
        end else if (allocating && tag_i.move_valid) begin
          d.res.status    = RES_MOVE_ON;
          d.res.dvic_line = {tag_i.entries[tag_i.move_way].tag, tag_i.entries[tag_i.move_way].home};
          d.res.way       = tag_i.move_way;
          d.res.way_valid = 1'b1;
          d.cam_dir       = 1'b1;

          // no way can be taken while ways are locked
        end else if (allocating) begin
          d.res.status = RES_REPLAY;
        end

        // directory entry for a grant that has none
        if (d.res.status == RES_DONE && entry_needed) begin
          if (dir_i.free_valid) begin
            entry_way         = dir_i.free_way;
            entry_placed      = 1'b1;
            d.res.dir_created = 1'b1;
          end else if (dir_i.victim_valid) begin
            d.res.status       = RES_DIR_VICTIM;
            d.res.dvic_way     = dir_i.victim_way;
            d.res.dvic_line    = {dir_i.entries[dir_i.victim_way].tag, dir_set};
            d.res.dvic_targets = dir_i.entries[dir_i.victim_way].sharers;
            d.res.dir_way      = dir_i.victim_way;
            d.res.dir_valid    = 1'b1;
            d.cam_dir          = 1'b1;
          end else begin
            d.res.status = RES_REPLAY;
          end
        end

        // a directory victim goes first, the missing slot only makes a complete miss replay
        if (d.res.status == RES_DONE && slot_needed) begin
          d.res.status = RES_REPLAY;
        end

        // rows and result of a read that completes
        if (d.res.status == RES_DONE && entry_placed) begin
          if (found) begin
            tag_new.priv    = 1'b1;
            tag_new.dirty   = llc_dirty;
            d.res.llc_hit   = 1'b1;
            d.res.data_read = !d.res.dataless;
            d.ptr_read      = ptr_hit && !d.res.dataless;
            d.count_hit     = 1'b1;
          end else if (absent_read || absent_lost) begin
            // Without snoops memory is current and the fill goes at once. With them the
            // tracker waits for the answers, because a dirty one carries the data.
            tag_new.dirty       = llc_dirty;
            d.res.dir_created   = absent_lost;
            d.res.absent        = way_taken;
            d.res.fill          = way_taken && d.res.snp_targets == '0;
            d.count_miss        = 1'b1;
            d.count_incl_victim = d.res.vic_valid;
          end else begin
            d.res.fill          = 1'b1;
            d.res.dir_created   = 1'b1;
            d.count_miss        = 1'b1;
            d.count_incl_victim = d.res.vic_valid;
          end
          if (drop_valid) begin
            d.dir_entries[drop_way] = dir_make_absent(d.dir_entries[drop_way]);
          end
          // a pointer hit keeps the dirty bit in the entry and leaves the home tag row alone
          if (ptr_hit) begin
            dir_new.reloc_dirty = llc_dirty;
          end else if (way_taken) begin
            d.tag_entries[way] = tag_new;
          end
          d.dir_entries[entry_way] = dir_new;
          d.res.way                = way_taken ? way : '0;
          d.res.way_valid          = way_taken;
          d.res.dir_way            = entry_way;
          d.res.dir_valid          = 1'b1;

          // replacement state
          if (ptr_hit || !way_taken) begin
            d.repl = tag_i.repl;
          end else begin
            d.repl =
                repl_insert(repl_i, tag_i, from_victim, way, tag_i.hit ? RRPV_HIT : RRPV_INSERT);
          end
          d.plru = plru_touch(d.plru, entry_way);
        end else begin
          d.cam_llc           = 1'b0;
          d.victim_line       = '0;
          d.victim_read       = 1'b0;
          d.victim_release    = 1'b0;
          d.res.vic_valid     = 1'b0;
          d.res.vic_line      = '0;
          d.res.vic_targets   = '0;
          d.res.vic_llc_dirty = 1'b0;
          d.res.snp_targets   = '0;
          d.res.dataless      = 1'b0;
          d.res.grant         = GRANT_E;
          d.res.snp_op        = SNP_INVALIDATE;
          d.res.dir_created   = 1'b0;
          d.res.rel_valid     = 1'b0;
          d.res.data_set      = set;
          d.take_valid        = 1'b0;
          d.take              = '0;
          d.reloc_read        = 1'b0;
          d.hold_dir_valid    = 1'b0;
          d.hold_dir_way      = '0;
          d.count_dir_victim  = d.res.status == RES_DIR_VICTIM;

          // The dirty answers of an absent directory victim go to memory through an entry
          // allocated here, because the line has no way to take them.
          if (d.res.status == RES_DIR_VICTIM && dir_i.entries[dir_i.victim_way].llc_absent) begin
            d.res.dvic_absent = 1'b1;
            d.wb_only         = 1'b1;
            d.victim_line     = d.res.dvic_line;
          end
        end
      end

      default: ;
    endcase

    decision_o = d;
  end

  // a read that does not complete writes its rows back as read
  `SOL_ASSERT(
      unfinished_read_changes_nothing,
      valid_i && decision_o.res.status != RES_DONE |-> decision_o.tag_entries == tag_i.entries && decision_o.dir_entries == dir_i.entries && decision_o.repl == tag_i.repl,
      clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_tagpipe_decide
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         valid_i,
    input  tp_op_t       op_i,
    input  tag_look_t    tag_i,
    input  dir_look_t    dir_i,
    input  repl_policy_e repl_i,
    input  incl_policy_e incl_i,
    input  way_vec_t     retired_i,
    input  logic [RELOC_SLOTS-1:0] slot_free_i,
    output decision_t    decision_o
);

  localparam logic [RRPV_W-1:0] RRPV_HIT = '0;
  localparam logic [RRPV_W-1:0] RRPV_INSERT = RRPV_W'(2);

  set_t                         set;
  dir_set_t                     dir_set;
  core_vec_t                    requester;
  tag_entry_t                   hit_entry;
  dir_entry_t                   dir_entry;
  core_vec_t                    holders;
  core_vec_t                    others;
  logic                         owned;
  logic                         lost;
  logic         [LLC_TAG_W-1:0] victim_tag;
  logic                         victim_priv;
  logic                         victim_dirty;
  line_t                        victim_line;
  dir_way_vec_t                 victim_dir_hit;
  dir_way_t                     victim_dir_way;
  logic                         ptr_hit;
  logic                         found;
  logic                         found_dirty;
  way_t                         found_way;
  set_t                         found_set;
  logic                         slot_any;
  slot_id_t                     slot_pick;
  logic                         reloc_slot_any;
  slot_id_t                     reloc_slot_pick;
  logic                         slot_needed;
  logic                         exclusive;
  core_vec_t                    maint_snoops;
  logic                         maint_dirty;
  logic                         absent;
  logic                         absent_read;
  logic                         absent_lost;
  logic                         writeback_lost;
  logic                         unknown_holders;
  logic                         alloc_valid;
  way_t                         alloc_way;
  logic                         alloc_from_victim;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t                   walk_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_way_vec_t                 pointer_hit;
  dir_way_t                     pointer_way;
  dir_way_vec_t                 orphan;
  dir_way_vec_t                 dir_listed;
  dir_way_t                     dir_listed_way;
  way_vec_t                     tag_listed;
  way_t                         tag_listed_way;

  assign set          = line_set(row_line(op_i));
  assign dir_set      = line_dir_set(row_line(op_i));
  assign requester    = core_vec_t'(1) << op_i.core;
  assign hit_entry    = tag_i.entries[tag_i.hit_way];
  assign walk_entry   = tag_i.entries[op_i.way];
  assign dir_entry    = dir_i.entries[dir_i.hit_way];

  // Holders of the line. In a marked set an LLC line that is still private but has no
  // entry lost it to an uncorrectable error, so every core may hold it.
  assign lost         = dir_i.marked && !dir_i.hit && tag_i.hit && hit_entry.priv;
  assign unknown_holders = lost || absent_lost;
  assign holders      = dir_i.hit ? dir_entry.sharers : unknown_holders ? '1 : '0;
  assign others       = holders & ~requester;
  assign owned        = others != '0 && (unknown_holders || (dir_i.hit && dir_entry.state == DIR_EXCLUSIVE));

  // maintenance snoops every holder, or for clean only an exclusive one
  assign exclusive    = lost || (dir_i.hit && dir_entry.state == DIR_EXCLUSIVE);
  assign maint_snoops = op_i.maint == MAINT_CLEAN && !exclusive ? '0 : holders;
  assign maint_dirty  = found && (found_dirty || op_i.dirty);

  // the miss victim and its directory entry in the same row
  assign victim_tag   = tag_i.entries[tag_i.victim_way].tag;
  assign victim_priv  = tag_i.entries[tag_i.victim_way].priv;
  assign victim_dirty = tag_i.entries[tag_i.victim_way].dirty;
  assign victim_line  = {victim_tag, set};

  // A relocated line is found through its entry's pointer and served like a hit there. Move
  // operations that name their row by set do not look at the directory.
  assign ptr_hit      = !row_from_set(op_i) && dir_i.hit && dir_entry.ptr_valid;
  assign found        = tag_i.hit || ptr_hit;
  assign found_dirty  = tag_i.hit ? hit_entry.dirty : dir_entry.reloc_dirty;
  assign found_way    = tag_i.hit ? tag_i.hit_way : dir_entry.ptr_way;
  assign found_set    = tag_i.hit ? set : dir_entry.ptr_set;

  // An LLC-absent line has an entry with holders but no tag. A read or WriteBack places it in
  // the LLC again through the same way choice as a miss.
  assign absent       = !row_from_set(op_i) && dir_i.hit && dir_entry.llc_absent && !found;
  assign absent_read  = op_i.op == TP_READ && absent;

  // In the non-inclusive policy a line of a marked set with neither tag nor entry may have
  // lost an absent entry, so a read snoops every other core and a WriteBack is kept.
  assign absent_lost    = op_i.op == TP_READ && incl_i == POLICY_NON_INCLUSIVE && dir_i.marked &&
                          !dir_i.hit && !found && !tag_i.quarantine_any;
  assign writeback_lost = incl_i == POLICY_NON_INCLUSIVE && dir_i.marked && !dir_i.hit && !found;
  assign alloc_valid  = tag_i.invalid_valid || tag_i.victim_valid;
  assign alloc_way    = tag_i.invalid_valid ? tag_i.invalid_way : tag_i.victim_way;
  assign alloc_from_victim = !tag_i.invalid_valid;

  // Free relocation slot, the lowest first. The last slot is kept for returns, which always
  // finish, so a tracker waiting for a return never waits on a relocation.
  always_comb begin
    slot_any        = |slot_free_i;
    slot_pick       = '0;
    reloc_slot_any  = |slot_free_i[RELOC_SLOTS-2:0];
    reloc_slot_pick = '0;
    for (int k = RELOC_SLOTS - 1; k >= 0; k--) begin
      if (slot_free_i[k]) begin
        slot_pick = slot_id_t'(k);
      end
    end
    for (int k = RELOC_SLOTS - 2; k >= 0; k--) begin
      if (slot_free_i[k]) begin
        reloc_slot_pick = slot_id_t'(k);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < DIR_WAYS; e++) begin
      victim_dir_hit[e] = !dir_i.quarantine[e] && dir_i.entries[e].valid &&
                          dir_i.entries[e].tag == line_dir_tag(victim_line);
    end
  end

  assign victim_dir_way = first_way(victim_dir_hit);

  // walker checks on the directory row: entries that point at the op's way, and entries of this
  // set that are at home but match no tag
  always_comb begin
    for (int e = 0; e < DIR_WAYS; e++) begin
      line_t     entry_line;
      logic      tag_match;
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

  assign pointer_way = first_way(pointer_hit);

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

  // decision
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

    d                = '0;
    d.res.src        = op_i.src;
    d.res.tracker    = op_i.tracker;
    d.res.data_set   = set;
    d.res.status     = RES_DONE;
    d.res.snp_op     = SNP_INVALIDATE;
    d.res.grant      = GRANT_E;
    d.tag_entries    = tag_i.entries;
    d.tag_quarantine = tag_i.quarantine;
    d.repl           = tag_i.repl;
    d.dir_entries    = dir_i.entries;
    d.dir_quarantine = dir_i.quarantine;
    d.plru           = dir_i.plru;
    d.mark_set       = dir_i.err.valid && dir_i.err.uncorrectable;

    tag_new          = '0;
    dir_new          = '0;
    way              = '0;
    entry_way        = '0;
    entry_needed     = 1'b0;
    entry_placed     = 1'b0;
    slot_needed      = 1'b0;
    from_victim      = 1'b0;
    llc_dirty        = 1'b0;
    allocating       = 1'b0;
    way_taken        = 1'b1;
    drop_valid       = 1'b0;
    drop_way         = '0;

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
            if (victim_priv && incl_i == POLICY_RELOCATING && !absent_read) begin
              // Held victim handed to a slot with its beats, its entry stays and is claimed.
              // One without an entry lost it to a quarantine, so it is not taken at all.
              if (|victim_dir_hit) begin
                d.take_valid     = 1'b1;
                d.take.slot      = reloc_slot_pick;
                d.take.kind      = MOVE_RELOCATE;
                d.take.line      = victim_line;
                d.take.part      = tag_i.entries[tag_i.victim_way].part;
                d.take.dirty     = victim_dirty;
                d.take.dir_way   = victim_dir_way;
                d.reloc_read     = 1'b1;
                d.res.rel_valid  = 1'b1;
                d.res.vic_line   = victim_line;
                d.hold_dir_valid = 1'b1;
                d.hold_dir_way   = victim_dir_way;
                entry_needed     = 1'b1;
                slot_needed      = !reloc_slot_any;
              end else begin
                d.res.status = RES_REPLAY;
              end
            end else if (victim_priv && |victim_dir_hit &&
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
              if (|victim_dir_hit) begin
                d.res.vic_targets = dir_i.entries[victim_dir_way].sharers;
                entry_way    = victim_dir_way;
                entry_placed = 1'b1;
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

          // No way can be taken. A set whose only candidates are relocated lines is where a
          // relocated victim would become the secondary line of the tracker.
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
            tag_new.dirty   = llc_dirty;
            d.res.absent    = way_taken;
            d.res.fill      = way_taken && d.res.snp_targets == '0;
            d.count_miss    = 1'b1;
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
            d.repl = repl_insert(repl_i, tag_i, from_victim, way,
                                 tag_i.hit ? RRPV_HIT : RRPV_INSERT);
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

      // evict notice
      TP_EVICT: begin
        if (dir_i.hit && dir_entry.sharers[op_i.core]) begin
          dir_new = dir_entry;
          dir_new.sharers = dir_entry.sharers & ~requester;
          if (dir_new.sharers == '0) begin
            dir_new = '0;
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
        if (dir_i.hit && dir_entry.state == DIR_EXCLUSIVE && dir_entry.sharers == requester ||
            lost || writeback_lost) begin
          if (dir_i.hit) begin
            d.dir_entries[dir_i.hit_way] = '0;
          end
          if (ptr_hit) begin
            d.res.ret_valid = 1'b1;
            d.res.ret_dirty = 1'b1;
          end else if (tag_i.hit) begin
            d.tag_entries[tag_i.hit_way].dirty = 1'b1;
            d.tag_entries[tag_i.hit_way].priv  = 1'b0;
            d.res.way                          = tag_i.hit_way;
            d.res.way_valid                    = 1'b1;
          end else if (absent || writeback_lost) begin
            // An absent line is placed in the LLC again, dirty and without holders. A held
            // victim is dropped to an absent entry, one whose entry is lost makes it replay.
            if (alloc_valid && !(alloc_from_victim && victim_priv && !(|victim_dir_hit))) begin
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
              d.repl = repl_insert(repl_i, tag_i, from_victim, way, RRPV_INSERT);
            end else begin
              d.dir_entries = dir_i.entries;
              d.res.status  = RES_REPLAY;
            end
          end else begin
            // the tag was quarantined, so the data has no place left
            d.res.stale = 1'b1;
          end

          // A stale sender that is still listed lost its data to a SnpDowngrade and holds
          // nothing now, so it is removed.
        end else begin
          d.res.stale = 1'b1;
          if (dir_i.hit && dir_entry.sharers[op_i.core]) begin
            dir_new = dir_entry;
            dir_new.sharers = dir_entry.sharers & ~requester;
            if (dir_new.sharers == '0) begin
              dir_new = '0;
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

      // directory victim released after its snoops
      TP_DIR_RELEASE: begin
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
          dir_new = dir_entry;
          dir_new.sharers = dir_entry.sharers & ~requester;
          if (op_i.dir_created || dir_new.sharers == '0) begin
            dir_new = '0;
          end else begin
            // a read of an absent line kept its entry, which loses the way again
            dir_new.llc_absent = 1'b1;
          end
          d.dir_entries[dir_i.hit_way] = dir_new;
        end
      end

      // placement of a slot's line into the set the slot found, or back into its home set
      TP_MOVE_PLACE: begin
        if (tag_i.invalid_valid || tag_i.victim_valid) begin
          way           = tag_i.invalid_valid ? tag_i.invalid_way : tag_i.victim_way;
          from_victim   = !tag_i.invalid_valid;
          tag_new.valid = 1'b1;
          tag_new.part  = op_i.part;
          tag_new.tag   = line_llc_tag(op_i.line);
          tag_new.home  = line_set(op_i.line);
          if (op_i.place == PLACE_HOME) begin
            tag_new.dirty = op_i.dirty;
          end else begin
            tag_new.relocated = 1'b1;
            tag_new.priv      = 1'b1;
          end
          if (from_victim) begin
            d.cam_llc        = 1'b1;
            d.victim_line    = victim_line;
            d.victim_read    = victim_dirty;
            d.victim_release = victim_dirty;
          end
          d.tag_entries[way] = tag_new;
          d.res.way          = way;
          d.res.way_valid    = 1'b1;
          d.repl = repl_insert(repl_i, tag_i, from_victim, way, RRPV_INSERT);

          // no room at home, a dirty line goes to memory through an entry the slot fills
        end else if (op_i.place == PLACE_HOME) begin
          d.wb_only     = op_i.dirty;
          d.victim_line = op_i.line;
        end else begin
          d.res.status = RES_REPLAY;
        end

        // a drop placement never touches the row
        if (op_i.place == PLACE_DROP) begin
          d.tag_entries    = tag_i.entries;
          d.repl           = tag_i.repl;
          d.res.status     = RES_DONE;
          d.res.way        = '0;
          d.res.way_valid  = 1'b0;
          d.cam_llc        = 1'b0;
          d.victim_read    = 1'b0;
          d.victim_release = 1'b0;
          d.wb_only        = op_i.dirty;
          d.victim_line    = op_i.line;
        end
      end

      // pointer of a finished relocation into the line's entry
      TP_MOVE_POINTER: begin
        dir_new                      = dir_i.entries[op_i.dir_way];
        dir_new.ptr_valid            = 1'b1;
        dir_new.ptr_set              = op_i.set;
        dir_new.ptr_way              = op_i.way;
        dir_new.reloc_dirty          = op_i.dirty;
        d.dir_entries[op_i.dir_way]  = dir_new;
        d.count_relocation           = 1'b1;
      end

      // a relocated line whose last holder left is taken out of its way into a slot
      TP_MOVE_TAKE: begin
        // A take of an evacuation moves the line to a slot that may relocate, keeping its entry.
        // Any other take of an internal request drops the line.
        if (op_i.maint != MAINT_NONE && op_i.evacuate) begin
          if (reloc_slot_any) begin
            d.tag_entries[op_i.way] = '0;
            d.take_valid            = 1'b1;
            d.take.slot             = reloc_slot_pick;
            d.take.kind             = MOVE_RELOCATE;
            d.take.line             = op_i.line;
            d.take.part             = tag_i.entries[op_i.way].part;
            d.take.dirty            = op_i.dirty;
            d.take.dir_way          = op_i.dir_way;
            d.reloc_read            = 1'b1;
            d.res.way               = op_i.way;
            d.res.rel_valid         = 1'b1;
            d.res.vic_line          = op_i.line;
          end else begin
            d.res.status = RES_REPLAY;
          end
        end else if (op_i.maint != MAINT_NONE) begin
          d.tag_entries[op_i.way]    = '0;
          d.tag_quarantine[op_i.way] = 1'b0;
          d.res.way                  = op_i.way;
        end else if (slot_any) begin
          d.tag_entries[op_i.way] = '0;
          d.take_valid            = 1'b1;
          d.take.slot             = slot_pick;
          d.take.kind             = MOVE_RETURN;
          d.take.line             = op_i.line;
          d.take.part             = tag_i.entries[op_i.way].part;
          d.take.dirty            = op_i.dirty;
          d.take.drop             = tag_i.quarantine[op_i.way];
          d.reloc_read            = 1'b1;
          d.res.way               = op_i.way;
          d.res.rel_valid         = 1'b1;
          d.res.vic_line          = op_i.line;
        end else begin
          d.res.status = RES_REPLAY;
        end
      end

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
          if (absent) begin
            d.res.absent  = 1'b1;
            d.wb_only     = op_i.maint != MAINT_INVALIDATE;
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
          WALK_POINTER: begin
            d.res.llc_hit  = |pointer_hit;
            d.res.dir_way  = pointer_way;
            d.res.vic_line = {dir_i.entries[pointer_way].tag, dir_set};
          end

          // A scan flags a row whose lost contents no pass can reach. In the non-inclusive policy
          // a marked set may have lost an absent entry, which has no tag either.
          WALK_DIR: begin
            d.res.llc_hit    = |dir_listed;
            d.res.dir_way    = dir_listed_way;
            d.res.vic_line   = {dir_i.entries[dir_listed_way].tag, dir_set};
            d.res.absent     = dir_i.entries[dir_listed_way].llc_absent;
            d.res.poison_err = |dir_i.quarantine || (incl_i == POLICY_NON_INCLUSIVE && dir_i.marked);
          end

          WALK_TAGS: begin
            d.res.llc_hit    = |tag_listed;
            d.res.way        = tag_listed_way;
            d.res.vic_line   = {tag_i.entries[tag_listed_way].tag, set};
            d.res.poison_err = tag_i.quarantine_any;
          end

          // The release writes nothing to memory. It is refused with poison_err while the row
          // holds an entry of this set that lost its tag, because that line may be the one here.
          WALK_RELEASE: begin
            if (tag_i.quarantine[op_i.way]) begin
              if (tag_i.lock[op_i.way]) begin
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

      default: begin
        d.res.status = RES_REPLAY;
      end
    endcase

    // the location of a line that leaves its entry, for the data write and the take
    if (d.res.ret_valid) begin
      d.res.way       = dir_entry.ptr_way;
      d.res.way_valid = 1'b1;
      d.res.data_set  = dir_entry.ptr_set;
    end

    // one error reported per pass
    d.err.set  = set;
    d.err.line = '0;
    d.err.core = '0;
    if (tag_i.err.valid && tag_i.err.uncorrectable) begin
      d.err.valid    = 1'b1;
      d.err.kind     = ERR_TAG_UE;
      d.err.way      = tag_i.err.way;
      d.err.syndrome = tag_i.err.syndrome;
    end else if (dir_i.err.valid && dir_i.err.uncorrectable) begin
      d.err.valid    = 1'b1;
      d.err.kind     = ERR_DIR_UE;
      d.err.set      = set_t'(dir_set);
      d.err.way      = dir_i.err.way;
      d.err.syndrome = dir_i.err.syndrome;
    end else if (tag_i.err.valid) begin
      d.err.valid    = 1'b1;
      d.err.kind     = ERR_TAG_CE;
      d.err.way      = tag_i.err.way;
      d.err.syndrome = tag_i.err.syndrome;
    end else if (dir_i.err.valid) begin
      d.err.valid    = 1'b1;
      d.err.kind     = ERR_DIR_CE;
      d.err.set      = set_t'(dir_set);
      d.err.way      = dir_i.err.way;
      d.err.syndrome = dir_i.err.syndrome;
    end else begin
      d.err.kind = ERR_NONE;
    end

    decision_o = d;
  end

  `SOL_ASSERT(
      victim_way_unlocked,
      valid_i && decision_o.res.status == RES_DONE && (op_i.op inside {TP_READ, TP_MOVE_PLACE} || op_i.op == TP_WRITEBACK && (absent || writeback_lost)) && !found && decision_o.res.way_valid |-> !tag_i.lock[decision_o.res.way],
      clk_i, rst_ni)
  `SOL_ASSERT(
      victim_way_usable,
      valid_i && decision_o.res.status == RES_DONE && op_i.op == TP_READ && (decision_o.res.fill || decision_o.res.absent) |-> !tag_i.quarantine[decision_o.res.way],
      clk_i, rst_ni)
  `SOL_ASSERT(
      new_entry_from_class,
      valid_i && decision_o.res.status == RES_DONE && decision_o.res.dir_created |-> dir_i.free_valid && decision_o.res.dir_way == dir_i.free_way || |victim_dir_hit && decision_o.res.dir_way == victim_dir_way,
      clk_i, rst_ni)
  `SOL_ASSERT(
      dir_victim_unlocked,
      valid_i && decision_o.res.status == RES_DIR_VICTIM |-> !dir_i.lock[decision_o.res.dvic_way],
      clk_i, rst_ni)
  `SOL_ASSERT(release_names_entry,
              valid_i && op_i.op == TP_DIR_RELEASE && dir_i.hit |-> dir_i.hit_way == op_i.dir_way,
              clk_i, rst_ni)
  `SOL_ASSERT(miss_has_no_entry,
              valid_i && op_i.op == TP_READ && !found && !tag_i.quarantine_any |-> !dir_i.hit || dir_entry.llc_absent,
              clk_i, rst_ni)
  `SOL_ASSERT(absent_without_pointer,
              valid_i && !row_from_set(op_i) && dir_i.hit && dir_entry.llc_absent |-> !dir_entry.ptr_valid,
              clk_i, rst_ni)
  `SOL_ASSERT(absent_line_has_no_tag,
              valid_i && !row_from_set(op_i) && dir_i.hit && dir_entry.llc_absent |-> !tag_i.hit,
              clk_i, rst_ni)
  `SOL_ASSERT(absent_read_keeps_entry,
              valid_i && op_i.op == TP_READ && decision_o.res.status == RES_DONE && decision_o.res.absent && dir_i.hit |-> !decision_o.res.dir_created && decision_o.res.dir_way == dir_i.hit_way && !decision_o.res.llc_hit,
              clk_i, rst_ni)
  `SOL_ASSERT(home_or_pointer, valid_i && !row_from_set(op_i) |-> !(tag_i.hit && ptr_hit), clk_i,
              rst_ni)
  `SOL_ASSERT(
      held_victim_only_when_no_other,
      valid_i && op_i.op == TP_READ && incl_i != POLICY_CLASSIC && decision_o.res.status == RES_DONE && (decision_o.res.fill || decision_o.res.absent) && tag_i.entries[decision_o.res.way].valid && tag_i.entries[decision_o.res.way].priv |-> !tag_i.invalid_valid && !tag_i.nonheld_valid,
      clk_i, rst_ni)
  `SOL_ASSERT(placement_takes_no_held_way,
              valid_i && op_i.op == TP_MOVE_PLACE && decision_o.res.way_valid |->
                  !(tag_i.entries[decision_o.res.way].valid && tag_i.entries[decision_o.res.way].priv),
              clk_i, rst_ni)
  `SOL_ASSERT(
      pointer_into_own_entry,
      valid_i && op_i.op == TP_MOVE_POINTER && !dir_i.quarantine[op_i.dir_way] |-> dir_i.entries[op_i.dir_way].valid && dir_i.entries[op_i.dir_way].tag == line_dir_tag(op_i.line) && !dir_i.entries[op_i.dir_way].ptr_valid,
      clk_i, rst_ni)
  `SOL_ASSERT(
      take_finds_line,
      valid_i && op_i.op == TP_MOVE_TAKE && !tag_i.quarantine[op_i.way] |-> tag_i.entries[op_i.way].valid && tag_i.entries[op_i.way].relocated && tag_i.entries[op_i.way].tag == line_llc_tag(op_i.line) && tag_i.entries[op_i.way].home == line_set(op_i.line),
      clk_i, rst_ni)
  `SOL_ASSERT(op_known,
              valid_i |-> op_i.op inside {TP_READ, TP_EVICT, TP_WRITEBACK, TP_DIR_RELEASE, TP_UNDO,
              TP_MOVE_PLACE, TP_MOVE_POINTER, TP_MOVE_TAKE, TP_MAINT, TP_WALK}, clk_i, rst_ni)
  `SOL_ASSERT(maint_command_known, valid_i && op_i.op == TP_MAINT |-> op_i.maint != MAINT_NONE,
              clk_i, rst_ni)

endmodule

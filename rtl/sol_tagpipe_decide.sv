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
  logic                         exclusive;
  core_vec_t                    maint_snoops;
  logic                         maint_dirty;

  assign set          = line_set(op_i.line);
  assign dir_set      = line_dir_set(op_i.line);
  assign requester    = core_vec_t'(1) << op_i.core;
  assign hit_entry    = tag_i.entries[tag_i.hit_way];
  assign dir_entry    = dir_i.entries[dir_i.hit_way];

  // Holders of the line. In a marked set an LLC line that is still private but has no
  // entry lost it to an uncorrectable error, so every core may hold it.
  assign lost         = dir_i.marked && !dir_i.hit && tag_i.hit && hit_entry.priv;
  assign holders      = dir_i.hit ? dir_entry.sharers : lost ? '1 : '0;
  assign others       = holders & ~requester;
  assign owned        = others != '0 && (lost || (dir_i.hit && dir_entry.state == DIR_EXCLUSIVE));

  // maintenance snoops every holder, or for clean only an exclusive one
  assign exclusive    = lost || (dir_i.hit && dir_entry.state == DIR_EXCLUSIVE);
  assign maint_snoops = op_i.maint == MAINT_CLEAN && !exclusive ? '0 : holders;
  assign maint_dirty  = tag_i.hit && (hit_entry.dirty || op_i.dirty);

  // the miss victim and its directory entry in the same row
  assign victim_tag   = tag_i.entries[tag_i.victim_way].tag;
  assign victim_priv  = tag_i.entries[tag_i.victim_way].priv;
  assign victim_dirty = tag_i.entries[tag_i.victim_way].dirty;
  assign victim_line  = {victim_tag, set};

  always_comb begin
    for (int e = 0; e < DIR_WAYS; e++) begin
      victim_dir_hit[e] = !dir_i.quarantine[e] && dir_i.entries[e].valid &&
                          dir_i.entries[e].tag == line_dir_tag(victim_line);
    end
  end

  assign victim_dir_way = first_way(victim_dir_hit);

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

    d                = '0;
    d.res.tracker    = op_i.tracker;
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
    from_victim      = 1'b0;
    llc_dirty        = 1'b0;

    unique case (op_i.op)

      // read hit
      TP_READ: begin
        if (tag_i.hit) begin
          way             = tag_i.hit_way;
          tag_new         = hit_entry;
          dir_new.valid   = 1'b1;
          dir_new.tag     = line_dir_tag(op_i.line);
          dir_new.state   = DIR_EXCLUSIVE;
          dir_new.sharers = requester;
          llc_dirty       = hit_entry.dirty;

          if (op_i.req == REQ_READ_SHARED && !lost) begin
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
            llc_dirty = hit_entry.dirty || owned;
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

          // read miss in a set holding a quarantined tag, which may be the lost line
        end else if (tag_i.quarantine_any) begin
          d.res.poison_err = 1'b1;
          d.count_miss     = 1'b1;

          // read miss
        end else if (tag_i.invalid_valid || tag_i.victim_valid) begin
          way             = tag_i.invalid_valid ? tag_i.invalid_way : tag_i.victim_way;
          from_victim     = !tag_i.invalid_valid;
          tag_new.valid   = 1'b1;
          tag_new.priv    = 1'b1;
          tag_new.part    = op_i.part;
          tag_new.tag     = line_llc_tag(op_i.line);
          tag_new.home    = set;
          dir_new.valid   = 1'b1;
          dir_new.tag     = line_dir_tag(op_i.line);
          dir_new.state   = DIR_EXCLUSIVE;
          dir_new.sharers = requester;

          if (from_victim) begin
            d.cam_llc     = 1'b1;
            d.victim_line = victim_line;
            if (victim_priv) begin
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
                entry_needed = 1'b1;
              end
            end else begin
              d.victim_read    = victim_dirty;
              d.victim_release = victim_dirty;
              entry_needed     = 1'b1;
            end
          end else begin
            entry_needed = 1'b1;
          end

          // No way can be taken. A set whose only candidates are relocated lines is where a
          // relocated victim would become the secondary line of the tracker.
        end else begin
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

        // rows and result of a read that completes
        if (d.res.status == RES_DONE && entry_placed) begin
          if (tag_i.hit) begin
            tag_new.priv    = 1'b1;
            tag_new.dirty   = llc_dirty;
            d.res.llc_hit   = 1'b1;
            d.res.data_read = !d.res.dataless;
            d.count_hit     = 1'b1;
          end else begin
            d.res.fill          = 1'b1;
            d.res.dir_created   = 1'b1;
            d.count_miss        = 1'b1;
            d.count_incl_victim = d.res.vic_valid;
          end
          d.tag_entries[way]       = tag_new;
          d.dir_entries[entry_way] = dir_new;
          d.res.way                = way;
          d.res.way_valid          = 1'b1;
          d.res.dir_way            = entry_way;
          d.res.dir_valid          = 1'b1;

          // replacement state
          if (repl_i == REPL_SRRIP) begin
            d.repl = rrpv_set(from_victim ? tag_i.aged : tag_i.repl, way,
                              tag_i.hit ? RRPV_HIT : RRPV_INSERT);
          end else begin
            d.repl[PLRU_W-1:0] = plru_touch(tag_i.repl[PLRU_W-1:0], way);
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
          d.count_dir_victim  = d.res.status == RES_DIR_VICTIM;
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
          end
          d.dir_entries[dir_i.hit_way] = dir_new;
        end else begin
          d.res.stale = 1'b1;
        end
      end

      // writeback notice
      TP_WRITEBACK: begin
        if (dir_i.hit && dir_entry.state == DIR_EXCLUSIVE && dir_entry.sharers == requester ||
            lost) begin
          if (dir_i.hit) begin
            d.dir_entries[dir_i.hit_way] = '0;
          end
          if (tag_i.hit) begin
            d.tag_entries[tag_i.hit_way].dirty = 1'b1;
            d.tag_entries[tag_i.hit_way].priv  = 1'b0;
            d.res.way                          = tag_i.hit_way;
            d.res.way_valid                    = 1'b1;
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
        if (tag_i.hit) begin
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
          end
          d.dir_entries[dir_i.hit_way] = dir_new;
        end
      end

      // maintenance by address, first the snoops, then the final rows and the writeback
      TP_MAINT: begin
        d.res.way       = tag_i.hit_way;
        d.res.way_valid = tag_i.hit;
        d.res.dir_way   = dir_i.hit_way;
        d.res.dir_valid = dir_i.hit;
        if (!op_i.snooped && maint_snoops != '0) begin
          d.res.snp_targets = maint_snoops;
          d.res.snp_op      = op_i.maint == MAINT_CLEAN ? SNP_DOWNGRADE : SNP_INVALIDATE;
        end else begin
          if (op_i.maint == MAINT_CLEAN) begin
            if (dir_i.hit) begin
              d.dir_entries[dir_i.hit_way].state = DIR_SHARED;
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
          end
          if (op_i.maint != MAINT_INVALIDATE && maint_dirty) begin
            d.victim_line    = op_i.line;
            d.victim_read    = 1'b1;
            d.victim_release = 1'b1;
            d.res.mem_write  = 1'b1;
          end
        end
      end

      default: begin
        d.res.status = RES_REPLAY;
      end
    endcase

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
      valid_i && decision_o.res.status == RES_DONE && op_i.op == TP_READ && !tag_i.hit && decision_o.res.way_valid |-> !tag_i.lock[decision_o.res.way],
      clk_i, rst_ni)
  `SOL_ASSERT(
      victim_way_usable,
      valid_i && decision_o.res.status == RES_DONE && decision_o.res.fill |-> !tag_i.quarantine[decision_o.res.way],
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
              valid_i && op_i.op == TP_READ && !tag_i.hit && !tag_i.quarantine_any |-> !dir_i.hit,
              clk_i, rst_ni)
  `SOL_ASSERT(maint_command_known, valid_i && op_i.op == TP_MAINT |-> op_i.maint != MAINT_NONE,
              clk_i, rst_ni)
  `SOL_ASSERT(no_relocated_victim,
              valid_i && op_i.op == TP_READ && !tag_i.hit |-> !tag_i.relocated_only, clk_i, rst_ni)
  `SOL_ASSERT(
      op_known,
      valid_i |-> op_i.op inside {TP_READ, TP_EVICT, TP_WRITEBACK, TP_DIR_RELEASE, TP_UNDO, TP_MAINT},
      clk_i, rst_ni)

endmodule

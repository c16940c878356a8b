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
    input  logic         cache_walk_i,
    input  logic [RELOC_SLOTS-1:0] slot_free_i,
    input  logic         turn_valid_i,
    input  trk_id_t      turn_tracker_i,
    output decision_t    decision_o,
    output logic         slot_wait_o
);

  set_t         set;
  dir_set_t     dir_set;
  core_vec_t    requester;
  tag_entry_t   hit_entry;
  dir_entry_t   dir_entry;
  core_vec_t    holders;
  core_vec_t    others;
  logic         owned;
  logic         lost;
  logic [LLC_TAG_W-1:0] victim_tag;
  logic         victim_priv;
  logic         victim_dirty;
  line_t        victim_line;
  dir_way_vec_t victim_dir_hit;
  dir_way_t     victim_dir_way;
  logic         ptr_hit;
  logic         found;
  logic         found_dirty;
  way_t         found_way;
  set_t         found_set;
  logic         slot_any;
  slot_id_t     slot_pick;
  logic         reloc_slot_any;
  slot_id_t     reloc_slot_pick;
  logic         turn_own;
  logic         reloc_miss;
  logic         reloc_evacuation;
  logic         reloc_take;
  logic         exclusive;
  core_vec_t    maint_snoops;
  logic         maint_dirty;
  logic         absent;
  logic         absent_read;
  logic         absent_lost;
  logic         writeback_lost;
  logic         unknown_holders;
  logic         alloc_valid;
  way_t         alloc_way;
  logic         alloc_from_victim;
  decide_facts_t facts;

  // syndrome of an entry that was already quarantined
  localparam sol_secded_pkg::columns_t DIR_COLUMNS =
      sol_secded_pkg::hsiao_columns(DIR_ENTRY_W, DIR_ECC_W);
  localparam sol_secded_pkg::column_t DIR_MARK_FULL =
      sol_secded_pkg::mark_syndrome(DIR_COLUMNS, DIR_ENTRY_W, DIR_ECC_W);
  localparam logic [DIR_ECC_W-1:0] DIR_MARK = DIR_MARK_FULL[DIR_ECC_W-1:0];

  assign set          = line_set(row_line(op_i));
  assign dir_set      = line_dir_set(row_line(op_i));
  assign requester    = core_vec_t'(1) << op_i.core;
  assign hit_entry    = tag_i.entries[tag_i.hit_way];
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

  // A line of a marked set with neither tag nor entry may have lost an absent entry, or been
  // dropped by a slot whose pointer found the entry lost, so a read snoops every other core.
  assign absent_lost    = op_i.op == TP_READ && dir_i.marked && !dir_i.hit && !found &&
                          !tag_i.quarantine_any;
  assign writeback_lost = incl_i == POLICY_NON_INCLUSIVE && dir_i.marked && !dir_i.hit && !found;
  assign alloc_valid  = tag_i.invalid_valid || tag_i.victim_valid;
  assign alloc_way    = tag_i.invalid_valid ? tag_i.invalid_way : tag_i.victim_way;
  assign alloc_from_victim = !tag_i.invalid_valid;

  // Free relocation slot, the lowest first. The last slot is kept for returns, which always
  // finish, so a tracker waiting for a return never waits on a relocation. While a tracker
  // holds the turn, only its operations may claim a relocating slot, and returns and drops
  // take only the last slot. The turn is registered, so the compare with the operation's
  // tracker is all that this adds to the decision.
  assign turn_own = op_i.src == SRC_TRACKER && op_i.tracker == turn_tracker_i;

  always_comb begin
    slot_any        = turn_valid_i ? slot_free_i[RELOC_SLOTS-1] : |slot_free_i;
    slot_pick       = slot_id_t'(RELOC_SLOTS - 1);
    reloc_slot_any  = |slot_free_i[RELOC_SLOTS-2:0] && (!turn_valid_i || turn_own);
    reloc_slot_pick = '0;
    for (int k = RELOC_SLOTS - 2; k >= 0; k--) begin
      if (slot_free_i[k] && !turn_valid_i) begin
        slot_pick = slot_id_t'(k);
      end
    end
    for (int k = RELOC_SLOTS - 2; k >= 0; k--) begin
      if (slot_free_i[k]) begin
        reloc_slot_pick = slot_id_t'(k);
      end
    end
  end

  // Operations that would claim a relocating slot: a relocating miss with a held victim, an
  // evacuation at home of a held line and a relocating take. The miss and the evacuation are
  // judged from the facts alone and may be flagged when they replay for another reason too.
  assign reloc_miss = op_i.op == TP_READ && incl_i == POLICY_RELOCATING && !found &&
                      !absent_read && !tag_i.invalid_valid && tag_i.victim_valid && victim_priv &&
                      |victim_dir_hit;
  assign reloc_evacuation = op_i.op == TP_MAINT && op_i.evacuate && !op_i.snooped &&
                            incl_i == POLICY_RELOCATING && tag_i.hit &&
                            retired_i[tag_i.hit_way] && dir_i.hit && holders != '0;
  assign reloc_take = op_i.op == TP_MOVE_TAKE &&
                      (op_i.move_on ? op_i.place != PLACE_DROP :
                                      op_i.maint != MAINT_NONE && op_i.evacuate);
  assign slot_wait_o = (reloc_miss || reloc_evacuation || reloc_take) && !reloc_slot_any;

  always_comb begin
    for (int e = 0; e < DIR_WAYS; e++) begin
      victim_dir_hit[e] = !dir_i.quarantine[e] && dir_i.entries[e].valid &&
                          dir_i.entries[e].tag == line_dir_tag(victim_line);
    end
  end

  assign victim_dir_way = first_way(victim_dir_hit);

  assign facts.set               = set;
  assign facts.dir_set           = dir_set;
  assign facts.requester         = requester;
  assign facts.hit_entry         = hit_entry;
  assign facts.dir_entry         = dir_entry;
  assign facts.holders           = holders;
  assign facts.others            = others;
  assign facts.owned             = owned;
  assign facts.lost              = lost;
  assign facts.unknown_holders   = unknown_holders;
  assign facts.maint_snoops      = maint_snoops;
  assign facts.maint_dirty       = maint_dirty;
  assign facts.victim_priv       = victim_priv;
  assign facts.victim_dirty      = victim_dirty;
  assign facts.victim_line       = victim_line;
  assign facts.victim_dir_found  = |victim_dir_hit;
  assign facts.victim_dir_way    = victim_dir_way;
  assign facts.ptr_hit           = ptr_hit;
  assign facts.found             = found;
  assign facts.found_dirty       = found_dirty;
  assign facts.found_way         = found_way;
  assign facts.found_set         = found_set;
  assign facts.slot_any          = slot_any;
  assign facts.slot_pick         = slot_pick;
  assign facts.reloc_slot_any    = reloc_slot_any;
  assign facts.reloc_slot_pick   = reloc_slot_pick;
  assign facts.absent            = absent;
  assign facts.absent_read       = absent_read;
  assign facts.absent_lost       = absent_lost;
  assign facts.writeback_lost    = writeback_lost;
  assign facts.alloc_valid       = alloc_valid;
  assign facts.alloc_way         = alloc_way;
  assign facts.alloc_from_victim = alloc_from_victim;
  assign facts.way_locked        = |(tag_i.lock & ~retired_i);

  // one decision per operation family
  decision_t read_decision;
  decision_t notice_decision;
  decision_t move_decision;
  decision_t maint_decision;

  sol_tagpipe_decide_read u_read (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i && op_i.op == TP_READ),
      .op_i      (op_i),
      .tag_i     (tag_i),
      .dir_i     (dir_i),
      .facts_i   (facts),
      .repl_i    (repl_i),
      .incl_i    (incl_i),
      .decision_o(read_decision)
  );

  sol_tagpipe_decide_notice u_notice (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i && op_i.op inside {TP_EVICT, TP_WRITEBACK, TP_DIR_RELEASE, TP_UNDO}),
      .op_i      (op_i),
      .tag_i     (tag_i),
      .dir_i     (dir_i),
      .facts_i   (facts),
      .repl_i    (repl_i),
      .incl_i    (incl_i),
      .decision_o(notice_decision)
  );

  sol_tagpipe_decide_move u_move (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i && op_i.op inside {TP_MOVE_PLACE, TP_MOVE_POINTER, TP_MOVE_TAKE}),
      .op_i      (op_i),
      .tag_i     (tag_i),
      .dir_i     (dir_i),
      .facts_i   (facts),
      .repl_i    (repl_i),
      .decision_o(move_decision)
  );

  sol_tagpipe_decide_maint u_maint (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i && op_i.op inside {TP_MAINT, TP_WALK}),
      .op_i      (op_i),
      .tag_i     (tag_i),
      .dir_i     (dir_i),
      .facts_i   (facts),
      .incl_i    (incl_i),
      .retired_i (retired_i),
      .cache_walk_i(cache_walk_i),
      .decision_o(maint_decision)
  );

  // decision
  always_comb begin
    decision_t d;

    unique case (op_i.op)
      TP_READ: d = read_decision;
      TP_EVICT, TP_WRITEBACK, TP_DIR_RELEASE, TP_UNDO: d = notice_decision;
      TP_MOVE_PLACE, TP_MOVE_POINTER, TP_MOVE_TAKE: d = move_decision;
      TP_MAINT, TP_WALK: d = maint_decision;
      default: begin
        d = decision_init(op_i, tag_i, dir_i);
        d.res.status = RES_REPLAY;
      end
    endcase

    // the location of a line that leaves its entry, for the data write and the take
    if (d.res.ret_valid && !(op_i.op == TP_DIR_RELEASE && op_i.move_on)) begin
      d.res.way       = dir_entry.ptr_way;
      d.res.way_valid = 1'b1;
      d.res.data_set  = dir_entry.ptr_set;
    end

    d.err = row_error(tag_i.err, dir_i.err, set, dir_set);

    // A pointer that finds its entry lost reports the loss with the line, ahead of any other
    // error of the pass. An entry quarantined by an earlier pass reads with the mark.
    if (op_i.op == TP_MOVE_POINTER && d.res.stale) begin
      if (!(dir_i.err.valid && dir_i.err.uncorrectable && dir_i.err.way == way_t'(op_i.dir_way))) begin
        d.err.syndrome = SYNDROME_W'(DIR_MARK);
      end else begin
        d.err.syndrome = dir_i.err.syndrome;
      end
      d.err.valid = 1'b1;
      d.err.kind  = ERR_DIR_UE;
      d.err.set   = set_t'(dir_set);
      d.err.way   = way_t'(op_i.dir_way);
      d.err.line  = op_i.line;
      d.err.core  = '0;
    end

    // a line moved out of a way whose entry was lost is reported like a lost pointer
    if (op_i.op == TP_DIR_RELEASE && d.move_lost) begin
      if (dir_i.err.valid && dir_i.err.uncorrectable) begin
        d.err.way      = dir_i.err.way;
        d.err.syndrome = dir_i.err.syndrome;
      end else begin
        d.err.way      = first_way(way_vec_t'(dir_i.quarantine));
        d.err.syndrome = SYNDROME_W'(DIR_MARK);
      end
      d.err.valid = 1'b1;
      d.err.kind  = ERR_DIR_UE;
      d.err.set   = set_t'(dir_set);
      d.err.line  = op_i.line;
      d.err.core  = '0;
    end

    decision_o = d;
  end

  `SOL_ASSERT(
      victim_way_unlocked,
      valid_i && decision_o.res.status == RES_DONE && (op_i.op inside {TP_READ, TP_MOVE_PLACE} || op_i.op == TP_WRITEBACK && (absent || writeback_lost || op_i.snooped)) && !found && decision_o.res.way_valid |-> !tag_i.lock[decision_o.res.way],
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
              valid_i && op_i.op == TP_DIR_RELEASE && !op_i.move_on && dir_i.hit |-> dir_i.hit_way == op_i.dir_way,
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
  `SOL_ASSERT(relocating_slot_to_turn_holder,
              valid_i && turn_valid_i && decision_o.take_valid &&
                  decision_o.take.slot != slot_id_t'(RELOC_SLOTS - 1) |-> turn_own,
              clk_i, rst_ni)
  `SOL_ASSERT(op_known,
              valid_i |-> op_i.op inside {TP_READ, TP_EVICT, TP_WRITEBACK, TP_DIR_RELEASE, TP_UNDO,
              TP_MOVE_PLACE, TP_MOVE_POINTER, TP_MOVE_TAKE, TP_MAINT, TP_WALK}, clk_i, rst_ni)
  `SOL_ASSERT(maint_command_known, valid_i && op_i.op == TP_MAINT |-> op_i.maint != MAINT_NONE,
              clk_i, rst_ni)

endmodule

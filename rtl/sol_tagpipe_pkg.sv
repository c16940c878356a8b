package sol_tagpipe_pkg;

  import sol_pkg::*;

  // row geometry
  localparam int unsigned TAG_ROWS = LLC_SETS / BANKS;
  localparam int unsigned TAG_ROW_ADDR_W = LLC_SET_BITS - BANK_W;
  localparam int unsigned DIR_ROWS = DIR_SETS / BANKS;
  localparam int unsigned DIR_ROW_ADDR_W = DIR_SET_BITS - BANK_W;
  localparam int unsigned MARKED_SETS = 4;
  localparam int unsigned RESERVE_W = 3;

  typedef logic [TAG_ROW_W-1:0] tag_row_t;
  typedef logic [DIR_ROW_W-1:0] dir_row_t;
  typedef logic [TAG_ROW_ADDR_W-1:0] tag_row_addr_t;
  typedef logic [DIR_ROW_ADDR_W-1:0] dir_row_addr_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [TAG_REPL_W-1:0] repl_state_t;
  typedef logic [DIR_REPL_W-1:0] dir_plru_t;
  typedef tag_entry_t [LLC_WAYS-1:0] tag_entries_t;
  typedef dir_entry_t [DIR_WAYS-1:0] dir_entries_t;

  // one array error picked per pass
  typedef struct packed {
    logic                  valid;
    logic                  uncorrectable;
    way_t                  way;
    logic [SYNDROME_W-1:0] syndrome;
  } row_err_t;

  // rows after the SECDED decode, registered at the end of the output stage
  typedef struct packed {
    tag_entries_t entries;
    way_vec_t     quarantine;
    repl_state_t  repl;
    row_err_t     err;
  } tag_dec_row_t;

  typedef struct packed {
    dir_entries_t entries;
    dir_way_vec_t quarantine;
    dir_plru_t    plru;
    row_err_t     err;
  } dir_dec_row_t;

  // tag row after compare and ECC
  typedef struct packed {
    tag_entries_t entries;
    way_vec_t     quarantine;
    repl_state_t  repl;
    logic         hit;
    way_t         hit_way;
    logic         invalid_valid;
    way_t         invalid_way;
    logic         victim_valid;
    way_t         victim_way;
    way_vec_t     aged_ways;
    logic [RRPV_W-1:0] age_step;
    logic         nonheld_valid;
    logic         move_valid;
    way_t         move_way;
    logic         quarantine_any;
    way_vec_t     lock;
    row_err_t     err;
  } tag_look_t;

  // directory row after compare and ECC
  typedef struct packed {
    dir_entries_t entries;
    dir_way_vec_t quarantine;
    dir_plru_t    plru;
    logic         hit;
    dir_way_t     hit_way;
    logic         free_valid;
    dir_way_t     free_way;
    logic         victim_valid;
    dir_way_t     victim_way;
    dir_way_vec_t lock;
    logic         marked;
    row_err_t     err;
  } dir_look_t;

  // decision handed to the check stage
  typedef struct packed {
    tp_res_t      res;
    tag_entries_t tag_entries;
    way_vec_t     tag_quarantine;
    repl_state_t  repl;
    dir_entries_t dir_entries;
    dir_way_vec_t dir_quarantine;
    dir_plru_t    plru;
    logic         cam_llc;
    logic         cam_dir;
    line_t        victim_line;
    logic         victim_read;
    logic         victim_release;
    logic         wb_only;
    logic         reloc_read;
    logic         ptr_read;
    logic         take_valid;
    reloc_take_t  take;
    logic         hold_dir_valid;
    dir_way_t     hold_dir_way;
    logic         count_relocation;
    logic         count_hit;
    logic         count_miss;
    logic         count_incl_victim;
    logic         count_dir_victim;
    logic         mark_set;
    logic         move_lost;
    err_rec_t     err;
  } decision_t;

  // facts of the operation's rows shared by every operation family of the decision
  typedef struct packed {
    set_t                 set;
    dir_set_t             dir_set;
    core_vec_t            requester;
    tag_entry_t           hit_entry;
    dir_entry_t           dir_entry;
    core_vec_t            holders;
    core_vec_t            others;
    logic                 owned;
    logic                 lost;
    logic                 unknown_holders;
    core_vec_t            maint_snoops;
    logic                 maint_dirty;
    logic                 victim_priv;
    logic                 victim_dirty;
    line_t                victim_line;
    logic                 victim_dir_found;
    dir_way_t             victim_dir_way;
    logic                 ptr_hit;
    logic                 found;
    logic                 found_dirty;
    way_t                 found_way;
    set_t                 found_set;
    logic                 slot_any;
    slot_id_t             slot_pick;
    logic                 reloc_slot_any;
    slot_id_t             reloc_slot_pick;
    logic                 absent;
    logic                 absent_read;
    logic                 absent_lost;
    logic                 writeback_lost;
    logic                 alloc_valid;
    way_t                 alloc_way;
    logic                 alloc_from_victim;
    logic                 way_locked;
  } decide_facts_t;

  // what a written row still claims while its tracker has not loaded the record
  typedef struct packed {
    logic     valid;
    set_t     set;
    logic     llc_valid;
    way_t     way;
    logic     dir_valid;
    dir_way_t dir_way;
    logic     hold_dir_valid;
    dir_way_t hold_dir_way;
    logic     reserve;
  } claim_t;

  /* verilator lint_off UNUSEDSIGNAL */

  // Move and walk operations name their tag row in op.set, every other operation works on its
  // line's set. Pointer and directory walks name their directory row in op.line, and a pointer
  // walk keeps op.set for the target. The row line keeps the tag and carries the row's set, so
  // the set and directory set of every stage come from it.
  function automatic logic row_from_set(tp_op_t op);
    return op.op inside {TP_MOVE_PLACE, TP_MOVE_TAKE} ||
        (op.op == TP_WALK && !(op.walk inside {WALK_POINTER, WALK_DIR}));
  endfunction

  // A pointer walk takes the upper set bits from its target, so on the target's own directory
  // row it reads the target's tag row as well, which the check for entries without a tag needs.
  function automatic line_t row_line(tp_op_t op);
    line_t line;
    line = row_from_set(op) ? {line_llc_tag(op.line), op.set} : op.line;
    if (op.op == TP_WALK && op.walk == WALK_POINTER) begin
      line[LLC_SET_BITS-1:DIR_SET_BITS] = op.set[LLC_SET_BITS-1:DIR_SET_BITS];
    end
    return line;
  endfunction

  // operations that may read the data array, and those that may need a writeback entry
  // A WriteBack of an LLC-absent line takes a way and may evict a dirty victim. Such lines
  // exist only in the non-inclusive policy. In the other policies only the second pass of a
  // WriteBack whose sender was snooped in a marked set can take a way.
  function automatic logic reads_data(tp_op_t op, incl_policy_e incl);
    return op.op inside {TP_READ, TP_MAINT, TP_MOVE_PLACE, TP_MOVE_TAKE} ||
        (op.op == TP_WRITEBACK && (incl == POLICY_NON_INCLUSIVE || op.snooped));
  endfunction

  function automatic logic reserves(tp_op_t op, incl_policy_e incl);
    return op.op inside {TP_READ, TP_MAINT, TP_MOVE_PLACE} ||
        (op.op == TP_WRITEBACK && (incl == POLICY_NON_INCLUSIVE || op.snooped));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit of a 16-bit vector. The priority is built from a prefix OR and an encoder
  // rather than a chain of compares, because it sits on the lookup and decision paths.
  function automatic way_t first_way(way_vec_t vec);
    way_vec_t below;
    way_vec_t lowest;
    way_t     way;
    below[0] = 1'b0;
    for (int w = 1; w < LLC_WAYS; w++) begin
      below[w] = below[w-1] | vec[w-1];
    end
    lowest = vec & ~below;
    way = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      way |= lowest[w] ? way_t'(w) : '0;
    end
    return way;
  endfunction

  // Trackers at or above the lowest set bit, from a prefix OR of logarithmic depth
  function automatic trk_vec_t tracker_and_above(trk_vec_t vec);
    trk_vec_t above;
    above = vec;
    for (int d = 1; d < TRACKERS; d *= 2) begin
      above |= above << d;
    end
    return above;
  endfunction

  // Tree-PLRU over 16 leaves in heap order (node n has children 2n+1 and 2n+2). A node
  // bit of 1 sends the next victim to the upper half. The walk takes the pointed half
  // only when it holds a candidate. Every node decides at once from the candidates of its
  // two halves, and the way bits then select along the path.
  function automatic way_t plru_pick(logic [PLRU_W-1:0] state, way_vec_t candidates);
    logic [2*LLC_WAYS-2:0] any;
    logic [    PLRU_W-1:0] go_upper;
    logic [LLC_WAYS/2-1:0] level_go;
    way_t                  way;
    for (int w = 0; w < LLC_WAYS; w++) begin
      any[LLC_WAYS-1+w] = candidates[w];
    end
    for (int n = LLC_WAYS - 2; n >= 0; n--) begin
      any[n] = any[2*n+1] | any[2*n+2];
    end
    for (int n = 0; n < PLRU_W; n++) begin
      go_upper[n] = state[n] ? any[2*n+2] : !any[2*n+1];
    end
    way = '0;
    for (int level = 0; level < WAY_W; level++) begin
      level_go = '0;
      for (int k = 0; k < (1 << level); k++) begin
        level_go[k] = go_upper[(1<<level)-1+k];
      end
      way[WAY_W-1-level] = level_go[int'(way)>>(WAY_W-level)];
    end
    return way;
  endfunction

  // point every node on the path away from the way just used
  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] state, way_t way);
    logic        [PLRU_W-1:0] next;
    int unsigned              node;
    next = state;
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      next[node] = !way[WAY_W-1-level];
      node = way[WAY_W-1-level] ? 2 * node + 2 : 2 * node + 1;
    end
    return next;
  endfunction

  typedef logic [LLC_WAYS-1:0][RRPV_W-1:0] rrpv_vec_t;

  function automatic logic [RRPV_W-1:0] rrpv_of(repl_state_t state, way_t way);
    rrpv_vec_t rrpv;
    rrpv = rrpv_vec_t'(state);
    return rrpv[way];
  endfunction

  function automatic repl_state_t rrpv_set(repl_state_t state, way_t way, logic [RRPV_W-1:0] value);
    rrpv_vec_t rrpv;
    rrpv = rrpv_vec_t'(state);
    rrpv[way] = value;
    return repl_state_t'(rrpv);
  endfunction

  // Ways of a candidate vector at each RRPV value. The largest value present and the first way
  // at it are taken from these four vectors side by side instead of a compare chain.
  typedef logic [(1<<RRPV_W)-1:0][LLC_WAYS-1:0] rrpv_levels_t;

  function automatic rrpv_levels_t rrpv_levels(repl_state_t state, way_vec_t candidates);
    rrpv_levels_t levels;
    for (int v = 0; v < (1 << RRPV_W); v++) begin
      for (int w = 0; w < LLC_WAYS; w++) begin
        levels[v][w] = candidates[w] && rrpv_of(state, way_t'(w)) == RRPV_W'(v);
      end
    end
    return levels;
  endfunction

  function automatic logic [RRPV_W-1:0] rrpv_top(rrpv_levels_t levels);
    logic [RRPV_W-1:0] top;
    top = '0;
    for (int v = 1; v < (1 << RRPV_W); v++) begin
      if (|levels[v]) begin
        top = RRPV_W'(v);
      end
    end
    return top;
  endfunction

  function automatic way_t srrip_pick(rrpv_levels_t levels);
    way_t way;
    way = first_way(levels[0]);
    for (int v = 1; v < (1 << RRPV_W); v++) begin
      if (|levels[v]) begin
        way = first_way(levels[v]);
      end
    end
    return way;
  endfunction

  // exactly one bit set, from an any/many tree over the halves
  function automatic logic single_way(way_vec_t vec);
    logic [2*LLC_WAYS-2:0] any;
    logic [2*LLC_WAYS-2:0] many;
    for (int w = 0; w < LLC_WAYS; w++) begin
      any[LLC_WAYS-1+w]  = vec[w];
      many[LLC_WAYS-1+w] = 1'b0;
    end
    for (int n = LLC_WAYS - 2; n >= 0; n--) begin
      any[n]  = any[2*n+1] | any[2*n+2];
      many[n] = many[2*n+1] | many[2*n+2] | (any[2*n+1] & any[2*n+2]);
    end
    return any[0] && !many[0];
  endfunction

  // SRRIP ages the ways of the victim class by one common step, so the largest reaches the maximum
  function automatic repl_state_t rrpv_age(repl_state_t state, way_vec_t ways,
                                           logic [RRPV_W-1:0] step);
    repl_state_t next;
    next = state;
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (ways[w]) begin
        next = rrpv_set(next, way_t'(w), rrpv_of(state, way_t'(w)) + step);
      end
    end
    return next;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */

  // replacement state after a line is placed in a way, aged first when the way was a victim
  function automatic repl_state_t repl_insert(repl_policy_e policy, tag_look_t look,
                                              logic from_victim, way_t way,
                                              logic [RRPV_W-1:0] rrpv);
    repl_state_t next;
    if (policy == REPL_SRRIP) begin
      next = from_victim ? rrpv_age(look.repl, look.aged_ways, look.age_step) : look.repl;
      next = rrpv_set(next, way, rrpv);
    end else begin
      next = look.repl;
      next[PLRU_W-1:0] = plru_touch(look.repl[PLRU_W-1:0], way);
    end
    return next;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // directory entry that no longer points at a relocated way
  function automatic dir_entry_t dir_clear_pointer(dir_entry_t entry);
    dir_entry_t next;
    next             = entry;
    next.ptr_valid   = 1'b0;
    next.ptr_set     = '0;
    next.ptr_way     = '0;
    next.reloc_dirty = 1'b0;
    return next;
  endfunction

  // directory entry whose line leaves the LLC while its holders keep it
  function automatic dir_entry_t dir_make_absent(dir_entry_t entry);
    dir_entry_t next;
    next            = dir_clear_pointer(entry);
    next.llc_absent = 1'b1;
    return next;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */

  // decision before any operation acts, the rows written back as read
  function automatic decision_t decision_init(tp_op_t op, tag_look_t tag, dir_look_t dir);
    decision_t d;
    d                = '0;
    d.res.src        = op.src;
    d.res.tracker    = op.tracker;
    d.res.data_set   = line_set(row_line(op));
    d.res.status     = RES_DONE;
    d.res.snp_op     = SNP_INVALIDATE;
    d.res.grant      = GRANT_E;
    d.tag_entries    = tag.entries;
    d.tag_quarantine = tag.quarantine;
    d.repl           = tag.repl;
    d.dir_entries    = dir.entries;
    d.dir_quarantine = dir.quarantine;
    d.plru           = dir.plru;
    d.mark_set       = dir.err.valid && dir.err.uncorrectable;
    return d;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // one error reported per pass, uncorrectable ones first and tags ahead of the directory
  function automatic err_rec_t row_error(row_err_t tag, row_err_t dir, set_t set,
                                         dir_set_t dir_set);
    err_rec_t err;
    err      = '0;
    err.set  = set;
    err.line = '0;
    err.core = '0;
    if (tag.valid && tag.uncorrectable) begin
      err.valid    = 1'b1;
      err.kind     = ERR_TAG_UE;
      err.way      = tag.way;
      err.syndrome = tag.syndrome;
    end else if (dir.valid && dir.uncorrectable) begin
      err.valid    = 1'b1;
      err.kind     = ERR_DIR_UE;
      err.set      = set_t'(dir_set);
      err.way      = dir.way;
      err.syndrome = dir.syndrome;
    end else if (tag.valid) begin
      err.valid    = 1'b1;
      err.kind     = ERR_TAG_CE;
      err.way      = tag.way;
      err.syndrome = tag.syndrome;
    end else if (dir.valid) begin
      err.valid    = 1'b1;
      err.kind     = ERR_DIR_CE;
      err.set      = set_t'(dir_set);
      err.way      = dir.way;
      err.syndrome = dir.syndrome;
    end else begin
      err.kind = ERR_NONE;
    end
    return err;
  endfunction

endpackage

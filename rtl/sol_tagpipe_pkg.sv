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

  // tag row after compare and ECC
  typedef struct packed {
    tag_entries_t entries;
    way_vec_t     quarantine;
    repl_state_t  repl;
    repl_state_t  aged;
    logic         hit;
    way_t         hit_way;
    logic         invalid_valid;
    way_t         invalid_way;
    logic         victim_valid;
    way_t         victim_way;
    logic         nonheld_valid;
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
    err_rec_t     err;
  } decision_t;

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

  function automatic line_t row_line(tp_op_t op);
    return row_from_set(op) ? {line_llc_tag(op.line), op.set} : op.line;
  endfunction

  // operations that may read the data array, and those that may need a writeback entry
  // A WriteBack of an LLC-absent line takes a way and may evict a dirty victim. Such lines
  // exist only in the non-inclusive policy, which only a reset leaves.
  function automatic logic reads_data(tp_op_t op, incl_policy_e incl);
    return op.op inside {TP_READ, TP_MAINT, TP_MOVE_PLACE, TP_MOVE_TAKE} ||
        (op.op == TP_WRITEBACK && incl == POLICY_NON_INCLUSIVE);
  endfunction

  function automatic logic reserves(tp_op_t op, incl_policy_e incl);
    return op.op inside {TP_READ, TP_MAINT, TP_MOVE_PLACE} ||
        (op.op == TP_WRITEBACK && incl == POLICY_NON_INCLUSIVE);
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

endpackage

// The models index with int and hand whole result records to helpers that read a few
// fields of them.
/* verilator lint_off UNUSEDSIGNAL */
module tb_tagpipe;

  import sol_pkg::*;

  localparam int unsigned TAG_ROWS = LLC_SETS / BANKS;
  localparam int unsigned LINES_PER_SET = 28;
  localparam int unsigned HOLD_MAX = 30;
  localparam core_vec_t ALL_CORES = '1;

  // sets under traffic: 1 and 9 share directory set 1, 2 and 10 share directory set 2
  localparam int unsigned ACTIVE_SETS = 6;
  localparam int unsigned ACTIVE[ACTIVE_SETS] = '{1, 9, 2, 10, 3, 4};

  // clock and dut

  logic clk;
  logic rst_n;

  // The clock starts high, so its first falling edge, which runs the models, comes after the
  // reset is applied. Starting low, a random initial value of one made it fall at time zero
  // while the reset and init_done still held random values.
  initial clk = 1'b1;
  always #5 clk = !clk;

  cfg_t                         cfg;
  logic                         quiesce;
  logic                         idle;
  logic                         slice_marked;
  logic                         init_done;
  logic          [TRACKERS-1:0] op_valid;
  tp_op_t        [TRACKERS-1:0] op;
  logic          [TRACKERS-1:0] op_grant;
  loc_rec_t      [TRACKERS-1:0] loc;
  logic                         res_valid;
  tp_res_t                      res;
  logic                         cam_valid;
  line_t         [         1:0] cam_line;
  logic          [         1:0] cam_line_valid;
  logic                         cam_hit;
  logic                         data_rd_valid;
  data_rd_t                     data_rd;
  logic          [   BANKS-1:0] data_wr_wait;
  data_room_t                   data_rd_free;
  logic          [      WB_W:0] wb_free;
  logic                         wb_alloc_valid;
  mem_wb_alloc_t                wb_alloc;
  wb_id_t                       wb_alloc_id;
  slc_event_t                   event_out;
  logic          [RELOC_SLOTS-1:0] move_grant;
  logic                         turn_kick;
  logic                         take_valid;
  reloc_take_t                  take;
  logic                         bit_valid;
  set_t                         bit_set;
  logic                         bit_value;
  logic                         walk_valid;
  tp_op_t                       walk_op;
  logic                         walk_grant;
  logic                         walk_res_valid;
  logic [1:0]                   walk_spend;
  err_rec_t                     err;

  sol_tagpipe dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .quiesce_i       (quiesce),
      .idle_o          (idle),
      .marked_o        (slice_marked),
      .job_cache_i     (1'b0),
      .marks_clear_i   (1'b0),
      .init_done_o     (init_done),
      .op_valid_i      (op_valid),
      .op_i            (op),
      .op_grant_o      (op_grant),
      .loc_i           (loc),
      .res_valid_o     (res_valid),
      .res_o           (res),
      .move_valid_i    ('0),
      .move_i          ('0),
      .move_grant_o    (move_grant),
      .slot_loc_i      ('0),
      .slot_skip_i     ('0),
      .slot_hold_i     (1'b0),
      .owed_i          ('0),
      .reserve_i       ('0),
      .turn_kick_o     (turn_kick),
      .slot_free_i     ('0),
      .take_valid_o    (take_valid),
      .take_o          (take),
      .bit_valid_o     (bit_valid),
      .bit_set_o       (bit_set),
      .bit_value_o     (bit_value),
      .walk_valid_i    (walk_valid),
      .walk_i          (walk_op),
      .walk_urgent_i   (1'b0),
      .walk_grant_o    (walk_grant),
      .walk_res_valid_o(walk_res_valid),
      .walk_spend_o    (walk_spend),
      .cam_valid_o     (cam_valid),
      .cam_line_o      (cam_line),
      .cam_line_valid_o(cam_line_valid),
      .cam_hit_i       (cam_hit),
      .data_rd_valid_o (data_rd_valid),
      .data_rd_o       (data_rd),
      .data_wr_wait_i  (data_wr_wait),
      .data_rd_free_i  (data_rd_free),
      .wb_free_i       (wb_free),
      .wb_alloc_valid_o(wb_alloc_valid),
      .wb_alloc_o      (wb_alloc),
      .wb_alloc_id_i   (wb_alloc_id),
      .event_o         (event_out),
      .err_o           (err)
  );

  // bookkeeping

  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned seed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // reference rows

  typedef struct {
    bit    valid;
    bit    dirty;
    bit    priv;
    part_t part;
    line_t line;
    bit    quar;
  } ref_way_t;

  typedef struct {
    bit        valid;
    line_t     line;
    bit        excl;
    core_vec_t sharers;
    bit        quar;
  } ref_entry_t;

  ref_way_t   llc          [LLC_SETS] [LLC_WAYS];
  ref_entry_t dir          [DIR_SETS] [DIR_WAYS];
  bit         marked       [DIR_SETS];

  // cycle in which a record last covered a way or entry
  int         llc_locked_at[LLC_SETS] [LLC_WAYS];
  int         dir_locked_at[DIR_SETS] [DIR_WAYS];

  function automatic set_t set_of(line_t line);
    return line[LLC_SET_BITS-1:0];
  endfunction

  function automatic dir_set_t dset_of(line_t line);
    return line[DIR_SET_BITS-1:0];
  endfunction

  function automatic int find_way(line_t line);
    set_t set = set_of(line);
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (llc[set][w].valid && !llc[set][w].quar && llc[set][w].line == line) return w;
    end
    return -1;
  endfunction

  function automatic int find_entry(line_t line);
    dir_set_t dset = dset_of(line);
    for (int e = 0; e < DIR_WAYS; e++) begin
      if (dir[dset][e].valid && !dir[dset][e].quar && dir[dset][e].line == line) return e;
    end
    return -1;
  endfunction

  function automatic bit set_quarantined(set_t set);
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (llc[set][w].quar) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dir_quarantined(dir_set_t dset);
    for (int e = 0; e < DIR_WAYS; e++) begin
      if (dir[dset][e].quar) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dir_marked(dir_set_t dset);
    return marked[dset] || dir_quarantined(dset);
  endfunction

  // core model

  typedef enum int {
    C_I,
    C_S,
    C_E,
    C_M
  } cstate_e;

  typedef enum int {
    N_NONE,
    N_EVICT,
    N_WRITEBACK
  } notice_e;

  cstate_e core_state[NUM_CORES] [line_t];
  notice_e pending   [NUM_CORES] [line_t];
  bit      snooped   [NUM_CORES] [line_t];
  bit      lost      [   line_t];

  function automatic cstate_e state_of(int core, line_t line);
    if (core_state[core].exists(line)) return core_state[core][line];
    return C_I;
  endfunction

  function automatic notice_e pending_of(int core, line_t line);
    if (pending[core].exists(line)) return pending[core][line];
    return N_NONE;
  endfunction

  // a snoop answered at once, returns whether dirty data came back
  function automatic bit snoop(int core, line_t line, snp_op_e kind, bit any_core);
    cstate_e st = state_of(core, line);
    notice_e pn = pending_of(core, line);
    bit      held;
    bit      dirty;
    held  = st != C_I || pn == N_WRITEBACK;
    dirty = st == C_M || pn == N_WRITEBACK;
    check(held || pn == N_EVICT || any_core, $sformatf(
          "snoop to core %0d for line %h that holds nothing", core, line));
    if (pn != N_NONE) begin
      snooped[core][line] = 1'b1;
    end
    if (kind == SNP_DOWNGRADE && st != C_I) begin
      core_state[core][line] = C_S;
    end else begin
      core_state[core][line] = C_I;
    end
    return dirty;
  endfunction

  function automatic bit snoop_all(core_vec_t targets, line_t line, snp_op_e kind, bit any_core);
    bit dirty = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (targets[c]) dirty |= snoop(c, line, kind, any_core);
    end
    return dirty;
  endfunction

  // every holder is listed and a single writer excludes readers
  function automatic void check_line(line_t line);
    int        e = find_entry(line);
    int        writers = 0;
    int        readers = 0;
    core_vec_t listed = e >= 0 ? dir[dset_of(line)][e].sharers : '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      cstate_e st = state_of(c, line);
      bit      taken = snooped[c].exists(line) && snooped[c][line];
      if (st == C_E || st == C_M) writers++;
      if (st == C_S) readers++;
      if ((st != C_I || pending_of(
              c, line
          ) != N_NONE && !taken) && !(lost.exists(
              line
          ) && lost[line])) begin
        check(listed[c], $sformatf("core %0d holds line %h without a directory entry bit", c, line
              ));
      end
    end
    check(writers <= 1 && !(writers == 1 && readers > 0), $sformatf(
          "line %h has %0d writers and %0d readers", line, writers, readers));
  endfunction

  // tracker model

  typedef enum int {
    T_FREE,
    T_WAIT,
    T_PIPE,
    T_HOLD
  } tstate_e;

  typedef enum int {
    A_FREE,
    A_ISSUE
  } after_e;

  typedef struct {
    tstate_e  state;
    int       delay;
    after_e   after;
    tp_op_t   op;
    int       rise;
    loc_rec_t loc;
    bit       sec_valid;
    line_t    sec_line;
    bit       grant_pending;
    grant_e   grant;
    bit       upgrade_pending;
    int       wb_release;
    int       wb_release_at;
    bit       undo;
    bit       notice;
    line_t    req_line;
  } trk_t;

  trk_t trk[TRACKERS];

  function automatic trk_t idle_tracker();
    trk_t value;
    value.state           = T_FREE;
    value.delay           = 0;
    value.after           = A_FREE;
    value.op              = '0;
    value.rise            = 0;
    value.loc             = '0;
    value.sec_valid       = 1'b0;
    value.sec_line        = '0;
    value.grant_pending   = 1'b0;
    value.grant           = GRANT_S;
    value.upgrade_pending = 1'b0;
    value.wb_release      = -1;
    value.wb_release_at   = 0;
    value.undo            = 1'b0;
    value.notice          = 1'b0;
    value.req_line        = '0;
    return value;
  endfunction

  typedef struct {
    int      core;
    line_t   line;
    notice_e kind;
    part_t   part;
    int      ready;
  } notice_t;

  notice_t notices[$];

  line_t pool[$];

  // A request allocated in the cycle in which a result is seen also compares with the
  // result's victim lines, which the check stage shows one cycle earlier.
  function automatic bit line_busy(line_t line);
    if (cam_valid && !cam_hit) begin
      for (int i = 0; i < 2; i++) begin
        if (cam_line_valid[i] && cam_line[i] == line) return 1'b1;
      end
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk[t].state != T_FREE &&
          (trk[t].req_line == line || trk[t].sec_valid && trk[t].sec_line == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the line each tracker works on, kept as of the last clock edge for the compare
  logic  [TRACKERS-1:0] cam_busy_q;
  line_t [TRACKERS-1:0] cam_line_q;
  logic  [TRACKERS-1:0] cam_sec_valid_q;
  line_t [TRACKERS-1:0] cam_sec_q;
  logic                 cam_spurious_q;

  always_comb begin
    cam_hit = 1'b0;
    if (cam_valid) begin
      for (int i = 0; i < 2; i++) begin
        if (cam_line_valid[i]) begin
          for (int t = 0; t < TRACKERS; t++) begin
            if (cam_busy_q[t] && cam_line_q[t] == cam_line[i]) cam_hit = 1'b1;
            if (cam_busy_q[t] && cam_sec_valid_q[t] && cam_sec_q[t] == cam_line[i]) cam_hit = 1'b1;
          end
        end
      end
      if (cam_spurious_q) cam_hit = 1'b1;
    end
  end

  // writeback entries

  bit wb_busy[WB_ENTRIES];
  int wb_auto_at[WB_ENTRIES];

  function automatic int wb_first_free();
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (!wb_busy[i]) return i;
    end
    return 0;
  endfunction

  function automatic int wb_count_free();
    int count = 0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (!wb_busy[i]) count++;
    end
    return count;
  endfunction

  // inputs for the next cycle

  logic [TRACKERS-1:0] op_valid_next;
  tp_op_t [TRACKERS-1:0] op_next;
  loc_rec_t [TRACKERS-1:0] loc_next;
  logic quiesce_next;
  logic [BANKS-1:0] wait_next;
  cfg_t cfg_next;
  int wait_left[BANKS];
  int data_queued;
  int data_started_at;
  int unsigned data_drain_percent;

  always @(posedge clk) begin
    op_valid     <= op_valid_next;
    op           <= op_next;
    loc          <= loc_next;
    quiesce      <= quiesce_next;
    data_wr_wait <= wait_next;
    cfg          <= cfg_next;
    wb_free      <= (WB_W + 1)'(wb_count_free());
    data_rd_free <= (DATA_QUEUE_W + 1)'(DATA_QUEUE - data_queued);
    wb_alloc_id  <= wb_id_t'(wb_first_free());
    for (int t = 0; t < TRACKERS; t++) begin
      cam_busy_q[t]      <= trk[t].state != T_FREE;
      cam_line_q[t]      <= trk[t].req_line;
      cam_sec_valid_q[t] <= trk[t].sec_valid;
      cam_sec_q[t]       <= trk[t].sec_line;
    end
    cam_spurious_q <= spurious_percent != 0 && chance(spurious_percent);
  end

  // arbiter reference

  typedef struct {
    bit       valid;
    dir_set_t dset;
    bit       read;
  } issued_t;

  issued_t issued[6];

  // issue opens one cycle after initialization ends or quiesce falls
  bit issue_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_open_q <= 1'b0;
    else issue_open_q <= init_done && !quiesce;
  end

  function automatic bit eligible(int t);
    dir_set_t dset = dset_of(op[t].line);
    logic [BANK_W-1:0] bank = dset[BANK_W-1:0];
    bit read = sol_tagpipe_pkg::reads_data(op[t], cfg.incl);
    int reserved = 0;
    if (!op_valid[t] || quiesce || !init_done || !issue_open_q) return 1'b0;
    for (int k = 1; k <= 2; k++) begin
      if (issued[k].valid && issued[k].dset == dset) return 1'b0;
    end
    if (issued[5].valid && issued[5].dset[BANK_W-1:0] == bank) return 1'b0;
    if (read) begin
      if (data_wr_wait[bank]) return 1'b0;
      for (int k = 1; k <= 5; k++) begin
        if (issued[k].valid && issued[k].read) reserved++;
      end
      if (int'(wb_free) <= reserved) return 1'b0;
      if (int'(data_rd_free) <= reserved) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int expected_grant();
    int best = -1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (eligible(t) && (best < 0 || trk[t].rise < trk[best].rise)) best = t;
    end
    return best;
  endfunction

  // test controls

  int unsigned spurious_percent;
  bit          trace_valid;
  line_t       trace_line;
  bit          traffic_on;
  int unsigned request_percent;
  int unsigned notice_delay_max;
  int unsigned count_hit;
  int unsigned count_miss;
  int unsigned count_incl;
  int unsigned count_dvic;
  int unsigned count_replay;
  int unsigned count_cancel;
  int unsigned count_poison;
  int unsigned count_stale;
  int unsigned count_sender_snoops;
  int unsigned count_stale_last;
  int unsigned count_undo;
  int unsigned count_lost;
  int unsigned count_marked_miss;
  int unsigned count_scanned;
  int unsigned count_flagged;
  int unsigned count_orphans;
  int unsigned count_released;
  int unsigned count_refused;
  bit          any_marked;
  int unsigned count_err;
  int unsigned count_forward;
  int unsigned count_injected;

  typedef struct {
    bit                    valid;
    err_kind_e             kind;
    set_t                  set;
    way_t                  way;
    logic [SYNDROME_W-1:0] syndrome;
    bit                    tag_row;
    set_t                  llc_set;
    dir_set_t              dir_set;
  } expected_err_t;

  expected_err_t expected_err;
  bit            err_cancelled;
  int unsigned   count_err_replayed;

  // result checking

  bit            rd_seen;
  data_rd_t      rd_last;
  bit            alloc_seen;
  mem_wb_alloc_t alloc_last;
  wb_id_t        alloc_id_last;
  tp_op_t        granted_op    [int];

  function automatic bit possibly_locked_llc(set_t set, int w, int since);
    return llc_locked_at[set][w] >= since;
  endfunction

  function automatic bit locked_now_llc(set_t set, int w);
    for (int t = 0; t < TRACKERS; t++) begin
      if (loc[t].llc_valid && loc[t].set == set && int'(loc[t].way) == w) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit locked_now_dir(dir_set_t dset, int e);
    for (int t = 0; t < TRACKERS; t++) begin
      if (loc[t].dir_valid && loc[t].dir_set == dset && int'(loc[t].dir_way) == e) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit allowed_way(part_t part, int w, set_t set);
    return cfg.part_mask[part][w] && !cfg.retired[w] && !llc[set][w].quar;
  endfunction

  // a free directory entry that no record covered since the operation was granted
  function automatic bit free_entry_available(dir_set_t dset, int since);
    for (int e = 0; e < DIR_WAYS; e++) begin
      if (!dir[dset][e].valid && !dir[dset][e].quar && dir_locked_at[dset][e] < since) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dir_victim_available(dir_set_t dset, int since);
    for (int e = 0; e < DIR_WAYS; e++) begin
      if (dir[dset][e].valid && !dir[dset][e].quar && dir_locked_at[dset][e] < since) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check_new_entry(dir_set_t dset, int e);
    check(!dir[dset][e].valid && !dir[dset][e].quar, $sformatf(
          "allocated directory entry %0d of set %0d is not free", e, dset));
    check(!locked_now_dir(dset, e), $sformatf(
          "allocated directory entry %0d of set %0d is locked", e, dset));
  endfunction

  function automatic void check_data_read(bit expected, data_dest_e dest, int id, set_t set,
                                          way_t way);
    check(rd_seen == expected, $sformatf("data read %0d, expected %0d", rd_seen, expected));
    if (rd_seen && expected) begin
      check(
          rd_last.dest == dest && int'(rd_last.dest_id) == id && rd_last.set == set &&
                rd_last.way == way,
          $sformatf(
          "data read to %0d/%0d at %0d/%0d", rd_last.dest, rd_last.dest_id, rd_last.set, rd_last.way
          ));
    end
  endfunction

  // the tracker answers a completed read
  task automatic finish_read(int t, tp_res_t r);
    line_t line = trk[t].op.line;
    int    core = int'(trk[t].op.core);
    trk[t].loc.llc_valid = r.way_valid;
    trk[t].loc.set       = set_of(line);
    trk[t].loc.way       = r.way;
    trk[t].loc.dir_valid = r.dir_valid;
    trk[t].loc.dir_set   = dset_of(line);
    trk[t].loc.dir_way   = r.dir_way;
    trk[t].state         = T_HOLD;
    trk[t].after         = A_FREE;
    trk[t].delay         = rand_range(2, HOLD_MAX);
    if (r.poison_err) begin
      return;
    end
    if (!r.llc_hit && chance(4)) begin
      trk[t].undo  = 1'b1;
      trk[t].after = A_ISSUE;
      return;
    end
    trk[t].grant_pending   = 1'b1;
    trk[t].grant           = r.grant;
    trk[t].upgrade_pending = r.dataless;
  endtask

  task automatic process_result(tp_res_t r, int grant_cycle, bit cancelled);
    int        t = int'(r.tracker);
    tp_op_t    o = trk[t].op;
    set_t      set = set_of(o.line);
    dir_set_t  dset = dset_of(o.line);
    core_vec_t req = core_vec_t'(1) << o.core;
    int        hw = find_way(o.line);
    int        de = find_entry(o.line);
    bit        marked_set = dir_marked(dset);
    bit        hit_entry_priv = hw >= 0 && llc[set][hw].priv;
    bit        is_lost = marked_set && de < 0 && hw >= 0 && hit_entry_priv;
    core_vec_t holders = de >= 0 ? dir[dset][de].sharers : is_lost ? ALL_CORES : '0;
    core_vec_t others = holders & ~req;
    bit        owned = others != '0 && (is_lost || de >= 0 && dir[dset][de].excl);
    bit        expect_err_now;

    if (trace_valid && (o.line == trace_line || r.vic_line == trace_line || r.dvic_line == trace_line)) begin
      $display(
          "TRACE cycle %0d tracker %0d op %0d req %0d core %0d line %h: status %0d hit %0d way %0d dir %0d/%0d created %0d grant %0d snoop %h/%0d vic %0d %h %h dvic %h %h stale %0d cancel %0d ref way %0d entry %0d",
          cycle, t, o.op, o.req, o.core, o.line, r.status, r.llc_hit, r.way, r.dir_valid,
          r.dir_way, r.dir_created, r.grant, r.snp_targets, r.snp_op, r.vic_valid, r.vic_line,
          r.vic_targets, r.dvic_line, r.dvic_targets, r.stale, cancelled, hw, de);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (state_of(c, trace_line) != C_I || pending_of(c, trace_line) != N_NONE)
          $display(
              "TRACE   core %0d state %0d pending %0d",
              c,
              state_of(
                  c, trace_line
              ),
              pending_of(
                  c, trace_line
              )
          );
      end
    end
    check(trk[t].state == T_PIPE, $sformatf("result for tracker %0d that has nothing issued", t));
    check(r.tracker == o.tracker, "result tracker");

    // error report of this pass, and a cancelled pass over the injected error
    expect_err_now = expected_err.valid && !cancelled &&
        (expected_err.tag_row ? expected_err.llc_set == set : expected_err.dir_set == dset);
    if (expected_err.valid && cancelled &&
        (expected_err.tag_row ? expected_err.llc_set == set : expected_err.dir_set == dset)) begin
      err_cancelled = 1'b1;
    end
    if (expect_err_now) begin
      check(
          err.valid && err.kind == expected_err.kind && err.set == expected_err.set &&
                err.way == expected_err.way && err.syndrome == expected_err.syndrome,
          $sformatf(
          "error report %0d kind %0d set %0d way %0d syndrome %h",
          err.valid,
          err.kind,
          err.set,
          err.way,
          err.syndrome
          ));
      expected_err.valid = 1'b0;
      count_err++;
      if (err_cancelled) count_err_replayed++;
    end else begin
      check(!err.valid, $sformatf(
            "unexpected error report kind %0d set %0d way %0d", err.kind, err.set, err.way));
    end

    // cancelled by the line compare
    if (cancelled) begin
      check(r.status == RES_REPLAY, "cancelled operation does not replay");
      check(!rd_seen && !alloc_seen, "cancelled operation read data or took an entry");
      check(event_out == '0, "cancelled operation counted");
      count_cancel++;
      trk[t].state = T_WAIT;
      trk[t].delay = rand_range(1, 12);
      return;
    end

    unique case (o.op)
      TP_READ: begin
        if (hw >= 0) begin
          // hit
          bit        need_entry = de < 0;
          bit        exp_dataless = 0;
          grant_e    exp_grant = GRANT_E;
          snp_op_e   exp_snp = SNP_INVALIDATE;
          core_vec_t exp_targets = '0;
          bit        exp_excl = 1;
          core_vec_t exp_sharers = req;
          bit        exp_dirty = llc[set][hw].dirty;
          if (o.req == REQ_READ_SHARED && !is_lost) begin
            if (others == '0) begin
              exp_grant = GRANT_E;
            end else if (owned) begin
              exp_grant   = GRANT_S;
              exp_snp     = SNP_DOWNGRADE;
              exp_targets = others;
              exp_excl    = 0;
              exp_sharers = others | req;
              exp_dirty   = 1;
            end else begin
              exp_grant   = GRANT_S;
              exp_excl    = 0;
              exp_sharers = others | req;
            end
          end else begin
            exp_targets  = others;
            exp_dataless = o.req == REQ_UPGRADE && de >= 0 && dir[dset][de].sharers[o.core];
            exp_dirty    = exp_dirty || owned;
          end

          if (r.status == RES_REPLAY) begin
            check(need_entry && !free_entry_available(dset, grant_cycle) && !dir_victim_available(
                  dset, grant_cycle), "read hit replayed while an entry was available");
            count_replay++;
            check(!rd_seen && !alloc_seen && event_out == '0, "replay had effects");
            trk[t].state = T_WAIT;
            trk[t].delay = rand_range(1, 20);
          end else if (r.status == RES_DIR_VICTIM) begin
            check(need_entry && !free_entry_available(dset, grant_cycle),
                  "directory victim taken while a free entry was available");
            check_dir_victim(t, r, dset);
          end else begin
            check(r.status == RES_DONE && r.llc_hit && int'(r.way) == hw && r.way_valid, $sformatf(
                  "hit expected at way %0d, status %0d hit %0d way %0d",
                  hw,
                  r.status,
                  r.llc_hit,
                  r.way
                  ));
            check(
                r.grant == exp_grant && r.dataless == exp_dataless &&
                      r.data_read == !exp_dataless && !r.fill && !r.poison_err,
                $sformatf(
                "grant %0d dataless %0d data %0d, expected %0d %0d",
                r.grant,
                r.dataless,
                r.data_read,
                exp_grant,
                exp_dataless
                ));
            check(r.snp_targets == exp_targets && (exp_targets == '0 || r.snp_op == exp_snp),
                  $sformatf(
                  "snoop targets %h op %0d, expected %h %0d",
                  r.snp_targets,
                  r.snp_op,
                  exp_targets,
                  exp_snp
                  ));
            check(!r.vic_valid, "hit with a victim");
            check(event_out.hit && !event_out.miss, "hit not counted");
            check_data_read(!exp_dataless, DEST_TRACKER, t, set, way_t'(hw));
            check(!alloc_seen, "hit allocated a writeback entry");
            if (need_entry) begin
              check(r.dir_created, "new entry not reported");
              check_new_entry(dset, int'(r.dir_way));
            end else begin
              check(int'(r.dir_way) == de && !r.dir_created, "hit entry way");
            end
            if (is_lost) count_lost++;
            void'(snoop_all(r.snp_targets, o.line, r.snp_op, is_lost));
            if (is_lost) lost[o.line] = 1'b0;
            llc[set][hw].priv  = 1;
            llc[set][hw].dirty = exp_dirty;
            dir[dset][r.dir_way].valid   = 1;
            dir[dset][r.dir_way].line    = o.line;
            dir[dset][r.dir_way].excl    = exp_excl;
            dir[dset][r.dir_way].sharers = exp_sharers;
            count_hit++;
            finish_read(t, r);
          end
        end else if (set_quarantined(set)) begin
          check(r.status == RES_DONE && r.poison_err && !r.way_valid && !r.dir_valid,
                "miss in a quarantined set not poisoned");
          check(event_out.miss, "poisoned miss not counted");
          check(!rd_seen && !alloc_seen, "poisoned miss had effects");
          count_poison++;
          count_miss++;
          finish_read(t, r);
        end else begin
          check_miss(t, r, grant_cycle);
        end
      end

      TP_EVICT: begin
        bit holds = de >= 0 && dir[dset][de].sharers[o.core];
        check(r.status == RES_DONE && r.stale == !holds && !r.way_valid && !r.dir_valid, $sformatf(
              "evict stale %0d expected %0d", r.stale, !holds));
        if (holds) begin
          dir[dset][de].sharers &= ~req;
          if (dir[dset][de].sharers == '0) begin
            dir[dset][de].valid = 0;
            dir[dset][de].excl  = 0;
            if (hw >= 0) llc[set][hw].priv = 0;
          end
        end else begin
          count_stale++;
        end
        trk[t].state = T_HOLD;
        trk[t].after = A_FREE;
        trk[t].delay = 1;
      end

      TP_WRITEBACK: begin
        bit owner = de >= 0 && dir[dset][de].excl && dir[dset][de].sharers == req || is_lost;
        bit first_pass = !owner && marked_set && !o.snooped;

        // In a marked set the sender is snooped first. The model's sender answers not held, so
        // the second pass must be the stale case below.
        if (first_pass) begin
          check(r.status == RES_DONE && !r.stale && !r.way_valid && r.snp_targets == req &&
                r.snp_op == SNP_INVALIDATE, "writeback in a marked set without a snoop of its sender");
          void'(snoop(int'(o.core), o.line, SNP_INVALIDATE, 1'b1));
          trk[t].op.snooped = 1'b1;
          trk[t].op.dirty   = 1'b0;
          count_sender_snoops++;
        end else if (owner) begin
          if (de >= 0) dir[dset][de] = '{default: '0};
          if (hw >= 0) begin
            check(r.status == RES_DONE && !r.stale && r.way_valid && int'(r.way) == hw,
                  "writeback from the owner not accepted");
            llc[set][hw].dirty = 1;
            llc[set][hw].priv  = 0;
          end else begin
            check(r.status == RES_DONE && r.stale && !r.way_valid,
                  "writeback to a quarantined line accepted");
          end
          if (is_lost) begin
            lost[o.line] = 1'b0;
            count_lost++;
          end
        end else begin
          check(r.status == RES_DONE && r.stale && !r.way_valid, "stale writeback accepted");
          count_stale++;
          if (de >= 0 && dir[dset][de].sharers[o.core]) begin
            dir[dset][de].sharers &= ~req;
            if (dir[dset][de].sharers == '0) begin
              dir[dset][de] = '{default: '0};
              if (hw >= 0) llc[set][hw].priv = 0;
              count_stale_last++;
            end
          end
        end
        trk[t].loc.llc_valid = r.way_valid;
        trk[t].loc.set       = set;
        trk[t].loc.way       = r.way;
        trk[t].state         = T_HOLD;
        trk[t].after         = first_pass ? A_ISSUE : A_FREE;
        trk[t].delay         = rand_range(1, 4);
      end

      TP_DIR_RELEASE: begin
        check(r.status == RES_DONE, "release not done");
        if (de >= 0) begin
          check(de == int'(o.dir_way), "release names another entry");
          dir[dset][de] = '{default: '0};
        end
        if (hw >= 0) begin
          llc[set][hw].priv  = 0;
          llc[set][hw].dirty = llc[set][hw].dirty || o.dirty;
          check(r.way_valid == o.dirty && (!o.dirty || int'(r.way) == hw),
                "release way for the data write");
        end else begin
          check(!r.way_valid, "release way without a line");
        end
        trk[t].loc.dir_valid = 1'b0;
        trk[t].loc.llc_valid = r.way_valid;
        trk[t].loc.set       = set;
        trk[t].loc.way       = r.way;
        trk[t].state         = T_HOLD;
        trk[t].after         = A_ISSUE;
        trk[t].delay         = rand_range(1, 4);
      end

      TP_UNDO: begin
        check(r.status == RES_DONE, "undo not done");
        if (hw >= 0 && hw == int'(o.way)) begin
          llc[set][hw] = '{default: '0};
        end
        if (de >= 0 && dir[dset][de].sharers[o.core]) begin
          dir[dset][de].sharers &= ~req;
          if (o.dir_created || dir[dset][de].sharers == '0) dir[dset][de] = '{default: '0};
        end
        count_undo++;
        trk[t].loc   = '0;
        trk[t].state = T_HOLD;
        trk[t].after = A_FREE;
        trk[t].delay = 1;
      end

      default: check(0, "unknown operation");
    endcase

    if (o.op != TP_READ) begin
      if (trk[t].notice) begin
        pending[o.core].delete(o.line);
        snooped[o.core].delete(o.line);
        trk[t].notice = 1'b0;
      end
      check(event_out == '0, "notice counted as an access");
      check(!rd_seen && !alloc_seen, "notice read data");
    end
    check_line(o.line);
  endtask

  task automatic check_dir_victim(int t, tp_res_t r, dir_set_t dset);
    int e = int'(r.dvic_way);
    check(dir[dset][e].valid && !dir[dset][e].quar, "directory victim entry is not valid");
    check(!locked_now_dir(dset, e), $sformatf("directory victim entry %0d is locked", e));
    check(r.dvic_line == dir[dset][e].line && r.dvic_targets == dir[dset][e].sharers,
          "directory victim line or targets");
    check(r.dir_valid && r.dir_way == r.dvic_way && !r.way_valid,
          "directory victim entry not handed over");
    check(event_out.dir_victim && !event_out.hit && !event_out.miss, "directory victim count");
    check(!rd_seen && !alloc_seen, "directory victim read data");
    count_dvic++;
    trk[t].loc.dir_valid = 1'b1;
    trk[t].loc.dir_set   = dset;
    trk[t].loc.dir_way   = r.dvic_way;
    trk[t].loc.llc_valid = 1'b0;
    trk[t].sec_valid     = 1'b1;
    trk[t].sec_line      = r.dvic_line;
    trk[t].op.op         = TP_DIR_RELEASE;
    trk[t].op.line       = r.dvic_line;
    trk[t].op.dir_way    = r.dvic_way;
    trk[t].op.dirty      = snoop_all(r.dvic_targets, r.dvic_line, SNP_INVALIDATE, 1'b0);
    trk[t].state         = T_HOLD;
    trk[t].after         = A_ISSUE;
    trk[t].delay         = rand_range(1, 10);
  endtask

  task automatic check_miss(int t, tp_res_t r, int grant_cycle);
    tp_op_t   o = trk[t].op;
    set_t     set = set_of(o.line);
    dir_set_t dset = dset_of(o.line);
    bit       invalid_free = 0;
    bit       any_free = 0;
    int       w;
    ref_way_t v;
    int       ve;

    // a line of a marked set with neither entry nor tag may have unknown holders
    bit        marked_miss = dir_marked(dset);
    core_vec_t exp_snoops = marked_miss ? ALL_CORES & ~(core_vec_t'(1) << o.core) : '0;

    for (int i = 0; i < LLC_WAYS; i++) begin
      if (allowed_way(o.part, i, set) && !possibly_locked_llc(set, i, grant_cycle)) begin
        any_free = 1;
        if (!llc[set][i].valid) invalid_free = 1;
      end
    end

    if (r.status == RES_REPLAY) begin
      check(!any_free || !free_entry_available(dset, grant_cycle) && !dir_victim_available(
            dset, grant_cycle), "miss replayed while a way and an entry were available");
      count_replay++;
      check(!rd_seen && !alloc_seen && event_out == '0, "replay had effects");
      trk[t].state = T_WAIT;
      trk[t].delay = rand_range(1, 20);
      return;
    end

    if (r.status == RES_DIR_VICTIM) begin
      check(!free_entry_available(dset, grant_cycle), "directory victim with a free entry");
      check_dir_victim(t, r, dset);
      return;
    end

    w = int'(r.way);
    v = llc[set][w];
    check(
        r.status == RES_DONE && !r.llc_hit && r.way_valid && r.fill == !marked_miss &&
              r.absent == marked_miss && r.grant == GRANT_E && r.dir_valid && r.dir_created &&
              !r.poison_err && r.snp_targets == exp_snoops &&
              (!marked_miss || r.snp_op == SNP_INVALIDATE),
        "miss result fields");
    check(allowed_way(o.part, w, set), $sformatf("victim way %0d outside the masks", w));
    check(!locked_now_llc(set, w), $sformatf("victim way %0d is locked", w));
    check(!v.valid || !invalid_free, $sformatf(
          "valid way %0d taken while an invalid one was free", w));
    check(event_out.miss && !event_out.hit, "miss not counted");
    count_miss++;

    ve = v.valid ? find_entry(v.line) : -1;
    if (v.valid && v.priv) begin
      core_vec_t exp_targets = ve >= 0 ? dir[dset][ve].sharers : dir_marked(dset) ? ALL_CORES : '0;
      check(
          r.vic_valid && r.vic_line == v.line && r.vic_targets == exp_targets &&
                r.vic_llc_dirty == v.dirty,
          "inclusion victim fields");
      check(event_out.incl_victim, "inclusion victim not counted");
      check(
          alloc_seen && !alloc_last.auto_release && alloc_last.line == v.line &&
                r.vic_wb == alloc_id_last,
          "inclusion victim writeback entry");
      check_data_read(1, DEST_WB, int'(alloc_id_last), set, way_t'(w));
      if (ve >= 0) begin
        check(int'(r.dir_way) == ve, "inclusion victim entry not reused");
      end else begin
        check_new_entry(dset, int'(r.dir_way));
      end
      count_incl++;
      trk[t].sec_valid = 1'b1;
      trk[t].sec_line  = v.line;
      void'(snoop_all(r.vic_targets, v.line, SNP_INVALIDATE, ve < 0));
      if (lost.exists(v.line)) lost[v.line] = 1'b0;
      trk[t].wb_release = int'(alloc_id_last);
      trk[t].wb_release_at = cycle + rand_range(2, 20);
    end else begin
      check(!r.vic_valid && !event_out.incl_victim, "victim without holders reported");
      check(alloc_seen == (v.valid && v.dirty), "dirty victim writeback entry");
      if (alloc_seen) begin
        check(alloc_last.auto_release && alloc_last.line == v.line, "dirty victim entry fields");
        check_data_read(1, DEST_WB, int'(alloc_id_last), set, way_t'(w));
      end else begin
        check_data_read(0, DEST_WB, 0, set, way_t'(w));
      end
      check_new_entry(dset, int'(r.dir_way));
    end
    if (v.valid) begin
      check_line(v.line);
    end

    if (marked_miss) begin
      void'(snoop_all(r.snp_targets, o.line, SNP_INVALIDATE, 1'b1));
      count_marked_miss++;
    end
    llc[set][w] = '{valid: 1, dirty: marked_miss, priv: 1, part: o.part, line: o.line, quar: 0};
    dir[dset][r.dir_way] = '{
        valid: 1,
        line: o.line,
        excl: 1,
        sharers: core_vec_t'(1) << o.core,
        quar: 0
    };
    finish_read(t, r);
  endtask

  // per-cycle model

  int unsigned ops_done;

  task automatic start_request(int t, int core, line_t line, req_op_e req, part_t part, bit notice);
    trk[t]            = idle_tracker();
    trk[t].state      = T_WAIT;
    trk[t].delay      = rand_range(0, 3);
    trk[t].op.op      = req == REQ_EVICT ? TP_EVICT : req == REQ_WRITEBACK ? TP_WRITEBACK : TP_READ;
    trk[t].op.req     = req;
    trk[t].op.line    = line;
    trk[t].op.core    = core_id_t'(core);
    trk[t].op.part    = part;
    trk[t].op.tracker = trk_id_t'(t);
    trk[t].req_line   = line;
    trk[t].notice     = notice;
    trk[t].wb_release = -1;
  endtask

  function automatic int free_tracker();
    int start = rand_range(0, TRACKERS - 1);
    for (int k = 0; k < TRACKERS; k++) begin
      int t = (start + k) % TRACKERS;
      if (trk[t].state == T_FREE) return t;
    end
    return -1;
  endfunction

  task automatic new_requests();
    // notices whose time has come, oldest first
    for (int i = 0; i < notices.size(); i++) begin
      if (notices[i].ready <= int'(cycle) && !line_busy(notices[i].line)) begin
        int t = free_tracker();
        if (t < 0) break;
        start_request(t, notices[i].core, notices[i].line,
                      notices[i].kind == N_EVICT ? REQ_EVICT : REQ_WRITEBACK, notices[i].part, 1);
        notices.delete(i);
        break;
      end
    end

    if (traffic_on && chance(request_percent)) begin
      int      t = free_tracker();
      int      core = rand_range(0, NUM_CORES - 1);
      line_t   line = pool[rand_range(0, pool.size()-1)];
      part_t   part = part_t'(rand_range(0, NUM_PARTS - 1));
      cstate_e st;
      if (t < 0 || line_busy(line) || pending_of(core, line) != N_NONE) return;
      st = state_of(core, line);
      unique case (st)
        C_I: begin
          // a few notices and upgrades stand for requests that lost a race in the ingress
          if (chance(3)) begin
            start_request(t, core, line, REQ_UPGRADE, part, 0);
          end else if (chance(3)) begin
            start_request(t, core, line, chance(50) ? REQ_EVICT : REQ_WRITEBACK, part, 0);
          end else begin
            start_request(t, core, line, chance(60) ? REQ_READ_SHARED : REQ_READ_UNIQUE, part, 0);
          end
        end
        C_S: begin
          if (chance(40)) begin
            start_request(t, core, line, REQ_UPGRADE, part, 0);
          end else begin
            send_notice(core, line, N_EVICT, part);
          end
        end
        C_E: send_notice(core, line, chance(50) ? N_EVICT : N_WRITEBACK, part);
        C_M: send_notice(core, line, N_WRITEBACK, part);
        default: ;
      endcase
    end
  endtask

  task automatic send_notice(int core, line_t line, notice_e kind, part_t part);
    core_state[core][line] = C_I;
    pending[core][line] = kind;
    snooped[core].delete(line);
    notices.push_back('{core: core, line: line, kind: kind, part: part,
                      ready: cycle + rand_range(0, notice_delay_max)});
  endtask

  task automatic free_tracker_now(int t);
    if (trk[t].grant_pending) begin
      int core = int'(trk[t].op.core);
      if (trk[t].grant == GRANT_S) begin
        core_state[core][trk[t].op.line] = C_S;
      end else begin
        core_state[core][trk[t].op.line] = chance(50) ? C_M : C_E;
      end
    end
    if (trk[t].notice) begin
      pending[trk[t].op.core].delete(trk[t].op.line);
      snooped[trk[t].op.core].delete(trk[t].op.line);
    end
    if (trk[t].wb_release >= 0) begin
      wb_busy[trk[t].wb_release] = 1'b0;
    end
    check_line(trk[t].op.line);
    trk[t] = idle_tracker();
    ops_done++;
  endtask

  task automatic step_trackers();
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk[t].wb_release >= 0 && trk[t].wb_release_at <= int'(cycle) &&
          trk[t].state != T_FREE) begin
        wb_busy[trk[t].wb_release] = 1'b0;
        trk[t].wb_release = -1;
      end
      unique case (trk[t].state)
        T_WAIT: begin
          if (trk[t].delay > 0) trk[t].delay--;
        end
        T_HOLD: begin
          if (trk[t].delay > 0) begin
            trk[t].delay--;
          end else if (trk[t].after == A_FREE) begin
            free_tracker_now(t);
          end else if (trk[t].undo) begin
            trk[t].op.op          = TP_UNDO;
            trk[t].op.way         = trk[t].loc.way;
            trk[t].op.way_valid   = 1'b1;
            trk[t].op.dir_way     = trk[t].loc.dir_way;
            trk[t].op.dir_created = 1'b1;
            trk[t].undo           = 1'b0;
            trk[t].state          = T_WAIT;
          end else if (trk[t].op.op == TP_DIR_RELEASE && trk[t].loc.dir_valid) begin
            trk[t].state = T_WAIT;
          end else if (trk[t].op.op == TP_WRITEBACK) begin
            trk[t].state = T_WAIT;
          end else begin
            // release done and data written, replay the read
            trk[t].loc       = '0;
            trk[t].sec_valid = 1'b0;
            trk[t].op.op     = TP_READ;
            trk[t].op.line   = trk[t].req_line;
            trk[t].op.dirty  = 1'b0;
            trk[t].state     = T_WAIT;
          end
        end
        default: ;
      endcase
    end
  endtask

  // main loop
  int grant_idx;
  int grant_hist  [       8];
  int issue_cycle [TRACKERS];
  bit cancel_prev;
  bit quiesce_req;

  // one cycle of the models, sampled in the middle of the cycle
  task automatic step_cycle();
    cycle++;

    // issue
    grant_idx = -1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (op_grant[t]) grant_idx = t;
    end
    check($onehot0(op_grant), "grant not one-hot");
    check(grant_idx == expected_grant(), $sformatf(
          "granted %0d, oldest eligible is %0d", grant_idx, expected_grant()));
    for (int k = 5; k >= 2; k--) issued[k] = issued[k-1];
    issued[1].valid = grant_idx >= 0;
    issued[1].dset  = grant_idx >= 0 ? dset_of(op[grant_idx].line) : '0;
    issued[1].read  = grant_idx >= 0 && sol_tagpipe_pkg::reads_data(op[grant_idx], cfg.incl);
    for (int k = 7; k >= 1; k--) grant_hist[k] = grant_hist[k-1];
    grant_hist[0] = grant_idx;
    if (grant_idx >= 0 && (issued[3].valid && issued[3].dset == issued[1].dset ||
                           issued[4].valid && issued[4].dset == issued[1].dset)) begin
      count_forward++;
    end
    if (grant_idx >= 0) begin
      check(trk[grant_idx].state == T_WAIT && trk[grant_idx].delay == 0,
            "grant to a tracker that is not waiting");
      trk[grant_idx].state   = T_PIPE;
      issue_cycle[grant_idx] = cycle;
    end

    // Victims in the check stage, cancelled or not. The reference already holds every
    // older result on the row, and every record now present was sampled or claimed.
    if (cam_valid && cam_line_valid[0]) begin
      automatic int w = find_way(cam_line[0]);
      check(w >= 0, $sformatf("victim line %h is not in its set", cam_line[0]));
      if (w >= 0) begin
        check(!locked_now_llc(set_of(cam_line[0]), w), $sformatf(
              "victim way %0d of set %0d is locked", w, set_of(cam_line[0])));
      end
    end
    if (cam_valid && cam_line_valid[1]) begin
      automatic int e = find_entry(cam_line[1]);
      check(e >= 0, $sformatf("directory victim line %h has no entry", cam_line[1]));
      if (e >= 0) begin
        check(!locked_now_dir(dset_of(cam_line[1]), e), $sformatf(
              "directory victim entry %0d of set %0d is locked", e, dset_of(cam_line[1])));
      end
    end

    // data array read queue, one read started every two cycles at most and often fewer
    if (data_rd_valid) begin
      data_queued++;
      check(data_queued <= DATA_QUEUE, $sformatf("data read queue over %0d", DATA_QUEUE));
    end
    if (data_queued > 0 && int'(cycle) - data_started_at >= 2 && chance(data_drain_percent)) begin
      data_queued--;
      data_started_at = cycle;
    end

    // result of the operation granted six cycles ago
    if (res_valid) begin
      automatic int t = int'(res.tracker);
      check(t == grant_hist[6], $sformatf(
            "result for tracker %0d, granted was %0d", t, grant_hist[6]));
      process_result(res, issue_cycle[t], cancel_prev);
    end else begin
      check(grant_hist[6] < 0, "no result six cycles after a grant");
      check(event_out == '0 && !err.valid, "event or error without a result");
    end

    // check stage, seen again with the result of the next cycle
    rd_seen       = data_rd_valid;
    rd_last       = data_rd;
    alloc_seen    = wb_alloc_valid;
    alloc_last    = wb_alloc;
    alloc_id_last = wb_alloc_id;
    cancel_prev   = cam_valid && cam_hit;
    check(cam_valid == (grant_hist[5] >= 0 && cam_valid), "line compare without an operation");
    if (wb_alloc_valid) begin
      check(!wb_busy[wb_alloc_id], "writeback entry allocated twice");
      check(wb_free != '0, "writeback entry allocated while none is free");
      wb_busy[wb_alloc_id] = 1'b1;
      wb_auto_at[wb_alloc_id] = wb_alloc.auto_release ? int'(cycle) + rand_range(3, 40) : -1;
    end
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (wb_busy[i] && wb_auto_at[i] >= 0 && wb_auto_at[i] <= int'(cycle)) wb_busy[i] = 1'b0;
    end

    // records applied in this cycle
    for (int t = 0; t < TRACKERS; t++) begin
      if (loc[t].llc_valid) llc_locked_at[loc[t].set][loc[t].way] = cycle;
      if (loc[t].dir_valid) dir_locked_at[loc[t].dir_set][loc[t].dir_way] = cycle;
    end

    step_trackers();
    new_requests();

    // inputs of the next cycle
    for (int t = 0; t < TRACKERS; t++) begin
      op_valid_next[t] = trk[t].state == T_WAIT && trk[t].delay == 0;
      if (op_valid_next[t] && !op_valid[t]) trk[t].rise = cycle + 1;
      op_next[t]  = trk[t].op;
      loc_next[t] = trk[t].state == T_FREE ? '0 : trk[t].loc;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (wait_left[b] > 0) begin
        wait_left[b]--;
      end else if (chance(1)) begin
        wait_left[b] = rand_range(1, 8);
      end
      wait_next[b] = wait_left[b] > 0;
    end
    quiesce_next = quiesce_req;
  endtask

  always @(negedge clk) begin
    if (rst_n && init_done) step_cycle();
  end

  // a reset discards every line, so the models start over
  task automatic reset_models();
    for (int t = 0; t < TRACKERS; t++) trk[t] = idle_tracker();
    notices.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_state[c].delete();
      pending[c].delete();
      snooped[c].delete();
    end
    lost.delete();
    for (int s = 0; s < LLC_SETS; s++) begin
      for (int w = 0; w < LLC_WAYS; w++) begin
        llc[s][w] = '{default: '0};
        llc_locked_at[s][w] = -1000;
      end
    end
    for (int d = 0; d < DIR_SETS; d++) begin
      marked[d] = 1'b0;
      for (int e = 0; e < DIR_WAYS; e++) begin
        dir[d][e] = '{default: '0};
        dir_locked_at[d][e] = -1000;
      end
    end
    for (int i = 0; i < WB_ENTRIES; i++) wb_busy[i] = 1'b0;
    for (int k = 0; k < 8; k++) grant_hist[k] = -1;
    for (int k = 1; k <= 5; k++) issued[k] = '{default: '0};
    for (int b = 0; b < BANKS; b++) wait_left[b] = 0;
    data_queued     = 0;
    data_started_at = -10;
    op_valid_next      = '0;
    loc_next           = '0;
    wait_next          = '0;
    quiesce_req        = 1'b0;
    quiesce_next       = 1'b0;
    cancel_prev        = 1'b0;
    expected_err.valid = 1'b0;
  endtask

  task automatic wait_init();
    int init_cycles = 0;
    @(negedge clk);
    while (!init_done) begin
      init_cycles++;
      check(!idle && op_grant == '0, "idle or granting during initialization");
      @(negedge clk);
    end
    check(init_cycles == TAG_ROWS, $sformatf("initialization took %0d cycles", init_cycles));
    check(idle, "not idle after initialization");
    check_arrays();
  endtask

  // configuration and error injection
  function automatic cfg_t random_cfg(bit restricted);
    cfg_t c = '0;
    c.incl = POLICY_CLASSIC;
    c.repl = chance(50) ? REPL_SRRIP : REPL_PLRU;
    if (restricted) begin
      c.retired = '0;
      for (int i = 0; i < rand_range(0, 2); i++) c.retired[rand_range(0, LLC_WAYS-1)] = 1'b1;
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (restricted && chance(50)) begin
        c.part_mask[p] = way_vec_t'($urandom) | (way_vec_t'(1) << rand_range(0, LLC_WAYS - 1));
        if ((c.part_mask[p] & ~c.retired) == '0) c.part_mask[p] = ~c.retired;
      end else begin
        c.part_mask[p] = '1;
      end
    end
    return c;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic quiesce_and(input bit do_cfg, input bit restricted);
    quiesce_req = 1'b1;
    wait_cycles(2);
    while (!idle) wait_cycles(1);
    if (do_cfg) cfg_next = random_cfg(restricted);
    wait_cycles(1);
  endtask

  task automatic resume();
    quiesce_req = 1'b0;
    wait_cycles(1);
  endtask

  task automatic run_traffic(int n, bit restricted);
    traffic_on = 1'b1;
    for (int i = 0; i < n; i += 500) begin
      wait_cycles(500);
      quiesce_and(1, restricted);
      resume();
    end
    traffic_on = 1'b0;
  endtask

  task automatic drain();
    int guard = 0;
    traffic_on = 1'b0;
    forever begin
      bit busy = notices.size() != 0;
      for (int t = 0; t < TRACKERS; t++) busy |= trk[t].state != T_FREE;
      if (!busy && idle) break;
      wait_cycles(1);
      guard++;
      if (guard > 20000) begin
        check(0, "traffic does not drain");
        break;
      end
    end
  endtask

  task automatic wait_tracker(int t);
    int guard = 0;
    while (trk[t].state != T_FREE && guard < 5000) begin
      wait_cycles(1);
      guard++;
    end
    check(trk[t].state == T_FREE, $sformatf("tracker %0d does not finish", t));
  endtask

  task automatic wait_notices();
    int guard = 0;
    while (guard < 5000) begin
      bit busy = 1'b0;
      foreach (notices[i]) busy |= notices[i].ready <= int'(cycle);
      for (int t = 0; t < TRACKERS; t++) busy |= trk[t].state != T_FREE;
      if (!busy) break;
      wait_cycles(1);
      guard++;
    end
  endtask

  // stale writeback from the only listed core
  task automatic stale_writeback_last_sharer(int rounds);
    int unsigned count_at_start = count_stale_last;
    for (int i = 0; i < rounds; i++) begin
      int         owner = rand_range(0, NUM_CORES - 1);
      int         reader = (owner + rand_range(1, NUM_CORES - 1)) % NUM_CORES;
      line_t      line = line_t'({5000 + i, 4'(ACTIVE[i%ACTIVE_SETS])});
      int         t;
      int         entry;
      ref_entry_t listed;

      // the owner takes the line, an undone fill is retried
      for (int tries = 0; tries < 8 && state_of(owner, line) == C_I; tries++) begin
        t = free_tracker();
        start_request(t, owner, line, REQ_READ_UNIQUE, '0, 0);
        wait_tracker(t);
      end
      check(state_of(owner, line) inside {C_E, C_M}, "owner did not get the line");

      // Its WriteBack is held back while a reader's snoop takes the data and the reader
      // evicts, so only the owner is still listed when the WriteBack is looked up.
      send_notice(owner, line, N_WRITEBACK, '0);
      notices[notices.size()-1].ready = int'(cycle) + 100000;
      t = free_tracker();
      start_request(t, reader, line, REQ_READ_SHARED, '0, 0);
      wait_tracker(t);
      check(state_of(reader, line) == C_S, "reader not granted S");
      send_notice(reader, line, N_EVICT, '0);
      notices[notices.size()-1].ready = int'(cycle);
      wait_notices();
      entry = find_entry(line);
      if (entry >= 0) listed = dir[dset_of(line)][entry];
      check(entry >= 0 && listed.sharers == core_vec_t'(1) << owner && !listed.excl,
            "entry does not list the owner alone as sharer");
      foreach (notices[k]) begin
        if (notices[k].core == owner && notices[k].line == line) notices[k].ready = int'(cycle);
      end
      drain();
      check(find_entry(line) < 0, "entry left after the stale writeback");
    end
    wait_cycles(10);
    check_arrays();
    check(count_stale_last - count_at_start == rounds, $sformatf(
          "%0d of %0d stale writebacks removed the last sharer",
          count_stale_last - count_at_start,
          rounds
          ));
  endtask

  // row access through the wrapper backdoor
  function automatic logic [TAG_ROW_W-1:0] tag_row_read(set_t set);
    int unsigned row = int'(set) >> BANK_W;
    unique case (set[BANK_W-1:0])
      2'd0: return dut.gen_bank[0].u_tag_ram.backdoor_read(row);
      2'd1: return dut.gen_bank[1].u_tag_ram.backdoor_read(row);
      2'd2: return dut.gen_bank[2].u_tag_ram.backdoor_read(row);
      default: return dut.gen_bank[3].u_tag_ram.backdoor_read(row);
    endcase
  endfunction

  task automatic tag_row_write(set_t set, logic [TAG_ROW_W-1:0] value);
    int unsigned row = int'(set) >> BANK_W;
    unique case (set[BANK_W-1:0])
      2'd0: dut.gen_bank[0].u_tag_ram.backdoor_write(row, value);
      2'd1: dut.gen_bank[1].u_tag_ram.backdoor_write(row, value);
      2'd2: dut.gen_bank[2].u_tag_ram.backdoor_write(row, value);
      default: dut.gen_bank[3].u_tag_ram.backdoor_write(row, value);
    endcase
  endtask

  function automatic logic [DIR_ROW_W-1:0] dir_row_read(dir_set_t dset);
    int unsigned row = int'(dset) >> BANK_W;
    unique case (dset[BANK_W-1:0])
      2'd0: return dut.u_dir.gen_bank[0].u_dir_ram.backdoor_read(row);
      2'd1: return dut.u_dir.gen_bank[1].u_dir_ram.backdoor_read(row);
      2'd2: return dut.u_dir.gen_bank[2].u_dir_ram.backdoor_read(row);
      default: return dut.u_dir.gen_bank[3].u_dir_ram.backdoor_read(row);
    endcase
  endfunction

  task automatic dir_row_write(dir_set_t dset, logic [DIR_ROW_W-1:0] value);
    int unsigned row = int'(dset) >> BANK_W;
    unique case (dset[BANK_W-1:0])
      2'd0: dut.u_dir.gen_bank[0].u_dir_ram.backdoor_write(row, value);
      2'd1: dut.u_dir.gen_bank[1].u_dir_ram.backdoor_write(row, value);
      2'd2: dut.u_dir.gen_bank[2].u_dir_ram.backdoor_write(row, value);
      default: dut.u_dir.gen_bank[3].u_dir_ram.backdoor_write(row, value);
    endcase
  endtask

  // check bits computed from the code's own column table
  localparam sol_secded_pkg::columns_t TAG_COLUMNS = sol_secded_pkg::hsiao_columns(
      TAG_ENTRY_W, TAG_ECC_W
  );
  localparam sol_secded_pkg::columns_t DIR_COLUMNS = sol_secded_pkg::hsiao_columns(
      DIR_ENTRY_W, DIR_ECC_W
  );
  localparam sol_secded_pkg::column_t TAG_MARK = sol_secded_pkg::mark_syndrome(
      TAG_COLUMNS, TAG_ENTRY_W, TAG_ECC_W
  );
  localparam sol_secded_pkg::column_t DIR_MARK = sol_secded_pkg::mark_syndrome(
      DIR_COLUMNS, DIR_ENTRY_W, DIR_ECC_W
  );

  function automatic logic [SYNDROME_W-1:0] syndrome_of(logic [DIR_CODE_W-1:0] code, bit is_tag);
    int unsigned entry_w = is_tag ? TAG_ENTRY_W : DIR_ENTRY_W;
    int unsigned ecc_w = is_tag ? TAG_ECC_W : DIR_ECC_W;
    logic [SYNDROME_W-1:0] parity = '0;
    for (int b = 0; b < int'(entry_w); b++) begin
      if (code[b]) parity ^= SYNDROME_W'(is_tag ? TAG_COLUMNS[b] : DIR_COLUMNS[b]);
    end
    for (int k = 0; k < int'(ecc_w); k++) begin
      if (code[entry_w+k]) parity[k] = !parity[k];
    end
    return parity;
  endfunction

  function automatic logic [SYNDROME_W-1:0] column_of(int bit_index, bit is_tag);
    int unsigned entry_w = is_tag ? TAG_ENTRY_W : DIR_ENTRY_W;
    if (bit_index < int'(entry_w)) begin
      return SYNDROME_W'(is_tag ? TAG_COLUMNS[bit_index] : DIR_COLUMNS[bit_index]);
    end
    return SYNDROME_W'(1) << (bit_index - int'(entry_w));
  endfunction

  // one error at a time, injected while the pipeline is empty
  task automatic inject(bit is_tag, bit double_error, bit held_only = 1'b0);
    int                        index = rand_range(0, ACTIVE_SETS - 1);
    set_t                      set = set_t'(ACTIVE[index]);
    dir_set_t                  dset = dset_of(line_t'(set));
    int                        way;
    int                        first;
    int                        second;
    int                        width = is_tag ? TAG_CODE_W : DIR_CODE_W;
    int                        entry_w = is_tag ? TAG_ENTRY_W : DIR_ENTRY_W;
    logic     [SYNDROME_W-1:0] syndrome;
    quiesce_and(0, 0);

    // pick a valid entry that no tracker holds
    way = -1;
    for (int tries = 0; tries < 64 && way < 0; tries++) begin
      int candidate = rand_range(0, 15);
      if (is_tag) begin
        if (llc[set][candidate].valid && !llc[set][candidate].quar && !line_busy(
                llc[set][candidate].line
            ) && !locked_now_llc(
                set, candidate
            ) && (!held_only || (llc[set][candidate].priv && find_entry(llc[set][candidate].line) >= 0))) begin
          way = candidate;
        end
      end else begin
        if (dir[dset][candidate].valid && !dir[dset][candidate].quar && !line_busy(
                dir[dset][candidate].line
            ) && !locked_now_dir(
                dset, candidate
            )) begin
          way = candidate;
        end
      end
    end
    if (way < 0) begin
      resume();
      return;
    end

    if (double_error) begin
      do begin
        first  = rand_range(0, entry_w - 1);
        second = rand_range(0, entry_w - 1);
      end while (first == second);
      syndrome = column_of(first, is_tag) ^ column_of(second, is_tag);
    end else begin
      first    = rand_range(0, width - 1);
      second   = -1;
      syndrome = column_of(first, is_tag);
    end

    if (is_tag) begin
      logic [TAG_ROW_W-1:0] row = tag_row_read(set);
      row[way*TAG_CODE_W+first] = !row[way*TAG_CODE_W+first];
      if (second >= 0) row[way*TAG_CODE_W+second] = !row[way*TAG_CODE_W+second];
      tag_row_write(set, row);
      if (double_error) begin
        llc[set][way].quar = 1'b1;
      end
    end else begin
      logic [DIR_ROW_W-1:0] row = dir_row_read(dset);
      row[way*DIR_CODE_W+first] = !row[way*DIR_CODE_W+first];
      if (second >= 0) row[way*DIR_CODE_W+second] = !row[way*DIR_CODE_W+second];
      dir_row_write(dset, row);
      if (double_error) begin
        dir[dset][way].quar = 1'b1;
        marked[dset] = 1'b1;
        lost[dir[dset][way].line] = 1'b1;
      end
    end

    count_injected++;
    err_cancelled = 1'b0;
    expected_err.valid = 1'b1;
    expected_err.kind     = is_tag ? (double_error ? ERR_TAG_UE : ERR_TAG_CE) :
                                     (double_error ? ERR_DIR_UE : ERR_DIR_CE);
    expected_err.set = is_tag ? set : set_t'(dset);
    expected_err.way = way_t'(way);
    expected_err.syndrome = syndrome;
    expected_err.tag_row = is_tag;
    expected_err.llc_set = set;
    expected_err.dir_set = dset;
    resume();

    // the next pass on the row reports it
    traffic_on = 1'b1;
    for (int guard = 0; guard < 4000 && expected_err.valid; guard++) wait_cycles(1);
    check(!expected_err.valid, "injected error never reported");
    expected_err.valid = 1'b0;
  endtask

  // every row against the reference
  // Scan one row as a walker job does, from index 0 and then past each found index, and compare
  // the found lines with the models. The models hold no absent entry.
  task automatic scan_row(bit directory, set_t set);
    dir_set_t dset = dir_set_t'(set);
    line_t expected[int];
    line_t found[int];
    int index = 0;
    bit flagged = directory ? dir_quarantined(dset) || (cfg.incl == POLICY_NON_INCLUSIVE && dir_marked(dset)) :
        set_quarantined(set);
    for (int k = 0; k < 16; k++) begin
      if (directory && dir[dset][k].valid && !dir[dset][k].quar) begin
        expected[k] = dir[dset][k].line;
      end
      if (!directory && llc[set][k].valid && !llc[set][k].quar &&
          (!llc[set][k].priv || dir_marked(dset))) begin
        expected[k] = llc[set][k].line;
      end
    end
    forever begin
      walk_once(directory ? WALK_DIR : WALK_TAGS, set, index, directory ? line_t'(dset) : '0, index);
      check(walk_res_valid && res.status == RES_DONE && !res.absent, "scan result");
      check(res.poison_err == flagged, $sformatf("scan of row %0d flag %0d", set, res.poison_err));
      if (!res.llc_hit) break;
      index = directory ? int'(res.dir_way) : int'(res.way);
      check(!found.exists(index), $sformatf("scan of row %0d returned index %0d again", set, index));
      found[index] = res.vic_line;
      if (index == 15) break;
      index++;
      wait_cycles(1);
    end
    check(found.size() == expected.size(), $sformatf("scan of %s row %0d found %0d of %0d",
                                                     directory ? "directory" : "tag", set,
                                                     found.size(), expected.size()));
    foreach (found[k]) begin
      check(expected.exists(k) && expected[k] == found[k],
            $sformatf("scan of row %0d index %0d line %h", set, k, found[k]));
    end
    count_scanned += found.size();
    count_flagged += flagged;
    wait_cycles(1);
  endtask

  task automatic walk_once(walk_mode_e mode, set_t set, int way, line_t line, int dir_way = 0);
    int guard = 0;
    walk_op         = '0;
    walk_op.op      = TP_WALK;
    walk_op.walk    = mode;
    walk_op.set     = set;
    walk_op.way     = way_t'(way);
    walk_op.dir_way = dir_way_t'(dir_way);
    walk_op.line    = line;
    walk_valid      = 1'b1;
    #1;
    while (!walk_grant) begin
      wait_cycles(1);
      #1;
    end
    @(posedge clk);
    #1;
    walk_valid = 1'b0;
    while (!walk_res_valid && guard < 20) begin
      wait_cycles(1);
      guard++;
    end
    check(walk_res_valid, "walker result");
  endtask

  // Entries of a set at home that match no tag. The classic policy has no pointers, so every
  // valid tag of the set is at home.
  function automatic void orphans_of(set_t set, output line_t orphans[int]);
    dir_set_t dset = dset_of(line_t'(set));
    orphans.delete();
    for (int e = 0; e < DIR_WAYS; e++) begin
      if (dir[dset][e].valid && !dir[dset][e].quar && set_of(dir[dset][e].line) == set &&
          find_way(dir[dset][e].line) < 0) begin
        orphans[e] = dir[dset][e].line;
      end
    end
  endfunction

  // The pointer read of a quarantined way on its home row returns an entry of the set without a
  // tag, the read for the other set of the row returns only that set's entries, and the release
  // is refused while such an entry is left.
  task automatic release_row(set_t set);
    dir_set_t dset = dset_of(line_t'(set));
    set_t     other = set ^ set_t'(DIR_SETS);
    int       way = -1;
    line_t    orphans[int];
    line_t    other_orphans[int];
    for (int w = LLC_WAYS - 1; w >= 0; w--) begin
      if (llc[set][w].quar) way = w;
    end
    if (way < 0) return;
    orphans_of(set, orphans);
    orphans_of(other, other_orphans);

    walk_once(WALK_POINTER, set, way, line_t'(dset));
    check(res.status == RES_DONE && res.llc_hit == (orphans.size() != 0),
          $sformatf("pointer read of set %0d: hit %0d with %0d entries without a tag", set,
                    res.llc_hit, orphans.size()));
    if (res.llc_hit) begin
      check(res.absent && orphans.exists(int'(res.dir_way)) && orphans[int'(res.dir_way)] == res.vic_line,
            $sformatf("pointer read of set %0d returned entry %0d line %h", set, res.dir_way,
                      res.vic_line));
    end
    count_orphans += orphans.size();
    wait_cycles(1);

    walk_once(WALK_POINTER, other, way, line_t'(dset));
    check(res.status == RES_DONE && res.llc_hit == (other_orphans.size() != 0),
          $sformatf("pointer read of set %0d from the row of set %0d: hit %0d", other, set, res.llc_hit));
    if (res.llc_hit) begin
      check(other_orphans.exists(int'(res.dir_way)),
            $sformatf("pointer read of set %0d returned entry %0d of the other set", other, res.dir_way));
    end
    wait_cycles(1);

    walk_once(WALK_RELEASE, set, way, '0);
    check(res.status == RES_DONE && res.poison_err == (orphans.size() != 0),
          $sformatf("release of set %0d way %0d: refused %0d with %0d entries without a tag", set,
                    way, res.poison_err, orphans.size()));
    if (orphans.size() == 0) begin
      llc[set][way] = '{default: '0};
      count_released++;
    end else begin
      count_refused++;
    end
    wait_cycles(1);
  endtask

  task automatic check_arrays();
    for (int s = 0; s < LLC_SETS; s++) begin
      logic [TAG_ROW_W-1:0] row = tag_row_read(set_t'(s));
      for (int w = 0; w < LLC_WAYS; w++) begin
        logic [DIR_CODE_W-1:0] code = DIR_CODE_W'(row[w*TAG_CODE_W+:TAG_CODE_W]);
        tag_entry_t entry = code[TAG_ENTRY_W-1:0];
        logic [SYNDROME_W-1:0] syndrome = syndrome_of(code, 1'b1);
        if (llc[s][w].quar) begin
          check(syndrome == SYNDROME_W'(TAG_MARK), $sformatf("tag %0d/%0d not quarantined", s, w));
        end else begin
          check(syndrome == '0, $sformatf("tag %0d/%0d check bits", s, w));
          check(entry.valid == llc[s][w].valid, $sformatf("tag %0d/%0d valid", s, w));
          if (llc[s][w].valid) begin
            check(entry.tag == line_llc_tag(llc[s][w].line
                  ) && entry.dirty == llc[s][w].dirty && entry.priv == llc[s][w].priv &&
                      entry.part == llc[s][w].part && !entry.relocated,
                  $sformatf("tag %0d/%0d contents", s, w));
          end
        end
      end
    end
    for (int d = 0; d < DIR_SETS; d++) begin
      logic [DIR_ROW_W-1:0] row = dir_row_read(dir_set_t'(d));
      for (int e = 0; e < DIR_WAYS; e++) begin
        logic [DIR_CODE_W-1:0] code = row[e*DIR_CODE_W+:DIR_CODE_W];
        dir_entry_t entry = code[DIR_ENTRY_W-1:0];
        logic [SYNDROME_W-1:0] syndrome = syndrome_of(code, 1'b0);
        if (dir[d][e].quar) begin
          check(syndrome == SYNDROME_W'(DIR_MARK), $sformatf("entry %0d/%0d not quarantined", d, e
                ));
        end else begin
          check(syndrome == '0, $sformatf("entry %0d/%0d check bits", d, e));
          check(entry.valid == dir[d][e].valid, $sformatf("entry %0d/%0d valid", d, e));
          if (dir[d][e].valid) begin
            check(entry.tag == line_dir_tag(dir[d][e].line
                  ) && entry.state == (dir[d][e].excl ? DIR_EXCLUSIVE : DIR_SHARED) &&
                      entry.sharers == dir[d][e].sharers && !entry.llc_absent && !entry.ptr_valid,
                  $sformatf("entry %0d/%0d contents", d, e));
          end else begin
            check(entry == '0, $sformatf("free entry %0d/%0d not cleared", d, e));
          end
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_valid = $value$plusargs("trace=%h", trace_line);
    void'($urandom(seed));
    rst_n            = 1'b0;
    quiesce          = 1'b0;
    quiesce_req      = 1'b0;
    quiesce_next     = 1'b0;
    op_valid         = '0;
    op_valid_next    = '0;
    op               = '0;
    op_next          = '0;
    loc              = '0;
    loc_next         = '0;
    data_wr_wait     = '0;
    wait_next        = '0;
    cfg              = random_cfg(0);
    cfg.repl         = REPL_SRRIP;
    cfg_next         = cfg;
    wb_free          = (WB_W + 1)'(WB_ENTRIES);
    wb_alloc_id      = '0;
    traffic_on       = 1'b0;
    request_percent  = 60;
    notice_delay_max = 40;
    data_drain_percent = 60;
    spurious_percent = 3;
    cancel_prev      = 1'b0;
    walk_valid       = 1'b0;
    walk_op          = '0;
    count_scanned    = 0;
    count_flagged    = 0;
    count_orphans    = 0;
    count_released   = 0;
    count_refused    = 0;
    for (int k = 0; k < 8; k++) grant_hist[k] = -1;
    for (int t = 0; t < TRACKERS; t++) trk[t] = idle_tracker();
    for (int b = 0; b < BANKS; b++) wait_left[b] = 0;
    data_queued     = 0;
    data_started_at = -10;
    for (int s = 0; s < LLC_SETS; s++) begin
      for (int w = 0; w < LLC_WAYS; w++) llc_locked_at[s][w] = -1000;
    end
    for (int d = 0; d < DIR_SETS; d++) begin
      for (int e = 0; e < DIR_WAYS; e++) dir_locked_at[d][e] = -1000;
    end
    for (int i = 0; i < ACTIVE_SETS; i++) begin
      for (int k = 0; k < LINES_PER_SET; k++) begin
        pool.push_back(line_t'({(k + 1) * 37 + i * 1000, 4'(ACTIVE[i])}));
      end
    end

    // reset and initialization
    reset_models();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    wait_init();

    // random traffic, masks and policies changing at quiesce points
    run_traffic(15000, 0);
    run_traffic(15000, 1);
    spurious_percent = 0;
    notice_delay_max = 5;
    run_traffic(10000, 1);
    spurious_percent = 3;
    notice_delay_max = 40;
    drain();
    stale_writeback_last_sharer(12);

    // one way per partition, so misses find every candidate locked and replay
    quiesce_and(0, 0);
    cfg_next = random_cfg(0);
    for (int p = 0; p < NUM_PARTS; p++) cfg_next.part_mask[p] = way_vec_t'(1) << (p % 2);
    wait_cycles(1);
    resume();
    request_percent = 100;
    run_traffic(2000, 0);
    request_percent = 60;

    // correctable errors, then uncorrectable ones
    for (int i = 0; i < 12; i++) begin
      inject(i % 2 == 0, 1'b0);
      run_traffic(500, 0);
    end
    for (int i = 0; i < 4; i++) begin
      inject(1'b0, 1'b1);
      run_traffic(1500, 0);
    end

    // Errors under frequent cancels. A cancelled pass over the error must report nothing and
    // write nothing, and the replay or a later operation on the row reports it once.
    spurious_percent = 50;
    for (int i = 0; i < 8; i++) begin
      inject(i % 2 == 0, 1'b0);
      run_traffic(300, 0);
    end
    spurious_percent = 3;
    for (int i = 0; i < 2; i++) begin
      inject(1'b1, 1'b1);
      run_traffic(1500, 0);
    end

    // held lines lose their tags, which the next pass on each row finds
    for (int i = 0; i < 4; i++) begin
      inject(1'b1, 1'b1, 1'b1);
    end

    drain();
    wait_cycles(10);
    check_arrays();
    foreach (pool[i]) check_line(pool[i]);
    check(
        count_hit > 100 && count_miss > 100 && count_incl > 10 && count_dvic > 10 &&
              count_replay > 0 && count_cancel > 10 && count_stale > 10 && count_undo > 0 &&
              count_forward > 100,
        "traffic did not reach every case");
    for (int i = 0; i < ACTIVE_SETS; i++) begin
      scan_row(1'b1, set_t'(ACTIVE[i]));
      scan_row(1'b0, set_t'(ACTIVE[i]));
    end
    check(count_scanned > 20, $sformatf("scans found %0d lines", count_scanned));
    for (int i = 0; i < ACTIVE_SETS; i++) begin
      release_row(set_t'(ACTIVE[i]));
    end
    check_arrays();
    check(count_orphans > 0 && count_released > 0 && count_refused > 0,
          $sformatf("releases: %0d entries without a tag, %0d released, %0d refused", count_orphans,
                    count_released, count_refused));
    any_marked = 1'b0;
    for (int d = 0; d < DIR_SETS; d++) any_marked |= dir_marked(dir_set_t'(d));
    check(slice_marked == any_marked, $sformatf("marked report %0d", slice_marked));
    check(count_err_replayed > 0, "no error was reported after a cancelled pass over it");
    check(count_lost > 0 && count_poison > 0 && count_injected >= 14 && count_err == count_injected,
          $sformatf(
          "error cases: lost %0d poison %0d injected %0d reported %0d",
          count_lost,
          count_poison,
          count_injected,
          count_err
          ));

    // reset in mid-traffic, then traffic from the first cycle after initialization
    traffic_on = 1'b1;
    wait_cycles(rand_range(200, 400));
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    reset_models();
    repeat (3) @(posedge clk);
    check(!init_done && !res_valid && op_grant == '0, "outputs active in reset");
    #1;
    rst_n = 1'b1;
    wait_init();
    run_traffic(5000, 1);
    drain();
    wait_cycles(10);
    check_arrays();
    foreach (pool[i]) check_line(pool[i]);
    $display("ops %0d hits %0d misses %0d inclusion victims %0d directory victims %0d", ops_done,
             count_hit, count_miss, count_incl, count_dvic);
    $display("sender snoops of WriteBacks in marked sets %0d", count_sender_snoops);
    $display("replays %0d cancels %0d stale %0d (last sharer %0d) undo %0d poisoned %0d",
             count_replay, count_cancel, count_stale, count_stale_last, count_undo, count_poison);
    $display("lost entries %0d, misses in marked sets %0d", count_lost, count_marked_miss);
    $display("scanned lines %0d flagged rows %0d", count_scanned, count_flagged);
    $display("entries without a tag %0d, quarantined ways released %0d, refused %0d", count_orphans,
             count_released, count_refused);
    $display("forwarded rows %0d errors reported %0d, after a cancelled pass %0d", count_forward,
             count_err, count_err_replayed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule

// the models index with int and hand whole records to helpers that read a few fields of them
/* verilator lint_off UNUSEDSIGNAL */
module tb_reloc;

  import sol_pkg::*;

  localparam int unsigned GROUP_SETS = (LLC_SETS < RELOC_GROUP_SETS) ? LLC_SETS : RELOC_GROUP_SETS;
  localparam int unsigned GROUPS = LLC_SETS / GROUP_SETS;
  localparam int unsigned MOVE_SLACK = 16;
  localparam int unsigned ATTEMPT_SLACK = 8;
  localparam int unsigned CALENDAR = 64;
  localparam int unsigned STALL_LIMIT = 48;
  localparam int unsigned CYCLE_LIMIT = 600000;
  localparam int unsigned PRINT_LIMIT = 60;
  localparam int unsigned RESULT_LATENCY = 6;

  typedef enum int {
    PH_FREE,
    PH_SEARCH,
    PH_HOME,
    PH_DROP,
    PH_WRITE,
    PH_POINTER,
    PH_CLEAR,
    PH_WB
  } phase_e;

  typedef struct {
    move_kind_e kind;
    logic       dirty;
    int         slot;
    int         home;
  } take_req_t;

  // clock and dut

  logic clk;
  logic rst_n;

  // the clock starts high, so the checker's first falling edge comes after reset is applied
  initial clk = 1'b1;
  always #5 clk = !clk;

  cfg_t                              cfg;
  logic                              bit_valid;
  set_t                              bit_set;
  logic                              bit_value;
  logic            [RELOC_SLOTS-1:0] slot_free;
  logic                              take_valid;
  reloc_take_t                       take;
  logic            [RELOC_SLOTS-1:0] op_valid;
  tp_op_t          [RELOC_SLOTS-1:0] op;
  logic            [RELOC_SLOTS-1:0] op_grant;
  logic                              res_valid;
  tp_res_t                           res;
  logic                              data_rsp_valid;
  data_rd_rsp_t                      data_rsp;
  logic                              wr_valid;
  data_wr_t                          wr;
  logic                              wr_ready;
  logic                              wbdata_valid;
  mem_wbdata_t                       wbdata;
  logic                              wb_release_valid;
  mem_wb_release_t                   wb_release;
  loc_rec_t        [RELOC_SLOTS-1:0] loc;
  mem_line_t       [RELOC_SLOTS-1:0] lines;
  logic                              idle;
  logic                              hold;
  reloc_skip_t     [RELOC_SLOTS-1:0] skip;
  logic                              relocating;

  sol_reloc dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .bit_valid_i       (bit_valid),
      .bit_set_i         (bit_set),
      .bit_value_i       (bit_value),
      .slot_free_o       (slot_free),
      .take_valid_i      (take_valid),
      .take_i            (take),
      .op_valid_o        (op_valid),
      .op_o              (op),
      .op_grant_i        (op_grant),
      .res_valid_i       (res_valid),
      .res_i             (res),
      .data_rsp_valid_i  (data_rsp_valid),
      .data_rsp_i        (data_rsp),
      .wr_valid_o        (wr_valid),
      .wr_o              (wr),
      .wr_ready_i        (wr_ready),
      .wbdata_valid_o    (wbdata_valid),
      .wbdata_o          (wbdata),
      .wb_release_valid_o(wb_release_valid),
      .wb_release_o      (wb_release),
      .loc_o             (loc),
      .lines_o           (lines),
      .idle_o            (idle),
      .hold_o            (hold),
      .skip_o            (skip),
      .relocating_o      (relocating)
  );

  // bookkeeping

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;
  int          cycle;
  bit          trace;
  bit          dump;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= PRINT_LIMIT) $display("seed %0d cycle %0d: FAIL %s", seed, cycle, what);
    end
  endfunction

  function automatic void covered(string what, int count, int least);
    check(count >= least, $sformatf("coverage: %0d %s, at least %0d expected", count, what, least));
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic logic [1023:0] rand_wide();
    logic [1023:0] value;
    for (int word = 0; word < 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int set_group(int set);
    return set / RELOC_GROUP_SETS;
  endfunction

  // stimulus knobs

  int p_bit = 20;
  int p_bit_one = 60;
  int p_grant = 50;
  int p_ready = 70;
  int p_replay = 30;
  int p_home_noway = 25;
  int p_home_replay = 10;
  int p_noise_res = 40;
  int p_noise_rsp = 30;
  int p_dirty = 50;
  int p_poison = 10;
  int p_pointer_replay = 3;
  int p_pointer_lost = 3;
  bit force_lost = 1'b0;
  int p_take_drop = 5;
  int p_retire = 0;
  int result_jitter = 3;
  int force_fails = 0;
  bit force_home_noway = 1'b0;
  bit grants_on = 1'b1;

  // reference bitmap

  bit ref_bit[LLC_SETS];
  int ref_rise[LLC_SETS];
  int ref_fall[LLC_SETS];
  int ref_ones;
  int ptr_ref;
  way_vec_t retired_prev;
  int rise_cycle;

  function automatic bit ever_set(int set, int from);
    return ref_bit[set] || ref_fall[set] > from;
  endfunction

  function automatic bit always_set(int set, int from);
    return ref_bit[set] && ref_rise[set] <= from;
  endfunction

  function automatic bit bitmap_has_other(int home);
    return ref_ones > 1 || (ref_ones == 1 && !ref_bit[home]);
  endfunction

  // slot model

  phase_e       ph               [RELOC_SLOTS];
  move_kind_e   kind             [RELOC_SLOTS];
  line_t        mline            [RELOC_SLOTS];
  part_t        mpart            [RELOC_SLOTS];
  logic         mdirty           [RELOC_SLOTS];
  dir_way_t     mdir             [RELOC_SLOTS];
  set_t         mhome            [RELOC_SLOTS];
  beat_data_t   bdata            [RELOC_SLOTS] [BEATS];
  poison_t      bpoison          [RELOC_SLOTS] [BEATS];
  bit           bseen            [RELOC_SLOTS] [BEATS];
  bit           written          [RELOC_SLOTS] [BEATS];
  bit           wbseen           [RELOC_SLOTS] [BEATS];
  int           take_cycle       [RELOC_SLOTS];
  int           window           [RELOC_SLOTS];
  int           fails            [RELOC_SLOTS];
  int           stall            [RELOC_SLOTS];
  set_t         pset             [RELOC_SLOTS];
  way_t         pway             [RELOC_SLOTS];
  wb_id_t       wbentry          [RELOC_SLOTS];
  bit           op_pend          [RELOC_SLOTS];
  bit           op_out           [RELOC_SLOTS];
  tp_op_t       op_hold          [RELOC_SLOTS];
  int           grant_cycle      [RELOC_SLOTS];
  int           last_place       [RELOC_SLOTS];
  int           mlimit           [RELOC_SLOTS];
  int           place_cycle      [RELOC_SLOTS];
  int           attempts         [RELOC_SLOTS];
  int           own              [RELOC_SLOTS];
  bit           wr_waiting;
  data_wr_t     wr_prev;

  // coverage of the sequences
  int           n_relocations;
  int           n_return_way;
  int           n_return_drop;
  int           n_return_wb;
  int           n_place_any;
  int           n_home_replay;
  int           n_drop;
  int           n_pointer_replay;
  int           n_lost_clean;
  int           n_lost_dirty;
  int           n_clear_replay;
  int           n_take_drop;
  int           longest_own;
  int           longest_move;
  int           n_search_wrap;
  int           n_group_cross;
  int           n_both_busy;
  int           n_place_ops;
  int           n_resets;
  int           n_fills;
  int           n_retire_adds;
  int           n_relocating;
  int           n_return_alone;

  // driver state

  tp_res_t      cal_res          [   CALENDAR];
  bit           cal_res_v        [   CALENDAR];
  reloc_take_t  cal_take         [   CALENDAR];
  bit           cal_take_v       [   CALENDAR];
  data_rd_rsp_t cal_rsp          [   CALENDAR];
  bit           cal_rsp_v        [   CALENDAR];
  bit           claimed          [RELOC_SLOTS];
  bit           drv_out          [RELOC_SLOTS];
  bit           drv_lock         [RELOC_SLOTS];
  set_t         drv_lock_set     [RELOC_SLOTS];
  way_t         drv_lock_way     [RELOC_SLOTS];
  bit           drv_wb           [RELOC_SLOTS];
  wb_id_t       drv_wb_entry     [RELOC_SLOTS];
  take_req_t    take_q           [          $];
  set_t         bit_q_set        [          $];
  bit           bit_q_value      [          $];
  way_vec_t     retire_q         [          $];

  function automatic void model_reset();
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      ph[s] = PH_FREE;
      op_pend[s] = 1'b0;
      op_out[s] = 1'b0;
      stall[s] = 0;
      drv_lock[s] = 1'b0;
      drv_wb[s] = 1'b0;
    end
    for (int set = 0; set < LLC_SETS; set++) begin
      ref_bit[set]  = 1'b1;
      ref_rise[set] = cycle;
      ref_fall[set] = -100;
    end
    ref_ones = LLC_SETS;
    ptr_ref = -1;
    retired_prev = cfg.retired;
    wr_waiting = 1'b0;
  endfunction

  // driver, inputs of a cycle are applied just after its rising edge

  function automatic beat_data_t rand_beat();
    logic [1023:0] wide;
    wide = rand_wide();
    return wide[BEAT_W-1:0];
  endfunction

  function automatic way_t free_way(int slot, set_t set);
    way_t way;
    do begin
      way = way_t'($urandom);
    end while (drv_lock[1-slot] && drv_lock_set[1-slot] == set && drv_lock_way[1-slot] == way);
    return way;
  endfunction

  function automatic tp_res_t slot_result(int slot, tp_op_t granted);
    tp_res_t          result;
    logic    [1023:0] wide;
    bit               replay;
    wide = rand_wide();
    result = wide[$bits(tp_res_t)-1:0];
    result.status = RES_DONE;
    result.way_valid = 1'b0;
    result.dir_valid = 1'b0;
    result.data_read = 1'b0;
    result.vic_valid = 1'b0;
    result.rel_valid = 1'b0;
    result.ret_valid = 1'b0;
    result.poison_err = 1'b0;
    result.stale = 1'b0;
    result.data_set = granted.set;
    if (granted.op == TP_MOVE_PLACE && granted.place == PLACE_DROP && granted.way_valid) begin
      replay = chance(p_home_replay);
      result.vic_valid = granted.dirty;
    end else if (granted.op == TP_MOVE_PLACE && granted.place == PLACE_DROP) begin
      replay = 1'b0;
      result.vic_valid = granted.dirty;
    end else if (granted.op == TP_MOVE_PLACE && granted.place == PLACE_HOME) begin
      if (!force_home_noway && chance(p_home_replay)) begin
        replay = 1'b1;
      end else begin
        replay = 1'b0;
        if (force_home_noway || chance(p_home_noway)) begin
          result.vic_valid = granted.dirty;
        end else begin
          result.way_valid = 1'b1;
          result.way = free_way(slot, granted.set);
        end
      end
    end else if (granted.op == TP_MOVE_PLACE) begin
      replay = fails[slot] < force_fails || chance(p_replay);
      if (!replay) begin
        result.way_valid = 1'b1;
        result.way = free_way(slot, granted.set);
      end
    end else begin
      replay = granted.op == TP_MOVE_POINTER && chance(p_pointer_replay);

      // an entry lost to an uncorrectable error since the hand-over
      result.stale = granted.op == TP_MOVE_POINTER && (force_lost || chance(p_pointer_lost));
    end

    // a replay changes nothing and carries no other field
    if (replay) result = '0;
    result.status = replay ? RES_REPLAY : RES_DONE;
    result.src = SRC_SLOT;
    result.tracker = trk_id_t'(slot);
    if (result.vic_valid) begin
      do begin
        result.vic_wb = wb_id_t'($urandom);
      end while (drv_wb[1-slot] && drv_wb_entry[1-slot] == result.vic_wb);
      drv_wb[slot] = 1'b1;
      drv_wb_entry[slot] = result.vic_wb;
    end
    if (result.way_valid) begin
      drv_lock[slot] = 1'b1;
      drv_lock_set[slot] = granted.set;
      drv_lock_way[slot] = result.way;
    end
    return result;
  endfunction

  function automatic tp_res_t tracker_result();
    tp_res_t          result;
    logic    [1023:0] wide;
    wide = rand_wide();
    result = wide[$bits(tp_res_t)-1:0];
    result.src = SRC_TRACKER;
    if (chance(50)) result.tracker = trk_id_t'($urandom % RELOC_SLOTS);
    return result;
  endfunction

  function automatic data_rd_rsp_t other_beat();
    data_rd_rsp_t beat;
    beat.dest = chance(50) ? DEST_TRACKER : DEST_WB;
    beat.dest_id = chance(50) ? trk_id_t'($urandom % RELOC_SLOTS) : trk_id_t'($urandom);
    beat.beat = 1'($urandom);
    beat.data = rand_beat();
    beat.poison = poison_t'($urandom);
    return beat;
  endfunction

  function automatic void schedule_result(int slot, tp_op_t granted);
    int at;
    at = cycle + RESULT_LATENCY + rand_range(0, result_jitter);
    while (cal_res_v[at%CALENDAR]) at++;
    cal_res_v[at%CALENDAR] = 1'b1;
    cal_res[at%CALENDAR]   = slot_result(slot, granted);
  endfunction

  function automatic line_t new_line(int home, int slot);
    logic  [1023:0] wide;
    line_t          line;
    bit             clash;
    do begin
      wide = rand_wide();
      line = wide[LINE_W-1:0];
      if (home >= 0) line[LLC_SET_BITS-1:0] = set_t'(home);
      clash = 1'b0;
      for (int other = 0; other < RELOC_SLOTS; other++) begin
        if (other != slot && ph[other] != PH_FREE && mline[other] == line) clash = 1'b1;
      end
    end while (clash);
    return line;
  endfunction

  // a take is claimed two cycles ahead, as the pipeline claims a slot at the decision of the
  // operation that hands it over, and takes stay two cycles apart because both read the array
  function automatic void try_claim();
    int          at;
    int          slot;
    int          count;
    reloc_take_t handed;
    tp_res_t     carrier;
    at = cycle + 2;
    if (cal_take_v[(at-1)%CALENDAR] || cal_take_v[at%CALENDAR] || cal_res_v[at%CALENDAR]) return;
    if (cal_rsp_v[(at+3)%CALENDAR] || cal_rsp_v[(at+4)%CALENDAR]) return;
    slot  = -1;
    count = 0;
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      if (slot_free[s] && !claimed[s] && ph[s] == PH_FREE &&
          (take_q[0].slot < 0 || take_q[0].slot == s) &&
          !(take_q[0].kind == MOVE_RELOCATE && s == RELOC_SLOTS - 1)) begin
        count++;
        if (slot < 0 || chance(50)) slot = s;
      end
    end
    if (slot < 0) return;
    handed.slot = slot_id_t'(slot);
    handed.kind = take_q[0].kind;
    handed.line = new_line(take_q[0].home, slot);
    handed.part = part_t'($urandom);
    handed.dirty = take_q[0].dirty;
    handed.dir_way = dir_way_t'($urandom);
    handed.drop = handed.kind == MOVE_RETURN && chance(p_take_drop);
    handed.source = line_set(handed.line);
    void'(take_q.pop_front());
    claimed[slot] = 1'b1;
    cal_take_v[at%CALENDAR] = 1'b1;
    cal_take[at%CALENDAR] = handed;
    carrier = tracker_result();
    carrier.rel_valid = handed.kind == MOVE_RELOCATE;
    carrier.vic_line = handed.line;
    cal_res_v[at%CALENDAR] = 1'b1;
    cal_res[at%CALENDAR] = carrier;
    for (int beat = 0; beat < BEATS; beat++) begin
      cal_rsp_v[(at+3+beat)%CALENDAR] = 1'b1;
      cal_rsp[(at+3+beat)%CALENDAR].dest = DEST_RELOC;
      cal_rsp[(at+3+beat)%CALENDAR].dest_id = trk_id_t'(slot);
      cal_rsp[(at+3+beat)%CALENDAR].beat = 1'(beat);
      cal_rsp[(at+3+beat)%CALENDAR].data = rand_beat();
      cal_rsp[(at+3+beat)%CALENDAR].poison = chance(p_poison) ? poison_t'($urandom) : '0;
    end
  endfunction

  function automatic void drive_idle();
    op_grant = '0;
    res_valid = 1'b0;
    res = '0;
    take_valid = 1'b0;
    take = '0;
    data_rsp_valid = 1'b0;
    data_rsp = '0;
    bit_valid = 1'b0;
    bit_set = '0;
    bit_value = 1'b0;
    wr_ready = 1'b0;
  endfunction

  function automatic void drive();
    int at;
    int slot;
    drive_idle();
    if (!rst_n) begin
      for (int entry = 0; entry < CALENDAR; entry++) begin
        cal_res_v[entry]  = 1'b0;
        cal_take_v[entry] = 1'b0;
        cal_rsp_v[entry]  = 1'b0;
      end
      for (int s = 0; s < RELOC_SLOTS; s++) begin
        claimed[s]  = 1'b0;
        drv_out[s]  = 1'b0;
        drv_lock[s] = 1'b0;
        drv_wb[s]   = 1'b0;
      end
      return;
    end

    // grant
    slot = -1;
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      if (op_valid[s] && !drv_out[s] && (slot < 0 || chance(50))) slot = s;
    end
    if (grants_on && slot >= 0 && chance(p_grant)) begin
      op_grant[slot] = 1'b1;
      drv_out[slot]  = 1'b1;
      schedule_result(slot, op[slot]);
    end

    // hand-over
    if (take_q.size() > 0) try_claim();

    // results, takes and beats due now
    at = cycle % CALENDAR;
    if (cal_res_v[at]) begin
      res_valid = 1'b1;
      res = cal_res[at];
      if (res.src == SRC_SLOT) drv_out[res.tracker[SLOT_W-1:0]] = 1'b0;
      cal_res_v[at] = 1'b0;
    end else if (chance(p_noise_res)) begin
      res_valid = 1'b1;
      res = tracker_result();
    end
    if (cal_take_v[at]) begin
      take_valid = 1'b1;
      take = cal_take[at];
      claimed[take.slot] = 1'b0;
      cal_take_v[at] = 1'b0;
    end
    if (cal_rsp_v[at]) begin
      data_rsp_valid = 1'b1;
      data_rsp = cal_rsp[at];
      cal_rsp_v[at] = 1'b0;
    end else if (chance(p_noise_rsp)) begin
      data_rsp_valid = 1'b1;
      data_rsp = other_beat();
    end

    // retired ways, alone in their cycle, because no row write meets a commit's load
    if (retire_q.size() > 0) begin
      cfg.retired = retire_q.pop_front();
    end else if (bit_q_set.size() > 0) begin
      bit_valid = 1'b1;
      bit_set   = bit_q_set.pop_front();
      bit_value = bit_q_value.pop_front();
    end else if (chance(p_bit)) begin
      bit_valid = 1'b1;
      bit_set   = set_t'($urandom);
      bit_value = chance(p_bit_one);
    end

    wr_ready = chance(p_ready);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    #1;
    drive();
  end

  // checker, runs on the falling edge with the inputs and outputs of the cycle

  function automatic string phase_name(phase_e phase);
    return phase.name();
  endfunction

  function automatic void complete(int slot);
    check(own[slot] <= MOVE_SLACK + ATTEMPT_SLACK * attempts[slot], $sformatf(
          "slot %0d spent %0d cycles of its own on a move of %0d operations (line %h)",
          slot,
          own[slot],
          attempts[slot],
          mline[slot]
          ));
    if (own[slot] > longest_own) longest_own = own[slot];
    ph[slot] = PH_FREE;
    if (cycle - take_cycle[slot] > longest_move) longest_move = cycle - take_cycle[slot];
    drv_lock[slot] = 1'b0;
    drv_wb[slot] = 1'b0;
    stall[slot] = 0;
  endfunction

  // the search order runs from the pointer to the end of its group, wraps to the start of that
  // group and then takes the following groups whole, and failed searches move the pointer only
  // along it
  function automatic int search_order(int pointer, int step);
    int first;
    int offset;
    first  = (pointer / GROUP_SETS) * GROUP_SETS;
    offset = pointer % GROUP_SETS;
    if (step < GROUP_SETS) return first + (offset + step) % GROUP_SETS;
    return (first + step) % LLC_SETS;
  endfunction

  function automatic void check_search(int slot, tp_op_t issued);
    int from;
    int target;
    int skipped;
    string what;
    from = window[slot] - 2;
    target = int'(issued.set);
    what = $sformatf(
        "slot %0d placement %0d of line %h (home %0d)",
        slot,
        fails[slot] + 1,
        mline[slot],
        mhome[slot]
    );
    check(issued.set != mhome[slot], $sformatf("%s targets its own home set", what));
    check(ever_set(target, from), $sformatf(
          "%s targets set %0d whose bit was clear since cycle %0d", what, target, from));
    if (ptr_ref >= 0) begin
      skipped = -1;
      for (int step = 0; step < LLC_SETS; step++) begin
        int set;
        set = search_order(ptr_ref, step);
        if (set == target) break;
        if (set != int'(mhome[slot]) && always_set(set, from) && skipped < 0) skipped = set;
      end
      check(skipped < 0, $sformatf(
            "%s targets set %0d, but set %0d after the pointer %0d was set throughout",
            what,
            target,
            skipped,
            ptr_ref
            ));
      if (set_group(target) == set_group(ptr_ref) && target < ptr_ref) n_search_wrap++;
      if (set_group(target) != set_group(ptr_ref)) n_group_cross++;
    end
    ptr_ref = (target + 1) % LLC_SETS;
  endfunction

  function automatic string op_text(tp_op_t shown);
    return $sformatf(
        "%s %s src %0d index %0d line %h part %0d dirty %0d set %0d way %0d/%0d entry %0d rest %h",
        shown.op.name(),
        shown.place.name(),
        shown.src,
        shown.tracker,
        shown.line,
        shown.part,
        shown.dirty,
        shown.set,
        shown.way,
        shown.way_valid,
        shown.dir_way,
        {
          shown.req, shown.core, shown.dir_created
        }
    );
  endfunction

  // the operation a slot must issue in its phase, the target set of a search excepted
  function automatic void check_new_op(int slot, tp_op_t issued);
    tp_op_t expected;
    string  what;
    what = $sformatf("slot %0d phase %s", slot, phase_name(ph[slot]));
    check(ph[slot] != PH_FREE, $sformatf("%s issues %s", what, op_text(issued)));
    check(!op_out[slot], $sformatf("%s issues while an operation is outstanding", what));
    check(ph[slot] == PH_FREE || (bseen[slot][0] && bseen[slot][1]), $sformatf(
          "%s issues before both beats of its line have arrived", what));
    if (ph[slot] == PH_FREE) return;
    expected = '0;
    expected.op = TP_MOVE_PLACE;
    expected.src = SRC_SLOT;
    expected.tracker = trk_id_t'(slot);
    expected.line = mline[slot];
    expected.part = mpart[slot];
    expected.dirty = mdirty[slot];
    expected.dir_way = mdir[slot];
    expected.set = mhome[slot];
    unique case (ph[slot])
      PH_SEARCH: begin
        expected.set = issued.set;
        expected.place = fails[slot] < ((mlimit[slot] == 0) ? 1 : mlimit[slot]) ? PLACE_MASK :
            PLACE_ANY;
        what = $sformatf("%s after %0d failures with limit %0d", what, fails[slot], mlimit[slot]);
        if (issued.op == TP_MOVE_PLACE) check_search(slot, issued);
        if (issued.place == PLACE_ANY) n_place_any++;
        last_place[slot] = int'(issued.set);
        place_cycle[slot] = cycle;
        n_place_ops++;
      end
      PH_HOME: expected.place = PLACE_HOME;
      PH_DROP: expected.place = PLACE_DROP;
      PH_CLEAR: begin
        expected.place = PLACE_DROP;
        expected.set = pset[slot];
        expected.way = pway[slot];
        expected.way_valid = 1'b1;
      end
      PH_POINTER: begin
        expected.op = TP_MOVE_POINTER;
        expected.set = pset[slot];
        expected.way = pway[slot];
        expected.way_valid = 1'b1;
      end
      default: begin
        check(1'b0, $sformatf("%s issues %s", what, op_text(issued)));
        return;
      end
    endcase
    check(issued == expected, $sformatf(
          "%s issues %s, expected %s", what, op_text(issued), op_text(expected)));
  endfunction

  function automatic void check_ops();
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      if (op_valid[s] && grant_cycle[s] == cycle - 1) begin
        check(1'b0, $sformatf("slot %0d keeps op_valid in the cycle after its grant", s));
      end else if (op_valid[s] && !op_pend[s]) begin
        check_new_op(s, op[s]);
        op_pend[s] = 1'b1;
        op_hold[s] = op[s];
        stall[s]   = 0;
      end else if (op_valid[s]) begin
        check(op[s] == op_hold[s], $sformatf("slot %0d changes its operation before the grant", s));
      end else if (op_pend[s]) begin
        check(1'b0, $sformatf("slot %0d withdraws its operation before the grant", s));
        op_pend[s] = 1'b0;
      end
      if (op_grant[s] && op_pend[s]) begin
        op_pend[s] = 1'b0;
        op_out[s] = 1'b1;
        grant_cycle[s] = cycle;
      end
    end
  endfunction

  function automatic void apply_result();
    int     slot;
    tp_op_t granted;
    if (!res_valid || res.src != SRC_SLOT) return;
    slot = int'(res.tracker);
    if (slot >= RELOC_SLOTS || !op_out[slot]) return;
    op_out[slot] = 1'b0;
    granted = op_hold[slot];
    stall[slot] = 0;
    attempts[slot]++;
    if (granted.op == TP_MOVE_PLACE && ph[slot] == PH_SEARCH) begin
      if (res.status == RES_REPLAY) begin
        fails[slot]++;
        window[slot] = cycle;
      end else begin
        pset[slot] = granted.set;
        pway[slot] = res.way;
        ph[slot]   = PH_WRITE;
      end
    end else if (granted.op == TP_MOVE_PLACE && (ph[slot] == PH_HOME || ph[slot] == PH_DROP)) begin
      if (ph[slot] == PH_DROP) n_drop++;
      if (res.status == RES_REPLAY && ph[slot] == PH_HOME) begin
        n_home_replay++;
        ph[slot] = PH_DROP;
      end else if (res.way_valid && ph[slot] == PH_HOME) begin
        pset[slot] = mhome[slot];
        pway[slot] = res.way;
        ph[slot]   = PH_WRITE;
      end else if (mdirty[slot]) begin
        wbentry[slot] = res.vic_wb;
        ph[slot] = PH_WB;
      end else begin
        n_return_drop++;
        complete(slot);
      end
    end else if (granted.op == TP_MOVE_POINTER && ph[slot] == PH_POINTER) begin
      if (res.status == RES_REPLAY) begin
        n_pointer_replay++;
      end else if (res.stale) begin
        ph[slot] = PH_CLEAR;
      end else begin
        n_relocations++;
        complete(slot);
      end
    end else if (granted.op == TP_MOVE_PLACE && ph[slot] == PH_CLEAR) begin
      if (res.status == RES_REPLAY) begin
        n_clear_replay++;
      end else if (mdirty[slot]) begin
        n_lost_dirty++;
        wbentry[slot] = res.vic_wb;
        ph[slot] = PH_WB;
      end else begin
        n_lost_clean++;
        complete(slot);
      end
    end
  endfunction

  function automatic void check_writes();
    int slot;
    if (wr_valid && wr_waiting) begin
      check(wr == wr_prev, "write changes while it waits for wr_ready");
    end
    wr_waiting = wr_valid && !wr_ready;
    wr_prev = wr;
    if (!(wr_valid && wr_ready)) return;
    slot = -1;
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      if (ph[s] == PH_WRITE && pset[s] == wr.set && pway[s] == wr.way) slot = s;
    end
    check(slot >= 0, $sformatf(
          "write of set %0d way %0d beat %0d that no slot has placed", wr.set, wr.way, wr.beat));
    if (slot < 0) return;
    check(!written[slot][wr.beat] && (wr.beat == 0 || written[slot][0]), $sformatf(
          "slot %0d writes beat %0d twice or before beat 0", slot, wr.beat));
    check(
        bseen[slot][wr.beat] && wr.data == bdata[slot][wr.beat] &&
          wr.poison == bpoison[slot][wr.beat],
        $sformatf(
        "slot %0d write of beat %0d carries data %s poison %h, expected %h",
        slot,
        wr.beat,
        (wr.data == bdata[slot][wr.beat]) ? "equal" : "different",
        wr.poison,
        bpoison[slot][wr.beat]
        ));
    written[slot][wr.beat] = 1'b1;
    stall[slot] = 0;
    if (written[slot][0] && written[slot][1]) begin
      if (kind[slot] == MOVE_RELOCATE) begin
        ph[slot] = PH_POINTER;
      end else begin
        n_return_way++;
        complete(slot);
      end
    end
  endfunction

  // a release must follow both beats in a later cycle
  function automatic void check_writeback();
    int slot;
    if (wb_release_valid) begin
      slot = -1;
      for (int s = 0; s < RELOC_SLOTS; s++) begin
        if (ph[s] == PH_WB && wbentry[s] == wb_release.entry) slot = s;
      end
      check(slot >= 0, $sformatf("release of entry %0d that no slot owns", wb_release.entry));
      if (slot >= 0) begin
        check(wbseen[slot][0] && wbseen[slot][1] && !wb_release.drop, $sformatf(
              "slot %0d releases entry %0d with beats %b%b and drop %0d",
              slot,
              wb_release.entry,
              wbseen[slot][1],
              wbseen[slot][0],
              wb_release.drop
              ));
        n_return_wb++;
        complete(slot);
      end
    end
    if (wbdata_valid) begin
      slot = -1;
      for (int s = 0; s < RELOC_SLOTS; s++) begin
        if (ph[s] == PH_WB && wbentry[s] == wbdata.entry) slot = s;
      end
      check(slot >= 0, $sformatf("writeback beat for entry %0d that no slot owns", wbdata.entry));
      if (slot >= 0) begin
        check(
            !wbseen[slot][wbdata.beat] && (wbdata.beat == 0 || wbseen[slot][0]) &&
              wbdata.data == bdata[slot][wbdata.beat] &&
              wbdata.poison == bpoison[slot][wbdata.beat],
            $sformatf(
            "slot %0d writeback beat %0d repeated, out of order or with wrong data or poison",
            slot,
            wbdata.beat
            ));
        wbseen[slot][wbdata.beat] = 1'b1;
        stall[slot] = 0;
      end
    end
  endfunction

  function automatic void apply_inputs();
    int slot;
    if (data_rsp_valid && data_rsp.dest == DEST_RELOC) begin
      slot = int'(data_rsp.dest_id);
      if (slot < RELOC_SLOTS) begin
        bdata[slot][data_rsp.beat]   = data_rsp.data;
        bpoison[slot][data_rsp.beat] = data_rsp.poison;
        bseen[slot][data_rsp.beat]   = 1'b1;
      end
    end
    if (take_valid) begin
      slot = int'(take.slot);
      check(ph[slot] == PH_FREE && slot_free[slot], $sformatf(
            "bench hands a line to busy slot %0d", slot));
      ph[slot] = (take.kind == MOVE_RELOCATE) ? PH_SEARCH : take.drop ? PH_DROP : PH_HOME;
      if (take.drop) n_take_drop++;
      kind[slot] = take.kind;
      mline[slot] = take.line;
      mpart[slot] = take.part;
      mdirty[slot] = take.dirty;
      mdir[slot] = take.dir_way;
      mhome[slot] = line_set(take.line);
      take_cycle[slot] = cycle;
      window[slot] = cycle;
      fails[slot] = 0;
      stall[slot] = 0;
      own[slot] = 0;
      attempts[slot] = 0;
      mlimit[slot] = int'(cfg.reloc_limit);
      for (int beat = 0; beat < BEATS; beat++) begin
        bseen[slot][beat]   = 1'b0;
        written[slot][beat] = 1'b0;
        wbseen[slot][beat]  = 1'b0;
      end
    end

    // a way leaving the retired mask sets every bit, seen from the next cycle on
    if (|(retired_prev & ~cfg.retired)) begin
      int filled;
      filled = 0;
      for (int set = 0; set < LLC_SETS; set++) begin
        if (!ref_bit[set] && !(bit_valid && int'(bit_set) == set)) begin
          ref_bit[set]  = 1'b1;
          ref_rise[set] = cycle + 1;
          ref_ones++;
          filled++;
          rise_cycle = cycle;
        end
      end
      if (filled > 0) n_fills++;
    end else if (cfg.retired != retired_prev && ref_ones < LLC_SETS) begin
      n_retire_adds++;
    end
    retired_prev = cfg.retired;

    if (bit_valid && ref_bit[bit_set] != bit_value) begin
      ref_bit[bit_set] = bit_value;
      if (bit_value) begin
        rise_cycle = cycle;
        ref_rise[bit_set] = cycle + 1;
        ref_ones++;
      end else begin
        ref_fall[bit_set] = cycle + 1;
        ref_ones--;
      end
    end
  endfunction

  // lines, records, free slots and idle, registered on the events of the cycle before
  function automatic void check_state();
    bit any_busy;
    bit any_relocation;
    bit any_entry;
    any_busy = 1'b0;
    any_relocation = 1'b0;
    any_entry = 1'b0;
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      bit busy;
      busy = ph[s] != PH_FREE;
      if (busy) any_busy = 1'b1;
      if (busy && kind[s] == MOVE_RELOCATE) any_relocation = 1'b1;
      if (loc[s].dir_valid) any_entry = 1'b1;
      if (busy) begin
        check(!slot_free[s] && lines[s].valid && lines[s].line == mline[s], $sformatf(
              "busy slot %0d shows free %0d line valid %0d line %h, expected %h",
              s,
              slot_free[s],
              lines[s].valid,
              lines[s].line,
              mline[s]
              ));
      end else begin
        check(slot_free[s] && !lines[s].valid && !loc[s].llc_valid && !loc[s].dir_valid, $sformatf(
              "free slot %0d shows free %0d line valid %0d records %0d %0d",
              s,
              slot_free[s],
              lines[s].valid,
              loc[s].llc_valid,
              loc[s].dir_valid
              ));
      end

      // halves that are not valid read as zero
      check(
          (lines[s].valid || lines[s].line == '0) &&
            (loc[s].llc_valid || (loc[s].set == '0 && loc[s].way == '0)) &&
            (loc[s].dir_valid || (loc[s].dir_set == '0 && loc[s].dir_way == '0)),
          $sformatf("slot %0d shows a line or record field that is not valid but not zero", s));

      // directory entry of a relocation, from the hand-over to the pointer result
      if (busy && kind[s] == MOVE_RELOCATE) begin
        check(loc[s].dir_valid && loc[s].dir_set == line_dir_set(mline[s]
              ) && loc[s].dir_way == mdir[s], $sformatf(
              "slot %0d entry record %0d set %0d entry %0d, expected set %0d entry %0d",
              s,
              loc[s].dir_valid,
              loc[s].dir_set,
              loc[s].dir_way,
              line_dir_set(
                  mline[s]
              ),
              mdir[s]
              ));
      end else if (busy) begin
        check(!loc[s].dir_valid, $sformatf("returning slot %0d records a directory entry", s));
      end

      // placed way, from the placement result until the beats are accepted
      if (ph[s] == PH_WRITE) begin
        check(loc[s].llc_valid && loc[s].set == pset[s] && loc[s].way == pway[s], $sformatf(
              "slot %0d way record %0d set %0d way %0d, expected set %0d way %0d",
              s,
              loc[s].llc_valid,
              loc[s].set,
              loc[s].way,
              pset[s],
              pway[s]
              ));
      end else if (busy) begin
        check(!loc[s].llc_valid, $sformatf(
              "slot %0d records a way in phase %s", s, phase_name(ph[s])));
      end
    end
    check(idle == (!any_busy && slot_free == '1), $sformatf(
          "idle_o is %0d with free slots %b", idle, slot_free));
    check(relocating == any_relocation && relocating == any_entry, $sformatf(
          "relocating_o is %0d with a relocation %0s and entry records %b%b",
          relocating,
          any_relocation ? "held" : "not held",
          loc[1].dir_valid,
          loc[0].dir_valid
          ));
    if (relocating) n_relocating++;
    if (any_busy && !any_relocation) n_return_alone++;
    if (ph[0] != PH_FREE && ph[1] != PH_FREE) n_both_busy++;
  endfunction

  function automatic void count_stalls();
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      bit owed;
      if (ph[s] == PH_FREE || op_pend[s] || op_out[s]) continue;
      unique case (ph[s])
        PH_SEARCH: owed = bitmap_has_other(int'(mhome[s]));
        PH_WRITE:  owed = !(wr_valid && !wr_ready) && bseen[s][0] && bseen[s][1];
        default:   owed = 1'b1;
      endcase
      if (owed) begin
        stall[s]++;
        own[s]++;
      end
      if (stall[s] == STALL_LIMIT) begin
        check(1'b0, $sformatf(
              "slot %0d makes no progress for %0d cycles in phase %s (line %h)",
              s,
              STALL_LIMIT,
              phase_name(
                  ph[s]
              ),
              mline[s]
              ));
      end
    end
  endfunction

  function automatic void check_reset();
    check(slot_free == '1 && op_valid == '0 && !wr_valid && !wbdata_valid && !wb_release_valid &&
          !relocating, "outputs active during reset");
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      check(!lines[s].valid && !loc[s].llc_valid && !loc[s].dir_valid, $sformatf(
            "slot %0d shows a line or record during reset", s));
    end
  endfunction

  // +trace prints what the unit does on its ports
  function automatic void trace_cycle();
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      if (op_valid[s] && !op_pend[s]) begin
        $display("%0d: slot %0d issues %s place %s set %0d way %0d entry %0d dirty %0d line %h",
                 cycle, s, op[s].op.name(), op[s].place.name(), op[s].set, op[s].way,
                 op[s].dir_way, op[s].dirty, op[s].line);
      end
      if (op_grant[s]) $display("%0d: slot %0d granted", cycle, s);
    end
    if (res_valid && res.src == SRC_SLOT) begin
      $display("%0d: result for slot %0d %s way %0d valid %0d vic %0d entry %0d", cycle,
               res.tracker, res.status.name(), res.way, res.way_valid, res.vic_valid, res.vic_wb);
    end
    if (take_valid) begin
      $display("%0d: take into slot %0d %s line %h part %0d dirty %0d entry %0d", cycle, take.slot,
               take.kind.name(), take.line, take.part, take.dirty, take.dir_way);
    end
    if (data_rsp_valid && data_rsp.dest == DEST_RELOC) begin
      $display("%0d: beat %0d for slot %0d", cycle, data_rsp.beat, data_rsp.dest_id);
    end
    if (wr_valid) begin
      $display("%0d: write set %0d way %0d beat %0d ready %0d", cycle, wr.set, wr.way, wr.beat,
               wr_ready);
    end
    if (wbdata_valid)
      $display("%0d: writeback entry %0d beat %0d", cycle, wbdata.entry, wbdata.beat);
    if (wb_release_valid) $display("%0d: release entry %0d", cycle, wb_release.entry);
    if (retired_prev != cfg.retired) $display("%0d: retired %h", cycle, cfg.retired);
    $display("%0d: free %b idle %0d relocating %0d lines %0d%0d", cycle, slot_free, idle,
             relocating, lines[1].valid, lines[0].valid);
  endfunction

  // +dump prints every output whose valid is set, to compare two runs line by line
  always @(negedge clk) begin
    if (dump) begin
      $display("%0d: %b %b %h %h %b %h %b %h %b %h %h %h %b %b", cycle, slot_free, op_valid,
               op_valid[1] ? op[1] : '0, op_valid[0] ? op[0] : '0, wr_valid, wr_valid ? wr : '0,
               wbdata_valid, wbdata_valid ? wbdata : '0, wb_release_valid,
               wb_release_valid ? wb_release : '0, loc, lines, idle, relocating);
    end
    if (trace && rst_n) trace_cycle();
    if (!rst_n) begin
      check_reset();
      model_reset();
    end else begin
      check_state();
      check_ops();
      apply_result();
      check_writes();
      check_writeback();
      apply_inputs();
      count_stalls();
    end
  end

  // sequencer

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int length);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    take_q.delete();
    bit_q_set.delete();
    bit_q_value.delete();
    retire_q.delete();
    cycles(length);
    #2;
    rst_n = 1'b1;
    n_resets++;
  endtask

  function automatic bit all_free();
    if (take_q.size() > 0) return 1'b0;
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      if (ph[s] != PH_FREE || claimed[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(int limit, string phase);
    int waited;
    waited = 0;
    while (!all_free() && waited < limit) begin
      cycles(1);
      waited++;
    end
    check(all_free(), $sformatf("%s: moves still open after %0d cycles, resetting", phase, limit));
    if (!all_free()) apply_reset(3);
    cycles(3);
  endtask

  function automatic void queue_take(move_kind_e move, logic dirty, int slot, int home);
    take_req_t request;
    request.kind  = move;
    request.dirty = dirty;
    request.slot  = slot;
    request.home  = home;
    take_q.push_back(request);
  endfunction

  function automatic void queue_bit(int set, bit value);
    bit_q_set.push_back(set_t'(set));
    bit_q_value.push_back(value);
  endfunction

  task automatic set_limit(int limit);
    wait_idle(2000, "limit change");
    @(posedge clk);
    #2;
    cfg.reloc_limit = RELOC_LIMIT_W'(limit);
  endtask

  // ways retired, given back, both or neither, as a commit may load them
  function automatic way_vec_t next_retired();
    way_vec_t current;
    current = (retire_q.size() > 0) ? retire_q[$] : cfg.retired;
    unique case ($urandom % 4)
      0: return current & way_vec_t'($urandom);
      1: return current | way_vec_t'($urandom);
      2: return way_vec_t'($urandom);
      default: return current;
    endcase
  endfunction

  task automatic random_moves(int count, int percent_reloc, string phase);
    int waited;
    for (int move = 0; move < count; move++) begin
      waited = 0;
      while (take_q.size() > 1 && waited < 5000) begin
        cycles(1);
        waited++;

        // a relocation may wait on a sparse bitmap, so a set is freed now and then
        if (waited % 500 == 0) queue_bit(rand_range(0, LLC_SETS - 1), 1'b1);
      end
      if (waited == 5000) wait_idle(0, phase);
      queue_take(chance(percent_reloc) ? MOVE_RELOCATE : MOVE_RETURN, chance(p_dirty), -1, -1);
      if (chance(p_retire)) retire_q.push_back(next_retired());
      cycles(rand_range(0, 6));

      // the limit register acts at once, a slot keeps the value it sampled at the hand-over
      if (chance(10)) begin
        #2;
        cfg.reloc_limit = RELOC_LIMIT_W'($urandom);
      end
    end
    wait_idle(20000, phase);
  endtask

  task automatic clear_bitmap();
    for (int set = 0; set < LLC_SETS; set++) begin
      if (ref_bit[set]) queue_bit(set, 1'b0);
    end
    while (bit_q_set.size() > 0) cycles(1);
    cycles(2);
  endtask

  // one bit set, the line's home elsewhere, the slot must find exactly that set
  task automatic single_bit(int target, int home);
    int placed_before;
    clear_bitmap();
    queue_bit(target, 1'b1);
    cycles(3);
    placed_before = n_place_ops;
    queue_take(MOVE_RELOCATE, chance(50), 0, home);
    wait_idle(3000, "single bit");
    check(n_place_ops > placed_before && last_place[0] == target, $sformatf(
          "single bit %0d home %0d: placement at %0d", target, home, last_place[0]));
  endtask

  // first set of the reference bitmap in search order, -1 while the pointer is unknown
  function automatic int first_in_order(int home);
    for (int step = 0; step < LLC_SETS && ptr_ref >= 0; step++) begin
      int set;
      set = search_order(ptr_ref, step);
      if (set != home && ref_bit[set]) return set;
    end
    return -1;
  endfunction

  // a few bits anywhere, the placement must go to the first of them in search order
  task automatic few_bits(int count);
    int chosen[$];
    int home;
    int expected;
    clear_bitmap();
    while (chosen.size() < count) begin
      int set;
      set = rand_range(0, LLC_SETS - 1);
      if (!(set inside {chosen})) chosen.push_back(set);
    end
    do home = rand_range(0, LLC_SETS - 1); while (home inside {chosen});
    if (chance(30)) chosen.push_back(home);
    foreach (chosen[index]) queue_bit(chosen[index], 1'b1);
    cycles(count + 3);
    expected = first_in_order(home);
    queue_take(MOVE_RELOCATE, chance(50), 0, home);
    wait_idle(3000, "few bits");
    check(expected < 0 || last_place[0] == expected, $sformatf(
          "%0d bits, home %0d: placement at %0d, expected %0d", count, home, last_place[0], expected
          ));
  endtask

  task automatic phase_empty_bitmap();
    int placed_before;
    int home;
    int target;
    p_bit = 0;
    force_fails = 0;
    p_replay = 0;
    clear_bitmap();
    home = rand_range(0, LLC_SETS - 1);
    placed_before = n_place_ops;
    queue_take(MOVE_RELOCATE, 1'b1, -1, home);
    cycles(80);
    check(n_place_ops == placed_before && !all_free(),
          "empty bitmap: the slot placed or freed its line");

    // only its own home set
    queue_bit(home, 1'b1);
    cycles(80);
    check(n_place_ops == placed_before, "home bit only: the slot placed its line");

    // then one other set, below the pointer in its group when possible
    target = (home + LLC_SETS / 2 + 1) % LLC_SETS;
    if (ptr_ref > 0 && ptr_ref % RELOC_GROUP_SETS != 0 && ptr_ref - 1 != home) target = ptr_ref - 1;
    queue_bit(target, 1'b1);
    wait_idle(3000, "empty bitmap");
    check(n_place_ops == placed_before + 1,
          "empty bitmap: expected one placement once a bit was set");

    // single bits around the pointer, in its group, in other groups and next to the home set
    for (int round = 0; round < 12; round++) begin
      int pointer;
      pointer = (ptr_ref < 0) ? 0 : ptr_ref;
      unique case (round % 4)
        0: target = (pointer > 0) ? pointer - 1 : LLC_SETS - 1;
        1: target = (pointer / RELOC_GROUP_SETS) * RELOC_GROUP_SETS;
        2: target = rand_range(0, LLC_SETS - 1);
        default: target = pointer;
      endcase
      home = (round % 3 == 0) ? pointer : rand_range(0, LLC_SETS - 1);
      if (home == target) home = (target + 1) % LLC_SETS;
      single_bit(target, home);
    end

    for (int round = 0; round < 16; round++) few_bits(rand_range(2, 4));

    // the home set holds the only bit at the pointer, another set lies further on
    for (int round = 0; round < 4; round++) begin
      int pointer;
      pointer = (ptr_ref < 0) ? 0 : ptr_ref;
      clear_bitmap();
      home   = pointer;
      target = (pointer + rand_range(1, LLC_SETS - 1)) % LLC_SETS;
      queue_bit(home, 1'b1);
      queue_bit(target, 1'b1);
      cycles(3);
      placed_before = n_place_ops;
      queue_take(MOVE_RELOCATE, 1'b0, 0, home);
      wait_idle(3000, "home at pointer");
      check(last_place[0] == target, $sformatf(
            "home %0d at the pointer, bit %0d: placement at %0d", home, target, last_place[0]));
    end
    p_bit = 20;
    p_replay = 30;
  endtask

  task automatic change_retired(way_vec_t value);
    retire_q.push_back(value);
    while (retire_q.size() > 0) cycles(1);
    cycles(2);
  endtask

  // one relocation into slot 0, placed where the reference bitmap says
  task automatic place_first(int home, string what);
    int expected;
    int placed_before;
    expected = first_in_order(home);
    placed_before = n_place_ops;
    queue_take(MOVE_RELOCATE, chance(50), 0, home);
    wait_idle(3000, what);
    check(n_place_ops == placed_before + 1 && expected >= 0 && last_place[0] == expected,
          $sformatf("%s: placement at %0d, expected %0d", what, last_place[0], expected));
  endtask

  function automatic way_vec_t one_way_of(way_vec_t allowed);
    way_vec_t way;
    if (allowed == '0) return '0;
    do way = way_vec_t'(1 << rand_range(0, LLC_WAYS - 1)); while (!(|(way & allowed)));
    return way;
  endfunction

  // commits that retire ways leave the bitmap alone, those that give ways back fill it
  task automatic phase_fill();
    int home;
    int target;
    int placed_before;
    int fills_before;
    int compared;
    int bit_latency[int];
    int fill_latency[int];
    way_vec_t retired;
    p_bit = 0;
    p_replay = 0;
    force_fails = 0;
    wait_idle(2000, "fill");
    fills_before = n_fills;
    compared = 0;
    for (int round = 0; round < 12; round++) begin
      int pointer;

      // ways added, or the mask written again unchanged
      if (cfg.retired == '1) change_retired('0);
      clear_bitmap();
      pointer = (ptr_ref < 0) ? 0 : ptr_ref;
      target = (pointer + rand_range(LLC_SETS / 4, LLC_SETS - 1)) % LLC_SETS;
      do home = rand_range(0, LLC_SETS - 1); while (home == target);
      queue_bit(target, 1'b1);
      cycles(3);
      unique case (round % 3)
        0: retired = cfg.retired | one_way_of(~cfg.retired);
        1: retired = cfg.retired | way_vec_t'($urandom);
        default: retired = cfg.retired;
      endcase
      change_retired(retired);
      place_first(home, $sformatf("round %0d, retired %h kept the bitmap", round, retired));

      // a way given back, alone, with others retired, or followed at once by a retirement
      if (cfg.retired == '0) change_retired(one_way_of('1));
      clear_bitmap();
      queue_bit(target, 1'b1);
      cycles(3);
      retired = cfg.retired & ~one_way_of(cfg.retired);
      if (round % 3 == 1) retired |= one_way_of(~cfg.retired);
      retire_q.push_back(retired);
      if (round % 3 == 2) retire_q.push_back(retired | one_way_of(~retired));
      while (retire_q.size() > 0) cycles(1);
      cycles(2);
      home = (round % 2 == 0) ? ptr_ref : rand_range(0, LLC_SETS - 1);
      place_first(home, $sformatf("round %0d, retired %h filled the bitmap", round, cfg.retired));

      // a slot searching an empty bitmap, given a set by a row write or by a fill at the
      // same offset from its hand-over, must issue its placement in the same cycle
      if (cfg.retired == '0) change_retired(one_way_of('1));
      clear_bitmap();
      placed_before = n_place_ops;
      queue_take(MOVE_RELOCATE, chance(50), 0, -1);
      while (ph[0] != PH_SEARCH) cycles(1);
      while (cycle < take_cycle[0] + 20 + round / 2) cycles(1);
      check(n_place_ops == placed_before, $sformatf(
            "round %0d: the slot placed on an empty bitmap", round));
      if (round % 2 == 0) begin
        do target = rand_range(0, LLC_SETS - 1); while (target == int'(mhome[0]));
        queue_bit(target, 1'b1);
      end else begin
        retire_q.push_back(cfg.retired & ~one_way_of(cfg.retired));
      end
      wait_idle(3000, "search during the fill");
      check(n_place_ops == placed_before + 1, $sformatf(
            "round %0d: the waiting slot placed %0d times", round, n_place_ops - placed_before));
      if (round % 2 == 0) begin
        bit_latency[rise_cycle-take_cycle[0]] = place_cycle[0] - rise_cycle;
      end else begin
        fill_latency[rise_cycle-take_cycle[0]] = place_cycle[0] - rise_cycle;
      end
    end
    foreach (fill_latency[offset]) begin
      if (bit_latency.exists(offset)) begin
        compared++;
        check(fill_latency[offset] == bit_latency[offset], $sformatf(
              "fill %0d cycles after the hand-over placed after %0d cycles, a row write after %0d",
              offset,
              fill_latency[offset],
              bit_latency[offset]
              ));
      end
    end
    check(compared >= 4, $sformatf("fill: %0d offsets compared with a row write", compared));
    check(n_fills >= fills_before + 18, "fill: every way given back filled the bitmap");
    p_bit = 20;
    p_replay = 30;
  endtask

  task automatic phase_limit();
    int any_before;
    for (int round = 0; round < 5; round++) begin
      int limit;
      limit = (round == 0) ? 0 : (round == 1) ? 1 : (round == 2) ? 3 :
          (round == 3) ? 15 : rand_range(2, 8);
      set_limit(limit);
      force_fails = ((limit == 0) ? 1 : limit) + rand_range(1, 4);
      any_before  = n_place_any;
      for (int move = 0; move < 3; move++) queue_take(MOVE_RELOCATE, chance(50), -1, -1);
      for (int waited = 0; waited < 100 && ph[0] == PH_FREE; waited++) cycles(1);
      #2;
      cfg.reloc_limit = RELOC_LIMIT_W'(limit + 7);
      wait_idle(20000, $sformatf("limit %0d", limit));
      cfg.reloc_limit = RELOC_LIMIT_W'(limit);
      check(n_place_any > any_before, $sformatf("limit %0d: no placement in PLACE_ANY", limit));
    end
    force_fails = 0;
  endtask

  task automatic phase_replays();
    force_fails = 60;
    p_ready = 40;
    p_home_replay = 50;
    queue_take(MOVE_RELOCATE, 1'b1, 0, -1);
    for (int move = 0; move < 4; move++) queue_take(MOVE_RETURN, chance(50), 1, -1);
    queue_take(MOVE_RELOCATE, 1'b0, 0, -1);
    for (int move = 0; move < 4; move++) queue_take(MOVE_RETURN, chance(50), 1, -1);
    wait_idle(40000, "long replay");
    p_home_replay = 10;
    force_fails = 0;
    p_ready = 70;
  endtask

  task automatic phase_full_home();
    int drop_before;
    int wb_before;
    drop_before = n_return_drop;
    wb_before = n_return_wb;
    force_home_noway = 1'b1;
    queue_take(MOVE_RETURN, 1'b0, -1, -1);
    wait_idle(2000, "full home, clean");
    queue_take(MOVE_RETURN, 1'b1, -1, -1);
    wait_idle(2000, "full home, dirty");
    for (int move = 0; move < 6; move++) queue_take(MOVE_RETURN, chance(50), -1, -1);
    wait_idle(4000, "full home, both slots");
    force_home_noway = 1'b0;
    check(n_return_drop > drop_before && n_return_wb > wb_before,
          "full home: expected a dropped clean line and a written back dirty line");
  endtask

  task automatic phase_both_busy();
    int busy_before;
    busy_before = n_both_busy;
    grants_on   = 1'b0;
    queue_take(MOVE_RELOCATE, 1'b1, 0, -1);
    queue_take(MOVE_RETURN, 1'b1, 1, -1);
    queue_take(MOVE_RELOCATE, 1'b0, -1, -1);
    cycles(60);
    check(slot_free == '0 && take_q.size() == 1,
          "both busy: both slots should be taken and the third line should wait");
    grants_on = 1'b1;
    wait_idle(4000, "both busy");
    check(n_both_busy > busy_before + 50, "both busy: slots were not busy together");
  endtask

  // the pointer finds the entry lost, so the slot clears its way and writes a dirty line back
  task automatic phase_lost_entry();
    int clean_before;
    int dirty_before;
    clean_before = n_lost_clean;
    dirty_before = n_lost_dirty;
    force_lost   = 1'b1;
    queue_take(MOVE_RELOCATE, 1'b0, 0, -1);
    wait_idle(3000, "lost entry, clean");
    queue_take(MOVE_RELOCATE, 1'b1, 0, -1);
    wait_idle(3000, "lost entry, dirty");
    p_home_replay = 50;
    for (int move = 0; move < 8; move++) begin
      queue_take(chance(50) ? MOVE_RELOCATE : MOVE_RETURN, chance(50), -1, -1);
    end
    wait_idle(8000, "lost entry beside returns");
    p_home_replay = 10;
    force_lost = 1'b0;
    check(n_lost_clean > clean_before && n_lost_dirty > dirty_before,
          "lost entry: expected a dropped clean line and a written back dirty line");
  endtask

  task automatic phase_reset();
    for (int round = 0; round < 6; round++) begin
      int waited;
      p_ready = (round % 2 == 0) ? 0 : 70;
      queue_take(MOVE_RELOCATE, 1'b1, 0, -1);
      queue_take(MOVE_RETURN, round % 3 == 0, 1, -1);
      waited = 0;
      while (waited < 400 && !((ph[0] == PH_WRITE || ph[1] == PH_WRITE || op_out[0] || op_out[1]) &&
                               take_q.size() == 0 && !claimed[0] && !claimed[1])) begin
        cycles(1);
        waited++;
      end
      cycles(rand_range(0, 4));

      // no bitmap update may touch the kept set between the reset and the check
      if (round % 3 == 0) p_bit = 0;
      apply_reset(rand_range(1, 4));
      p_ready = 70;
      cycles(5);

      // a bit left alone since the reset must read as set
      if (round % 3 == 0) begin
        int kept;
        kept = rand_range(0, LLC_SETS - 1);
        for (int set = 0; set < LLC_SETS; set++) if (set != kept) queue_bit(set, 1'b0);
        while (bit_q_set.size() > 0) cycles(1);
        cycles(2);
        queue_take(MOVE_RELOCATE, 1'b0, 0, (kept + 1) % LLC_SETS);
        wait_idle(3000, "reset value of the bitmap");
        check(last_place[0] == kept, $sformatf(
              "set %0d untouched since reset, the placement went to %0d", kept, last_place[0]));
        p_bit = 20;
      end
      p_retire = 8;
      random_moves(12, 60, "after reset");
      p_retire = 0;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    dump  = $test$plusargs("dump");
    $display("seed %0d, %0d sets in %0d groups", seed, LLC_SETS, GROUPS);
    void'($urandom(seed));
    cycle = 0;
    cfg = '0;
    cfg.incl = POLICY_RELOCATING;
    cfg.reloc_limit = 4'd3;
    rst_n = 1'b0;
    drive_idle();
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      grant_cycle[s] = -10;
      last_place[s]  = -1;
    end
    cycles(4);
    #2;
    rst_n = 1'b1;

    p_retire = 8;
    random_moves(150, 60, "random");
    p_retire = 0;
    phase_empty_bitmap();
    phase_fill();
    phase_limit();
    phase_replays();
    phase_full_home();
    phase_both_busy();
    phase_lost_entry();
    phase_reset();

    // sparse bitmap, the search crosses groups
    set_limit(rand_range(1, 6));
    p_bit = 0;
    clear_bitmap();
    for (int count = 0; count < 6; count++) queue_bit(rand_range(0, LLC_SETS - 1), 1'b1);
    p_bit_one = 1;
    p_bit = 10;
    random_moves(150, 70, "sparse bitmap");
    p_bit_one = 60;
    p_bit = 20;
    p_grant = 90;
    p_ready = 95;
    result_jitter = 0;
    p_retire = 8;
    random_moves(150, 50, "fast");

    covered("relocations", n_relocations, 100);
    covered("returns placed home", n_return_way, 20);
    covered("clean returns dropped", n_return_drop, 2);
    covered("dirty returns written back", n_return_wb, 2);
    covered("cancelled home placements", n_home_replay, 2);
    covered("drop placements", n_drop, 2);
    covered("PLACE_ANY placements", n_place_any, 20);
    covered("searches wrapping in the pointer's group", n_search_wrap, 5);
    if (GROUPS > 1) covered("searches leaving the pointer's group", n_group_cross, 5);
    covered("returns handed over for a drop", n_take_drop, 2);
    covered("resets", n_resets, 6);
    covered("pointer operations replayed", n_pointer_replay, 2);
    covered("clean lines dropped after a lost entry", n_lost_clean, 2);
    covered("dirty lines written back after a lost entry", n_lost_dirty, 2);
    covered("cleared ways replayed", n_clear_replay, 1);
    covered("bitmap fills", n_fills, 20);
    covered("retirements that leave clear bits alone", n_retire_adds, 6);
    covered("cycles with a relocation held", n_relocating, 1000);
    covered("cycles with returns alone", n_return_alone, 200);
    $display("relocations %0d, returns placed %0d dropped %0d written back %0d", n_relocations,
             n_return_way, n_return_drop, n_return_wb);
    $display("PLACE_ANY %0d, home replays %0d, drops %0d, wraps %0d, group crossings %0d",
             n_place_any, n_home_replay, n_drop, n_search_wrap, n_group_cross);
    $display("fills %0d, retirements without a fill %0d, cycles with a relocation held %0d",
             n_fills, n_retire_adds, n_relocating);
    $display("resets %0d, longest move %0d cycles, longest time owed by the unit in a move %0d",
             n_resets, longest_move, longest_own);
    $display("%0d cycles in all", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("seed %0d cycle %0d: FAIL watchdog", seed, cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

endmodule

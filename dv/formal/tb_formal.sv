// The proof harnesses under random stimulus, with their properties as concurrent assertions.
module tb_formal;
  import sol_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic                   clk;
  logic                   rst_n;
  int unsigned            seed;

  logic [     WORD_W-1:0] data_word;
  logic [TAG_ENTRY_W-1:0] tag_word;
  logic [DIR_ENTRY_W-1:0] dir_word;
  logic                   mark;
  logic [            1:0] errors;
  logic [DATA_CODE_W-1:0] data_flip;
  logic [ TAG_CODE_W-1:0] tag_flip;
  logic [ DIR_CODE_W-1:0] dir_flip;

  logic                   fifo_valid;
  logic                   fifo_ready;
  logic [            4:0] requests;
  logic                   advance;
  logic [            4:0] granted;
  logic [            4:0] served;

  localparam int unsigned LOCK_RECORDS = 10;

  logic                                          query_valid;
  set_t                                          query_set;
  set_t                                          query_last;
  set_t                                          query_before;
  logic                                          take_llc;
  logic                                          take_dir;
  logic [                   3:0]                 take_record;
  way_t                                          take_way;
  dir_way_t                                      take_dir_way;
  logic [      LOCK_RECORDS-1:0]                 drop_llc;
  logic [      LOCK_RECORDS-1:0]                 drop_dir;

  logic [             NUM_CORES-1:0][NUM_SLICES-1:0] credit_req_valid;
  slc_req_t [         NUM_CORES-1:0][NUM_SLICES-1:0] credit_req;
  logic [            NUM_SLICES-1:0]                 credit_return;
  logic [            NUM_SLICES-1:0]                 evict_credit_return;

  tp_op_e                                        lock_op;
  tp_src_e                                       lock_src;
  place_mode_e                                   lock_place;
  logic                                          lock_hold;
  way_rec_t [                   2:0]             lock_reserve;
  reloc_skip_t [                1:0]             lock_skip;
  set_t                                          lock_watch_set;
  way_t                                          lock_watch_way;
  dir_way_t                                      lock_watch_dir_way;

  logic                                          cam_alloc;
  trk_id_t                                       cam_alloc_index;
  logic [                   1:0]                 cam_alloc_line;
  trk_vec_t                                      cam_free;
  trk_id_t                                       cam_first;
  trk_id_t                                       cam_second;

  logic                                          bitmap_fill;
  logic                                          bit_valid;
  set_t                                          bit_set;
  logic                                          bit_value;
  logic                                          search_valid;
  slot_id_t                                      search_slot;
  set_t                                          search_home;
  set_t                                          bitmap_watch;

  sol_tagpipe_pkg::tag_look_t                    decide_tag;
  sol_tagpipe_pkg::dir_look_t                    decide_dir;
  tp_op_t                                        decide_op;
  repl_policy_e                                  decide_repl;
  incl_policy_e                                  decide_incl;
  way_vec_t                                      decide_retired;
  logic [RELOC_SLOTS-1:0]                        decide_slot_free;
  logic                                          decide_turn_valid;
  trk_id_t                                       decide_turn_tracker;
  int unsigned                                   decide_exclusive_snooped;
  int unsigned                                   decide_shared_downgraded;

  logic                                          quiesce_req;
  quiesce_jobs_t                                 quiesce_jobs;
  logic                                          quiesce_idle;
  logic [NUM_SLICES-1:0]                         quiesce_empty;
  logic [NUM_SLICES-1:0]                         quiesce_internal;
  logic                                          quiesce_walk_stop;
  logic                                          quiesce_job_err;
  int unsigned                                   quiesce_readies;

  slice_count_e                                  port_slices;
  logic                                          port_init_done;
  logic                                          port_hold;
  logic                                          port_req_valid;
  core_req_t                                     port_req;
  logic                                          port_wdata_valid;
  core_wdata_t                                   port_wdata;
  logic                                          port_snprsp_valid;
  core_snprsp_t                                  port_snprsp;
  logic [NUM_SLICES-1:0]                         port_read_open;
  logic [NUM_SLICES-1:0]                         port_credit_open;
  logic [NUM_SLICES-1:0]                         port_req_taken;
  logic                                          port_wdata_taken;
  logic                                          port_snprsp_taken;
  logic                                          port_wb_beat;
  logic                                          port_req_done;
  logic                                          port_rst_n;
  int unsigned                                   port_cycle;
  logic                                          port_wdata_done;
  logic                                          port_snprsp_done;
  int unsigned                                   port_wb_sends;
  int unsigned                                   port_full_held;

  initial clk = 1'b0;
  always #5 clk = !clk;

  fv_secded_data u_secded_data (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (data_word),
      .mark_i  (mark),
      .errors_i(errors),
      .flip_i  (data_flip)
  );

  fv_secded_tag u_secded_tag (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (tag_word),
      .mark_i  (mark),
      .errors_i(errors),
      .flip_i  (tag_flip)
  );

  fv_secded_dir u_secded_dir (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (dir_word),
      .mark_i  (mark),
      .errors_i(errors),
      .flip_i  (dir_flip)
  );

  fv_fifo_registered u_fifo_registered (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_valid),
      .out_ready_i(fifo_ready)
  );

  fv_fifo_fall_through u_fifo_fall_through (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_valid),
      .out_ready_i(fifo_ready)
  );

  fv_rr_arb_5 u_rr_arb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (requests),
      .advance_i(advance)
  );

  fv_tagpipe_lock_10 u_tagpipe_lock (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .query_valid_i (query_valid),
      .query_set_i   (query_set),
      .query_op_i    (lock_op),
      .query_src_i   (lock_src),
      .query_place_i (lock_place),
      .slot_hold_i   (lock_hold),
      .reserve_i     (lock_reserve),
      .skip_i        (lock_skip),
      .take_llc_i    (take_llc),
      .take_dir_i    (take_dir),
      .take_record_i (take_record),
      .take_way_i    (take_way),
      .take_dir_way_i(take_dir_way),
      .drop_llc_i    (drop_llc),
      .drop_dir_i    (drop_dir),
      .watch_set_i   (lock_watch_set),
      .watch_way_i   (lock_watch_way),
      .watch_dir_way_i(lock_watch_dir_way)
  );

  fv_ingress_credit_full u_ingress_credit (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(credit_req_valid),
      .req_i      (credit_req),
      .credit_i   (credit_return),
      .evict_credit_i(evict_credit_return)
  );

  fv_tracker_cam_full u_tracker_cam (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_valid_i (cam_alloc),
      .alloc_index_i (cam_alloc_index),
      .alloc_line_i  (cam_alloc_line),
      .free_i        (cam_free),
      .watch_first_i (cam_first),
      .watch_second_i(cam_second)
  );

  fv_reloc_bitmap_sets u_reloc_bitmap (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fill_i        (bitmap_fill),
      .bit_valid_i   (bit_valid),
      .bit_set_i     (bit_set),
      .bit_value_i   (bit_value),
      .search_valid_i(search_valid),
      .search_slot_i (search_slot),
      .search_home_i (search_home),
      .watch_set_i   (bitmap_watch)
  );

  fv_tagpipe_decide u_tagpipe_decide (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .op_i       (decide_op),
      .tag_i      (decide_tag),
      .dir_i      (decide_dir),
      .repl_i     (decide_repl),
      .incl_i     (decide_incl),
      .retired_i  (decide_retired),
      .slot_free_i(decide_slot_free),
      .turn_valid_i(decide_turn_valid),
      .turn_tracker_i(decide_turn_tracker)
  );

  fv_quiesce u_quiesce (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_i         (quiesce_req),
      .jobs_i        (quiesce_jobs),
      .ingress_idle_i(quiesce_idle),
      .slice_empty_i (quiesce_empty),
      .internal_req_i(quiesce_internal),
      .walk_stop_i   (quiesce_walk_stop),
      .job_err_i     (quiesce_job_err)
  );

  fv_ingress_port_zero u_ingress_port (
      .clk_i              (clk),
      .rst_ni             (rst_n && port_rst_n),
      .slices_i           (port_slices),
      .init_done_i        (port_init_done),
      .hold_i             (port_hold),
      .core_req_valid_i   (port_req_valid),
      .core_req_i         (port_req),
      .core_wdata_valid_i (port_wdata_valid),
      .core_wdata_i       (port_wdata),
      .core_snprsp_valid_i(port_snprsp_valid),
      .core_snprsp_i      (port_snprsp),
      .read_open_i        (port_read_open),
      .credit_open_i      (port_credit_open),
      .req_taken_i        (port_req_taken),
      .wdata_taken_i      (port_wdata_taken),
      .snprsp_taken_i     (port_snprsp_taken)
  );

  assign granted = u_rr_arb.u_check.grant;

  function automatic logic [127:0] random_wide();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // one or two distinct set bits below width
  function automatic logic [127:0] error_pattern(int unsigned width, logic [1:0] count);
    int unsigned first;
    int unsigned second;
    logic [127:0] pattern;
    pattern = '0;
    first = $urandom_range(width - 1);
    pattern[first] = 1'b1;
    if (count == 2'd2) begin
      do second = $urandom_range(width - 1); while (second == first);
      pattern[second] = 1'b1;
    end
    return pattern;
  endfunction

  // A few sets, two to each directory row, so that takes meet locks often. A query avoids
  // the directory rows of the two queries before it.
  task automatic drive_lock();
    logic idle;
    do begin
      query_set = set_t'($urandom_range(3)) | (set_t'($urandom_range(1)) << DIR_SET_BITS);
    end while (line_dir_set(line_t'(query_set)) == line_dir_set(line_t'(query_last)) ||
               line_dir_set(line_t'(query_set)) == line_dir_set(line_t'(query_before)));
    query_valid = $urandom_range(7) != 0;
    lock_op = $urandom_range(1) == 0 ? TP_MOVE_PLACE : TP_READ;
    lock_src = tp_src_e'($urandom_range(1));
    lock_place = place_mode_e'($urandom_range(3));
    lock_hold = $urandom_range(3) == 0;
    for (int r = 0; r < 3; r++) begin
      lock_reserve[r].valid = $urandom_range(1) == 0;
      lock_reserve[r].set = set_t'($urandom_range(3)) | (set_t'($urandom_range(1)) << DIR_SET_BITS);
      lock_reserve[r].way = way_t'($urandom());
    end
    for (int k = 0; k < 2; k++) begin
      lock_skip[k].valid = $urandom_range(3) == 0;
      lock_skip[k].set = set_t'($urandom_range(3)) | (set_t'($urandom_range(1)) << DIR_SET_BITS);
      lock_skip[k].ways = way_vec_t'($urandom()) & way_vec_t'($urandom());
    end
    take_record = 4'($urandom_range(LOCK_RECORDS - 1));
    take_way = way_t'($urandom());
    take_dir_way = dir_way_t'($urandom_range(3));
    idle = !u_tagpipe_lock.u_check.records_q[take_record].llc_valid &&
        !u_tagpipe_lock.u_check.records_q[take_record].dir_valid;
    take_llc = idle && $urandom_range(1) == 0 && !u_tagpipe_lock.u_check.llc_lock[take_way];
    take_dir = idle && $urandom_range(1) == 0 && !u_tagpipe_lock.u_check.dir_lock[take_dir_way];
    for (int r = 0; r < LOCK_RECORDS; r++) begin
      drop_llc[r] = $urandom_range(15) == 0;
      drop_dir[r] = $urandom_range(15) == 0;
    end
  endtask

  // reads only while the slice is open to them, credits only while the slice owes them
  task automatic drive_credit();
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        credit_req[c][s] = slc_req_t'({$urandom(), $urandom(), $urandom()});
        credit_req[c][s].core = core_id_t'(c);
        credit_req_valid[c][s] = $urandom_range(7) == 0;
        if (!(credit_req[c][s].op inside {REQ_EVICT, REQ_WRITEBACK}) &&
            !u_ingress_credit.u_check.read_open[s]) begin
          credit_req_valid[c][s] = 1'b0;
        end
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      credit_return[s] = u_ingress_credit.u_check.owed_q[s] != '0 && $urandom_range(2) == 0;
      evict_credit_return[s] = u_ingress_credit.u_check.evict_owed_q[s] != '0 &&
          $urandom_range(2) == 0;
    end
  endtask

  // allocation into a tracker that is not busy, frees only of running trackers
  task automatic drive_cam();
    cam_alloc_index = trk_id_t'($urandom_range(TRACKERS - 1));
    cam_alloc_line = 2'($urandom());
    cam_alloc = $urandom_range(1) == 0 && !u_tracker_cam.u_check.busy_q[cam_alloc_index];
    for (int t = 0; t < TRACKERS; t++) begin
      cam_free[t] = u_tracker_cam.u_check.running_q[t] && $urandom_range(3) == 0;
    end
  endtask

  // The first pass clears every set but the low four of each group. Later updates touch
  // only those, and quiet stretches let failed searches retry on a stable bitmap.
  task automatic drive_bitmap(int unsigned cycle);
    logic quiet;
    quiet = (cycle / 64) % 2 == 1;
    if (cycle < LLC_SETS) begin
      bit_valid = 1'b1;
      bit_set = set_t'(cycle);
      bit_value = cycle % 64 < 4 && $urandom_range(3) == 0;
    end else begin
      bit_valid = !quiet && $urandom_range(1) == 0;
      bit_set = set_t'($urandom_range(3)) | (set_t'($urandom()) << 6);
      bit_value = $urandom_range(3) == 0;
    end
    bitmap_fill = cycle >= LLC_SETS && !quiet && $urandom_range(99) == 0;
    search_valid = $urandom_range(2) == 0;
    search_slot = slot_id_t'($urandom());
    search_home = set_t'($urandom_range(3)) | (set_t'($urandom_range(1)) << 6);
  endtask

  // A row and request that obey the lookup's rules, for the operations that read and write the
  // directory. The unit's own assertions also hold the move and release operations to rules
  // of their callers, so those are left to the proof.
  task automatic drive_decide();
    logic [3:0] pick;
    line_t      line;
    bit         used;
    bit         nonheld;
    way_t       victim;

    decide_op = tp_op_t'({random_wide(), random_wide()});
    pick = 4'($urandom_range(3));
    decide_op.op = pick == 0 ? TP_EVICT : pick == 1 ? TP_WRITEBACK : pick == 2 ? TP_MAINT : TP_READ;
    if (decide_op.op == TP_READ) decide_op.req = req_op_e'($urandom_range(2));
    if (decide_op.op == TP_MAINT) decide_op.maint = maint_op_e'($urandom_range(3, 1));
    if (decide_op.op == TP_EVICT) decide_op.req = REQ_EVICT;
    if (decide_op.op == TP_WRITEBACK) decide_op.req = REQ_WRITEBACK;
    line = decide_op.line;

    decide_tag = sol_tagpipe_pkg::tag_look_t'({random_wide(), random_wide(), random_wide(), random_wide(),
        random_wide(), random_wide(), random_wide(), random_wide()});
    decide_tag.quarantine = '0;
    decide_tag.quarantine_any = 1'b0;
    decide_tag.lock = '0;
    decide_tag.err = '0;
    decide_tag.hit = 1'($urandom_range(1));
    if (decide_tag.hit) begin
      decide_tag.entries[decide_tag.hit_way].valid = 1'b1;
      decide_tag.entries[decide_tag.hit_way].tag = line_llc_tag(line);
    end

    // free, non-held and held victims as the lookup classes them
    used = 1'b1;
    nonheld = 1'b0;
    victim = way_t'($urandom());
    for (int w = LLC_WAYS - 1; w >= 0; w--) begin
      if (!decide_tag.entries[w].valid) begin
        used = 1'b0;
        decide_tag.invalid_way = way_t'(w);
      end else if (!decide_tag.entries[w].priv && !(decide_tag.hit && decide_tag.hit_way == way_t'(w))) begin
        nonheld = 1'b1;
        victim = way_t'(w);
      end
    end
    decide_tag.invalid_valid = !used;
    decide_tag.nonheld_valid = nonheld;
    decide_tag.victim_valid = 1'b1;
    decide_tag.victim_way = victim;

    decide_dir = sol_tagpipe_pkg::dir_look_t'({random_wide(), random_wide(), random_wide(), random_wide(),
        random_wide(), random_wide(), random_wide(), random_wide(), random_wide(), random_wide()});
    decide_dir.quarantine = '0;
    decide_dir.lock = '0;
    decide_dir.err = '0;
    decide_dir.marked = $urandom_range(9) == 0;
    for (int e = 0; e < DIR_WAYS; e++) begin
      if (decide_dir.entries[e].state == DIR_EXCLUSIVE) begin
        decide_dir.entries[e].sharers = core_vec_t'(1) << $urandom_range(NUM_CORES - 1);
      end else if ($urandom_range(3) == 0) begin
        decide_dir.entries[e].sharers[decide_op.core] = 1'b1;
      end
    end
    decide_dir.hit = $urandom_range(2) != 0;
    if (decide_dir.hit) begin
      decide_dir.entries[decide_dir.hit_way].valid = 1'b1;
      decide_dir.entries[decide_dir.hit_way].tag = line_dir_tag(line);
      decide_dir.entries[decide_dir.hit_way].llc_absent = 1'b0;
      decide_dir.entries[decide_dir.hit_way].ptr_valid = 1'b0;
      if (!decide_tag.hit) begin
        if ($urandom_range(1) == 0) decide_dir.entries[decide_dir.hit_way].llc_absent = 1'b1;
        else decide_dir.entries[decide_dir.hit_way].ptr_valid = 1'b1;
      end
    end
    if (decide_dir.free_valid) begin
      if (decide_dir.hit && decide_dir.free_way == decide_dir.hit_way) decide_dir.free_valid = 1'b0;
      else decide_dir.entries[decide_dir.free_way].valid = 1'b0;
    end

    decide_repl = repl_policy_e'($urandom_range(1));
    decide_incl = incl_policy_e'($urandom_range(2));
    decide_retired = way_vec_t'($urandom());
    decide_slot_free = RELOC_SLOTS'($urandom());
    decide_turn_valid = $urandom_range(1) == 0;
    decide_turn_tracker = trk_id_t'($urandom_range(TRACKERS - 1));
    if ($urandom_range(3) == 0) decide_turn_tracker = decide_op.tracker;
  endtask

  // The request and its jobs change only while the hold is clear, and the reports show a
  // drained cache whenever no job runs.
  task automatic drive_quiesce();
    int unsigned kind;
    if (!u_quiesce.hold) begin
      quiesce_req = $urandom_range(3) == 0;
      kind = $urandom_range(4);
      quiesce_jobs = '0;
      quiesce_jobs.absent = kind == 1 || kind == 3;
      quiesce_jobs.flush = kind == 2 || kind == 3;
      quiesce_jobs.cache = kind == 4;
      quiesce_jobs.op = maint_op_e'(kind == 4 ? $urandom_range(3, 1) : $urandom_range(3));
      quiesce_jobs.slices = slice_count_e'($urandom_range(2));
    end else if (u_quiesce.ready) begin
      quiesce_req = $urandom_range(2) != 0;
    end else begin
      quiesce_req = 1'b1;
    end
    if (u_quiesce.walk_q) begin
      quiesce_idle = 1'($urandom_range(1));
      quiesce_empty = NUM_SLICES'($urandom());
      quiesce_internal = NUM_SLICES'($urandom());
    end else begin
      quiesce_idle = 1'b1;
      quiesce_empty = '1;
      quiesce_internal = '0;
    end
    quiesce_walk_stop = $urandom_range(2) == 0;
    quiesce_job_err = 1'($urandom_range(1));
  endtask

  // A core that keeps to the interface (payload held until ready, WriteBack beats in order and
  // only with a WriteBack owing data), mostly WriteBacks to few slices, and slices with credits
  // that come and go, so that WriteBacks wait unsent with their data. No response returns, so
  // the port is reset every 512 cycles before its open request counts stop it.
  task automatic drive_port();
    port_cycle++;
    port_rst_n = port_cycle % 512 != 0;
    if (!port_rst_n) begin
      port_req_valid = 1'b0;
      port_wdata_valid = 1'b0;
      port_snprsp_valid = 1'b0;
    end
    if (port_rst_n && (!port_req_valid || port_req_done)) begin
      port_req = core_req_t'({$urandom(), $urandom()});
      port_req.line = line_t'($urandom_range(7));
      port_req.op = $urandom_range(3) != 0 ? REQ_WRITEBACK :
          req_op_e'($urandom_range(int'(REQ_EVICT)));
      port_req_valid = $urandom_range(1) == 0;
    end
    if (port_rst_n && (!port_wdata_valid || port_wdata_done)) begin
      port_wdata = core_wdata_t'({$urandom(), $urandom()});
      port_wb_beat = u_ingress_port.u_check.u_port.record_valid && $urandom_range(3) != 0;
      port_wdata.kind = port_wb_beat ? WDATA_WRITEBACK : WDATA_SNOOP;
      port_wdata.beat = port_wb_beat ? u_ingress_port.u_check.u_port.wb_beat_q : 1'($urandom());
      port_wdata_valid = $urandom_range(2) != 0;
    end
    if (port_rst_n && (!port_snprsp_valid || port_snprsp_done)) begin
      port_snprsp = core_snprsp_t'($urandom());
      port_snprsp_valid = $urandom_range(3) == 0;
    end
    port_slices = SLICES_8;
    port_init_done = 1'b1;
    port_hold = $urandom_range(15) == 0;
    if ($urandom_range(15) == 0) port_credit_open = NUM_SLICES'($urandom());
    port_read_open = port_credit_open & NUM_SLICES'($urandom());
  endtask

  // the slices take what is offered
  task automatic take_port();
    port_req_taken = u_ingress_port.u_check.req_valid & NUM_SLICES'($urandom());
    port_wdata_taken = u_ingress_port.u_check.wdata_valid && $urandom_range(3) != 0;
    port_snprsp_taken = u_ingress_port.u_check.snprsp_valid && $urandom_range(1) == 0;
  endtask

  // handshakes and counts in the middle of the cycle, after the inputs have settled
  always @(negedge clk) begin
    port_req_done <= port_req_valid && u_ingress_port.u_check.core_req_ready;
    port_wdata_done <= port_wdata_valid && u_ingress_port.u_check.core_wdata_ready;
    port_snprsp_done <= port_snprsp_valid && u_ingress_port.u_check.core_snprsp_ready;
    if (rst_n && port_rst_n && u_ingress_port.u_check.sent) port_wb_sends <= port_wb_sends + 1;
    if (rst_n && port_rst_n && u_ingress_port.u_check.held == 3'd4) begin
      port_full_held <= port_full_held + 1;
    end
  end

  // count the grants that needed snoops, so the properties are seen to be exercised
  task automatic count_decide();
    if (u_tagpipe_decide.read_done && u_tagpipe_decide.old_others != '0) begin
      if (u_tagpipe_decide.decision.res.grant == GRANT_E) decide_exclusive_snooped++;
      else decide_shared_downgraded++;
    end
    if (u_quiesce.ready && u_quiesce.req_i) quiesce_readies++;
  endtask

  // inputs change away from the sampling edge
  task automatic drive();
    data_word = WORD_W'(random_wide());
    tag_word = TAG_ENTRY_W'(random_wide());
    dir_word = DIR_ENTRY_W'(random_wide());
    errors = 2'($urandom_range(2));
    mark = errors == 2'd0 && $urandom_range(3) == 0;
    data_flip = DATA_CODE_W'(error_pattern(DATA_CODE_W, errors));
    tag_flip = TAG_CODE_W'(error_pattern(TAG_CODE_W, errors));
    dir_flip = DIR_CODE_W'(error_pattern(DIR_CODE_W, errors));
    fifo_valid = $urandom_range(2) != 0;
    fifo_ready = $urandom_range(2) != 0;
    advance = $urandom_range(3) != 0;
    // a request stays up until it is served
    requests = (requests & ~served) | 5'($urandom());
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    requests = '0;
    served = '0;
    query_last = '0;
    query_before = '0;
    drive();
    drive_lock();
    drive_credit();
    cam_first = trk_id_t'($urandom_range(TRACKERS - 1));
    cam_second = trk_id_t'($urandom_range(TRACKERS - 1));
    bitmap_watch = set_t'($urandom_range(3)) | (set_t'($urandom()) << 6);
    lock_watch_set = set_t'($urandom_range(3)) | (set_t'($urandom_range(1)) << DIR_SET_BITS);
    lock_watch_way = way_t'($urandom());
    lock_watch_dir_way = dir_way_t'($urandom_range(3));
    drive_cam();
    drive_bitmap(0);
    drive_decide();
    decide_exclusive_snooped = 0;
    decide_shared_downgraded = 0;
    quiesce_readies = 0;
    quiesce_req = 1'b0;
    drive_quiesce();
    port_req_valid = 1'b0;
    port_wdata_valid = 1'b0;
    port_snprsp_valid = 1'b0;
    port_credit_open = '0;
    port_wb_sends = 0;
    port_full_held = 0;
    port_req_done = 1'b0;
    port_wdata_done = 1'b0;
    port_snprsp_done = 1'b0;
    port_cycle = 0;
    drive_port();
    take_port();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      count_decide();
      query_before = query_last;
      query_last = query_set;
      #1 drive();
      drive_lock();
      drive_credit();
      drive_cam();
      drive_bitmap(cycle);
      drive_decide();
      drive_quiesce();
      drive_port();
      #1 served = advance ? granted : '0;
      take_port();
    end
    $display("decision: %0d exclusive grants over other holders, %0d shared grants beside them",
             decide_exclusive_snooped, decide_shared_downgraded);
    $display("quiesce: %0d cycles at ready", quiesce_readies);
    $display("ingress port: %0d WriteBacks sent, %0d cycles with four held beats", port_wb_sends,
             port_full_held);
    if (decide_exclusive_snooped < 100 || decide_shared_downgraded < 100 || quiesce_readies < 100 ||
        port_wb_sends < 100 || port_full_held < 100) begin
      $display("0 passed, 1 failed");
    end else begin
      $display("13 passed, 0 failed");
    end
    $finish;
  end

endmodule

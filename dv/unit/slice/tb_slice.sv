module tb_slice;

  import sol_pkg::*;

  localparam int unsigned SLICE = 3;
  localparam int unsigned MAX_LINES = 96;
  localparam int unsigned TXNS = 64;
  localparam int unsigned LINE_BITS = BEATS * BEAT_W;

  // the ingress adds two cycles before req_i and one after rdata_o
  localparam int unsigned PORT_CYCLES = 3;
  localparam int unsigned HIT_TARGET = 16;

  typedef logic [LINE_BITS-1:0] line_data_t;

  // clock and dut

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  cfg_t                          cfg;
  logic                          idle;
  logic                          empty;
  logic                          init_done;
  logic                          req_valid;
  slc_req_t                      req;
  logic                          credit;
  logic                          evict_credit;
  logic                          wdata_valid;
  slc_wdata_t                    wdata;
  logic                          snprsp_valid;
  slc_snprsp_t                   snprsp;
  trk_vec_t                      deliver;
  core_vec_t                     rdata_offer;
  slc_grant_t                    rdata_grant;
  logic                          rdata_valid;
  slc_rdata_t                    rdata;
  core_vec_t                     rsp_offer;
  slc_grant_t                    rsp_grant;
  logic                          rsp_valid;
  slc_rsp_t                      rsp;
  core_vec_t                     snp_offer;
  slc_grant_t                    snp_grant;
  logic                          snp_valid;
  core_snp_t                     snp;
  logic                          awvalid;
  logic                          awready;
  axi_ax_t                       aw;
  logic                          wvalid;
  logic                          wready;
  axi_w_t                        w;
  logic                          bvalid;
  logic                          bready;
  axi_b_t                        b;
  logic                          arvalid;
  logic                          arready;
  axi_ax_t                       ar;
  logic                          rvalid;
  logic                          rready;
  axi_r_t                        r;
  slc_event_t                    event_out;
  err_rec_t    [ERR_SOURCES-1:0] err;
  logic                          maint_ready;
  logic                          maint_done;
  maint_count_t                  maint_count;
  logic                          maint_err;
  logic                          walk_grant;
  logic                          walk_res_valid;
  // the walker result, the walk's share and the mark and relocation reports are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  tp_res_t                       walk_res;
  logic [1:0]                    walk_spend;
  logic                          marked;
  logic                          relocating;
  /* verilator lint_on UNUSEDSIGNAL */

  sol_slice dut (
      .clk_i          (clk),
      .slice_id_i     (slice_id_t'(SLICE)),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .quiesce_i      (1'b0),
      .idle_o         (idle),
      .empty_o        (empty),
      .marked_o       (marked),
      .relocating_o   (relocating),
      .job_cache_i    (1'b0),
      .marks_clear_i  (1'b0),
      .init_done_o    (init_done),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .credit_o       (credit),
      .evict_credit_o (evict_credit),
      .wdata_valid_i  (wdata_valid),
      .wdata_i        (wdata),
      .snprsp_valid_i (snprsp_valid),
      .snprsp_i       (snprsp),
      .deliver_i      (deliver),
      .maint_valid_i  (1'b0),
      .maint_i        ('0),
      .maint_lend_i   (1'b0),
      .maint_ready_o  (maint_ready),
      .maint_done_o   (maint_done),
      .maint_count_o  (maint_count),
      .maint_err_o    (maint_err),
      .walk_valid_i   (1'b0),
      .walk_i         ('0),
      .walk_urgent_i  (1'b0),
      .walk_grant_o   (walk_grant),
      .walk_res_valid_o(walk_res_valid),
      .walk_res_o     (walk_res),
      .walk_spend_o   (walk_spend),
      .rdata_offer_o  (rdata_offer),
      .rdata_grant_i  (rdata_grant),
      .rdata_valid_o  (rdata_valid),
      .rdata_o        (rdata),
      .rsp_offer_o    (rsp_offer),
      .rsp_grant_i    (rsp_grant),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .snp_offer_o    (snp_offer),
      .snp_grant_i    (snp_grant),
      .snp_valid_o    (snp_valid),
      .snp_o          (snp),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_aw_o     (aw),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_w_o      (w),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_b_i      (b),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_ar_o     (ar),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_r_i      (r),
      .event_o        (event_out),
      .err_o          (err)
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

  // no internal request is sent here, so the maintenance outputs stay quiet
  always @(posedge clk) begin
    if (rst_n && (maint_ready || maint_done || maint_count != '0 || maint_err || walk_grant || walk_res_valid)) begin
      check(1'b0, "maintenance handshake or completion without an internal request");
    end
  end

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // traffic knobs, chosen from the seed

  int unsigned line_count;
  int unsigned store_percent;
  int unsigned read_error_percent;
  int unsigned snoop_delay;
  int unsigned snoop_timeout;
  bit          traffic;

  // reference: the latest value of every line and what every core holds

  typedef enum int {
    C_I,
    C_S,
    C_E,
    C_M
  } cstate_e;

  typedef enum int {
    P_NONE,
    P_READ_SHARED,
    P_READ_UNIQUE,
    P_UPGRADE,
    P_EVICT,
    P_WRITEBACK
  } pend_e;

  line_t       lines           [MAX_LINES];
  line_data_t  latest          [MAX_LINES];
  cstate_e     state           [NUM_CORES] [MAX_LINES];
  pend_e       pend            [NUM_CORES] [MAX_LINES];
  int unsigned pend_cycle      [NUM_CORES] [MAX_LINES];
  line_data_t  held            [NUM_CORES] [MAX_LINES];
  int unsigned txn_line        [NUM_CORES] [     TXNS];
  bit          txn_busy        [NUM_CORES] [     TXNS];
  int unsigned req_cycle       [NUM_CORES] [     TXNS];
  int unsigned version;

  int unsigned data_responses;
  int unsigned err_responses;
  int unsigned dataless_grants;
  int unsigned acks;
  int unsigned snoops;
  int unsigned dirty_answers;
  int unsigned timeouts;
  int unsigned hits;
  int unsigned misses;
  int unsigned incl_victims;
  int unsigned dir_victims;
  int unsigned relocations;
  int unsigned axi_reads;
  int unsigned axi_writes;

  // a directory entry lost on the move: after it every core may be snooped for a line it lacks
  bit          unheld_allowed;
  bit          dir_ue_allowed;
  int unsigned n_lost_moves;
  int unsigned n_move_ons;
  part_t       issue_part;
  err_rec_t    dir_ue_seen     [$];

  // memory holds the line address in every word, a store adds the core and a version
  function automatic line_data_t initial_value(line_t line);
    line_data_t value;
    for (int k = 0; k < LINE_BITS / WORD_W; k++) begin
      value[k*WORD_W+:WORD_W] = {line, 22'(k)};
    end
    return value;
  endfunction

  function automatic line_data_t store_value(line_t line, core_id_t core);
    line_data_t value;
    version++;
    for (int k = 0; k < LINE_BITS / WORD_W; k++) begin
      value[k*WORD_W+:WORD_W] = {line, 22'(k)} ^ {20'(0), core, version, 8'(k)};
    end
    return value;
  endfunction

  function automatic int unsigned index_of(line_t line);
    for (int unsigned i = 0; i < line_count; i++) begin
      if (lines[i] == line) return i;
    end
    check(1'b0, $sformatf("line %h is not under test", line));
    return 0;
  endfunction

  function automatic int free_txn(core_id_t core);
    for (int k = 0; k < TXNS; k++) begin
      if (!txn_busy[core][k]) return k;
    end
    return -1;
  endfunction

  function automatic bit any_pending();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned i = 0; i < line_count; i++) begin
        if (pend[c][i] != P_NONE) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // queues between the core models and the slice

  typedef struct {
    slc_snprsp_t answer;
    bit          dirty;
    line_data_t  data;
  } answer_t;

  typedef struct {
    core_snp_t   snoop;
    int unsigned due;
  } snoop_t;

  typedef struct {
    bit          data;
    trk_id_t     tracker;
    core_id_t    core;
    slc_rdata_t  beat0;
    slc_rdata_t  beat1;
    slc_rsp_t    rsp;
    int unsigned due;
  } arrival_t;

  slc_req_t    req_queue   [        $];
  slc_wdata_t  wdata_queue [NUM_CORES] [$];
  int unsigned wdata_due   [NUM_CORES] [$];
  answer_t     answer_queue[        $];
  snoop_t      snoop_queue [NUM_CORES] [$];
  arrival_t    arrivals    [        $];

  // core model

  task automatic issue(core_id_t core, int unsigned index, req_op_e op);
    slc_req_t q;
    int       txn;
    txn = free_txn(core);
    if (txn < 0) return;
    q.core = core;
    q.op   = op;
    q.line = lines[index];
    q.txn  = txn_t'(txn);
    q.part = issue_part;
    q.evict_credit = 1'b0;
    unique case (op)
      REQ_READ_SHARED: pend[core][index] = P_READ_SHARED;
      REQ_READ_UNIQUE: pend[core][index] = P_READ_UNIQUE;
      REQ_UPGRADE:     pend[core][index] = P_UPGRADE;
      REQ_EVICT: begin
        pend[core][index]  = P_EVICT;
        state[core][index] = C_I;
      end
      default: begin
        pend[core][index]  = P_WRITEBACK;
        state[core][index] = C_I;
      end
    endcase
    txn_busy[core][txn] = 1'b1;
    txn_line[core][txn] = index;
    pend_cycle[core][index] = cycle;
    req_queue.push_back(q);
  endtask

  task automatic core_step();
    core_id_t    core;
    int unsigned index;
    core  = core_id_t'(rand_range(0, NUM_CORES - 1));
    index = rand_range(0, line_count - 1);
    if (pend[core][index] != P_NONE) return;
    unique case (state[core][index])
      C_I:     issue(core, index, chance(50) ? REQ_READ_SHARED : REQ_READ_UNIQUE);
      C_S:     issue(core, index, chance(50) ? REQ_UPGRADE : REQ_EVICT);
      C_E: begin
        if (chance(25)) begin
          held[core][index]  = store_value(lines[index], core);
          latest[index]      = held[core][index];
          state[core][index] = C_M;
        end else begin
          issue(core, index, REQ_EVICT);
        end
      end
      default: issue(core, index, REQ_WRITEBACK);
    endcase
  endtask

  task automatic accept_data(arrival_t a);
    txn_t        txn;
    int unsigned index;
    core_id_t    core;
    line_data_t  value;
    core  = a.core;
    txn   = a.beat0.beat.txn;
    value = {a.beat1.beat.data, a.beat0.beat.data};
    if (!txn_busy[core][txn]) begin
      check(1'b0, $sformatf("data response for idle txn %0d of core %0d", txn, core));
      return;
    end
    index = txn_line[core][txn];
    check(pend[core][index] inside {P_READ_SHARED, P_READ_UNIQUE, P_UPGRADE}, $sformatf(
          "data response to core %0d without a read of line %0d", core, index));
    check(a.beat0.beat.err == a.beat1.beat.err && a.beat0.beat.state == a.beat1.beat.state,
          "beats of one response differ in err or state");
    if (a.beat0.beat.err) begin
      check(read_error_percent != 0, $sformatf("error response to core %0d line %0d", core, index));
      check(a.beat0.beat.poison == '1 && a.beat1.beat.poison == '1,
            "error response not fully poisoned");
      state[core][index] = C_I;
      err_responses++;
    end else begin
      check(value == latest[index], $sformatf(
            "core %0d line %0d read %h, latest %h", core, index, value[63:0], latest[index][63:0]));
      check(a.beat0.beat.poison == '0 && a.beat1.beat.poison == '0, "poisoned data response");
      if (a.beat0.beat.state == GRANT_E) begin
        for (int unsigned o = 0; o < NUM_CORES; o++) begin
          if (o != int'(core)) begin
            check(state[o][index] == C_I, $sformatf(
                  "E to core %0d while core %0d holds line %0d", core, o, index));
          end
        end
        state[core][index] = C_E;
      end else begin
        check(pend[core][index] == P_READ_SHARED, "S granted to a unique request");
        for (int unsigned o = 0; o < NUM_CORES; o++) begin
          check(!(state[o][index] inside {C_E, C_M}), $sformatf(
                "S to core %0d while core %0d owns line %0d", core, o, index));
        end
        state[core][index] = C_S;
      end
      held[core][index] = value;
      if (state[core][index] == C_E && store_percent != 0 && chance(store_percent)) begin
        held[core][index]  = store_value(lines[index], core);
        latest[index]      = held[core][index];
        state[core][index] = C_M;
      end
    end
    data_responses++;
    pend[core][index]   = P_NONE;
    txn_busy[core][txn] = 1'b0;
  endtask

  task automatic accept_rsp(arrival_t a);
    txn_t        txn;
    int unsigned index;
    core_id_t    core;
    core = a.core;
    txn  = a.rsp.rsp.txn;
    if (!txn_busy[core][txn]) begin
      check(1'b0, $sformatf("response for idle txn %0d of core %0d", txn, core));
      return;
    end
    index = txn_line[core][txn];
    check(!a.rsp.rsp.err, "dataless response with err");
    unique case (a.rsp.rsp.kind)
      RSP_GRANT_E: begin
        check(pend[core][index] == P_UPGRADE && state[core][index] == C_S, $sformatf(
              "dataless E to core %0d that is no sharer of line %0d", core, index));
        for (int unsigned o = 0; o < NUM_CORES; o++) begin
          if (o != int'(core)) begin
            check(state[o][index] == C_I, $sformatf(
                  "E to core %0d while core %0d holds line %0d", core, o, index));
          end
        end
        state[core][index] = C_E;
        dataless_grants++;
      end
      RSP_EVICT_ACK: check(pend[core][index] == P_EVICT, "Evict acknowledgement without Evict");
      RSP_WB_ACK:
      check(pend[core][index] == P_WRITEBACK, "WriteBack acknowledgement without WriteBack");
      default: check(1'b0, "unknown response kind");
    endcase
    if (a.rsp.rsp.kind != RSP_GRANT_E) acks++;
    pend[core][index]   = P_NONE;
    txn_busy[core][txn] = 1'b0;
  endtask

  // the answers of the core rules, including a notice in flight
  task automatic accept_snoop(core_id_t core, core_snp_t s);
    int unsigned index;
    answer_t     a;
    index = index_of(s.line);
    check(s.tag.slice == slice_id_t'(SLICE), "snoop tag names another slice");
    a.answer.core    = core;
    a.answer.tracker = s.tag.tracker;
    a.answer.held    = 1'b1;
    a.answer.dirty   = 1'b0;
    a.dirty          = 1'b0;
    a.data           = '0;
    if (pend[core][index] == P_WRITEBACK) begin
      a.answer.dirty = 1'b1;
      a.dirty        = 1'b1;
      a.data         = held[core][index];
    end else if (pend[core][index] == P_EVICT) begin
      a.answer.held = 1'b0;
    end else begin
      check(state[core][index] != C_I || unheld_allowed, $sformatf(
            "snoop to core %0d that holds nothing of line %0d", core, index));
      check(!(s.op == SNP_DOWNGRADE && state[core][index] == C_S), "SnpDowngrade to a sharer");
      if (state[core][index] == C_M) begin
        a.answer.dirty = 1'b1;
        a.dirty        = 1'b1;
        a.data         = held[core][index];
      end
      if (state[core][index] == C_I) begin
        a.answer.held = 1'b0;
      end else if (s.op == SNP_DOWNGRADE) begin
        state[core][index] = C_S;
      end else begin
        state[core][index] = C_I;
      end
    end
    if (a.dirty) dirty_answers++;
    snoops++;
    answer_queue.push_back(a);
  endtask

  // ingress model

  task automatic push_beats(core_id_t core, wdata_kind_e kind, trk_id_t tracker, line_data_t data);
    slc_wdata_t beat;
    beat.core    = core;
    beat.kind    = kind;
    beat.tracker = tracker;
    for (int k = 0; k < BEATS; k++) begin
      beat.beat = k[0];
      beat.data = data[k*BEAT_W+:BEAT_W];
      wdata_queue[core].push_back(beat);
      wdata_due[core].push_back(cycle + 1);
    end
  endtask

  function automatic slc_grant_t pick_grant(core_vec_t offer, bit allowed);
    slc_grant_t grant;
    int         cores [$];
    grant = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (offer[c]) cores.push_back(c);
    end
    if (allowed && cores.size() > 0 && chance(80)) begin
      grant.valid = 1'b1;
      grant.core  = core_id_t'(cores[rand_range(0, cores.size()-1)]);
    end
    return grant;
  endfunction

  int unsigned credits;
  int unsigned evict_credits;
  int unsigned wdata_next;
  bit          beat1_expected;
  arrival_t    data_arrival;
  int unsigned hit_latency;

  task automatic ingress_cycle();
    trk_vec_t delivered;

    if (credit) credits++;
    if (evict_credit) evict_credits++;

    // requests against credits, evictions on their own credits first
    if (req_queue.size() > 0 && chance(80) && (credits > 0 ||
        (evict_credits > 0 && req_queue[0].op inside {REQ_EVICT, REQ_WRITEBACK}))) begin
      slc_req_t q;
      q = req_queue.pop_front();
      q.evict_credit = evict_credits > 0 && q.op inside {REQ_EVICT, REQ_WRITEBACK};
      req_valid <= 1'b1;
      req       <= q;
      req_cycle[q.core][q.txn] = cycle + 1;
      if (q.evict_credit) evict_credits--;
      else credits--;
      if (q.op == REQ_WRITEBACK) begin
        push_beats(q.core, WDATA_WRITEBACK, '0, held[q.core][index_of(q.line)]);
      end
    end else begin
      req_valid <= 1'b0;
    end

    // snoop answers, the dirty data follows
    if (answer_queue.size() > 0 && chance(70)) begin
      answer_t a;
      a = answer_queue.pop_front();
      snprsp_valid <= 1'b1;
      snprsp       <= a.answer;
      if (a.dirty) push_beats(a.answer.core, WDATA_SNOOP, a.answer.tracker, a.data);
    end else begin
      snprsp_valid <= 1'b0;
    end

    // write data, one beat a cycle, each core's beats in order
    wdata_valid <= 1'b0;
    if (chance(85)) begin
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        int unsigned c;
        c = (wdata_next + k) % NUM_CORES;
        if (wdata_queue[c].size() > 0 && wdata_due[c][0] <= cycle) begin
          wdata_valid <= 1'b1;
          wdata       <= wdata_queue[c].pop_front();
          void'(wdata_due[c].pop_front());
          wdata_next = c + 1;
          break;
        end
      end
    end

    // data responses, beat 1 right after beat 0
    if (rdata_valid) begin
      if (beat1_expected) begin
        check(rdata.beat.beat && rdata.tracker == data_arrival.tracker,
              "beat 1 does not follow beat 0");
        data_arrival.beat1 = rdata;
        data_arrival.due   = cycle + rand_range(0, 3);
        arrivals.push_back(data_arrival);
        beat1_expected = 1'b0;
      end else begin
        check(rdata_grant.valid && !rdata.beat.beat, "data beat 0 without a grant");
        data_arrival.data    = 1'b1;
        data_arrival.tracker = rdata.tracker;
        data_arrival.core    = rdata_grant.core;
        data_arrival.beat0   = rdata;
        beat1_expected       = 1'b1;
        if (cycle - req_cycle[rdata_grant.core][rdata.beat.txn] < hit_latency) begin
          hit_latency = cycle - req_cycle[rdata_grant.core][rdata.beat.txn];
        end
      end
    end else if (beat1_expected) begin
      check(1'b0, "data beat 1 missing");
      beat1_expected = 1'b0;
    end
    if (rsp_valid) begin
      arrival_t a;
      check(rsp_grant.valid, "dataless response without a grant");
      a.data    = 1'b0;
      a.tracker = rsp.tracker;
      a.core    = rsp_grant.core;
      a.rsp     = rsp;
      a.due     = cycle + rand_range(0, 3);
      arrivals.push_back(a);
    end
    if (snp_valid) begin
      snoop_t s;
      check(snp_grant.valid, "snoop without a grant");
      s.snoop = snp;
      s.due   = cycle + rand_range(0, snoop_delay);
      snoop_queue[snp_grant.core].push_back(s);
    end

    // grants for the offers of this cycle, never rdata in two cycles in a row
    rdata_grant <= pick_grant(rdata_offer, !rdata_grant.valid);
    // core 0 holds its rsp channel for 300 of every 1,000 cycles, so acknowledgements wait in
    // the slice while other cores work on the lines it evicted
    rsp_grant   <= pick_grant(rsp_offer & ~core_vec_t'(cycle % 1000 < 300), 1'b1);
    snp_grant   <= pick_grant(snp_offer, 1'b1);

    // the cores accept responses and snoops, delivery reports follow acceptance
    delivered = '0;
    for (int i = 0; i < arrivals.size(); i++) begin
      if (arrivals[i].due <= cycle) begin
        if (arrivals[i].data) begin
          accept_data(arrivals[i]);
        end else begin
          accept_rsp(arrivals[i]);
        end
        // queued acknowledgements name no tracker and get no delivery report
        if (int'(arrivals[i].tracker) < TRACKERS) begin
          delivered[arrivals[i].tracker] = 1'b1;
        end
        arrivals.delete(i);
        i--;
      end
    end
    deliver <= delivered;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      while (snoop_queue[c].size() > 0 && snoop_queue[c][0].due <= cycle) begin
        snoop_t s;
        s = snoop_queue[c].pop_front();
        accept_snoop(core_id_t'(c), s.snoop);
      end
    end

    // events and error records
    if (event_out.hit) hits++;
    if (event_out.miss) misses++;
    if (event_out.incl_victim) incl_victims++;
    if (event_out.dir_victim) dir_victims++;
    if (event_out.relocation) begin
      relocations++;
      check(cfg.incl == POLICY_RELOCATING, "relocation event in the classic policy");
    end
    for (int k = 0; k < ERR_SOURCES; k++) begin
      if (err[k].valid) begin
        if (k == int'(ERR_SRC_SNOOP) && err[k].kind == ERR_SNOOP_TIMEOUT) begin
          timeouts++;
          check(snoop_timeout != 0, "snoop timeout reported");
        end else if (k == int'(ERR_SRC_TAGPIPE) && err[k].kind == ERR_DIR_UE && dir_ue_allowed) begin
          dir_ue_seen.push_back(err[k]);
        end else begin
          check(k == int'(ERR_SRC_MEM) && err[k].kind == ERR_AXI_READ && read_error_percent != 0,
                $sformatf("error record of kind %0d from source %0d", err[k].kind, k));
        end
      end
    end
  endtask

  // memory model: random latency, reads out of order, optional read errors

  typedef struct {
    axi_ax_t     addr;
    int unsigned due;
    int unsigned beat;
  } read_t;

  typedef struct {
    axi_b_t      b;
    int unsigned due;
  } write_rsp_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
  } write_addr_t;

  typedef struct {
    beat_data_t data;
    logic       last;
  } write_beat_t;

  read_t       read_queue[     $];
  write_addr_t aw_queue  [     $];
  write_beat_t w_queue   [     $];
  write_rsp_t  b_queue   [     $];
  line_data_t  memory    [line_t];

  function automatic line_data_t memory_read(line_t line);
    if (memory.exists(line)) return memory[line];
    return initial_value(line);
  endfunction

  task automatic memory_cycle();
    if (arvalid && arready) begin
      read_t rd;
      rd.addr = ar;
      rd.due  = cycle + rand_range(10, 50);
      rd.beat = 0;
      read_queue.push_back(rd);
      axi_reads++;
    end
    arready <= chance(80);

    if (awvalid && awready) begin
      write_addr_t wa;
      check(
          aw.len == 8'(BEATS - 1) && aw.size == 3'd5 && aw.burst == AXI_BURST_INCR &&
            aw.lock == 1'b0 && aw.cache == 4'b0011 && aw.prot == '0 && aw.qos == '0 &&
            aw.user == 1'b0 && aw.addr[LINE_OFFSET_W-1:0] == '0,
          "AW fields");
      wa.id   = aw.id;
      wa.line = line_t'(aw.addr >> LINE_OFFSET_W);
      aw_queue.push_back(wa);
    end
    awready <= chance(80);
    if (wvalid && wready) begin
      write_beat_t wb;
      check(w.strb == '1 && w.user == '0, "W strobes or poison");
      wb.data = w.data;
      wb.last = w.last;
      w_queue.push_back(wb);
    end
    wready <= chance(80);
    if (aw_queue.size() > 0 && w_queue.size() >= BEATS) begin
      write_addr_t a;
      write_beat_t first;
      write_beat_t last;
      write_rsp_t  wr;
      a     = aw_queue.pop_front();
      first = w_queue.pop_front();
      last  = w_queue.pop_front();
      check(!first.last && last.last, "WLAST not on the second beat");
      memory[a.line] = {last.data, first.data};
      wr.b.id   = a.id;
      wr.b.resp = AXI_RESP_OKAY;
      wr.due    = cycle + rand_range(5, 35);
      b_queue.push_back(wr);
      axi_writes++;
    end

    if (!rvalid || rready) begin
      int pick;
      pick = -1;
      for (int i = 0; i < read_queue.size(); i++) begin
        if (read_queue[i].due <= cycle) begin
          pick = i;
          break;
        end
      end
      if (pick >= 0 && chance(80)) begin
        line_data_t value;
        value = memory_read(line_t'(read_queue[pick].addr.addr >> LINE_OFFSET_W));
        rvalid <= 1'b1;
        r.id   <= read_queue[pick].addr.id;
        r.data <= value[read_queue[pick].beat*BEAT_W+:BEAT_W];
        r.resp <= chance(read_error_percent) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        r.last <= read_queue[pick].beat == BEATS - 1;
        r.user <= '0;
        if (read_queue[pick].beat == BEATS - 1) begin
          read_queue.delete(pick);
        end else begin
          read_queue[pick].beat++;
        end
      end else begin
        rvalid <= 1'b0;
      end
    end

    if (!bvalid || bready) begin
      if (b_queue.size() > 0 && b_queue[0].due <= cycle) begin
        write_rsp_t wr;
        wr = b_queue.pop_front();
        bvalid <= 1'b1;
        b      <= wr.b;
      end else begin
        bvalid <= 1'b0;
      end
    end
  endtask

  // run

  task automatic wait_idle(int unsigned limit, string what);
    int unsigned start;
    start = cycle;
    while (any_pending() && cycle - start < limit) @(posedge clk);
    check(!any_pending(), $sformatf("%s not finished within %0d cycles", what, limit));
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned i = 0; i < line_count; i++) begin
        if (pend[c][i] != P_NONE) begin
          $display("  core %0d line %0d request %s since cycle %0d", c, i, pend[c][i].name(),
                   pend_cycle[c][i]);
        end
      end
    end
  endtask

  task automatic final_reads();
    for (int unsigned i = 0; i < line_count; i++) begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (state[c][i] == C_I && pend[c][i] == P_NONE && free_txn(core_id_t'(c)) >= 0) begin
          issue(core_id_t'(c), i, REQ_READ_SHARED);
          break;
        end
      end
    end
    wait_idle(20000, "final reads");
  endtask

  // a reset discards the cache, so the cores and the memory are reset with the slice
  task automatic reset_all();
    rst_n <= 1'b0;
    req_valid <= 1'b0;
    wdata_valid <= 1'b0;
    snprsp_valid <= 1'b0;
    deliver <= '0;
    rdata_grant <= '0;
    rsp_grant <= '0;
    snp_grant <= '0;
    arready <= 1'b0;
    awready <= 1'b0;
    wready <= 1'b0;
    rvalid <= 1'b0;
    bvalid <= 1'b0;
    @(posedge clk);
    req_queue.delete();
    answer_queue.delete();
    arrivals.delete();
    read_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    memory.delete();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      wdata_queue[c].delete();
      wdata_due[c].delete();
      snoop_queue[c].delete();
      for (int k = 0; k < TXNS; k++) txn_busy[c][k] = 1'b0;
    end
    for (int unsigned i = 0; i < line_count; i++) begin
      latest[i] = initial_value(lines[i]);
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        state[c][i] = C_I;
        pend[c][i]  = P_NONE;
      end
    end
    credits        = 0;
    evict_credits  = 0;
    beat1_expected = 1'b0;
    unheld_allowed = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // every core lets go of every line, and the slots finish their returns
  task automatic release_all();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned i = 0; i < line_count; i++) begin
        if (state[c][i] == C_M) issue(core_id_t'(c), i, REQ_WRITEBACK);
        else if (state[c][i] != C_I) issue(core_id_t'(c), i, REQ_EVICT);
      end
    end
    wait_idle(20000, "release of every line");
    for (int unsigned wait_cycles = 0; wait_cycles < 2000 && !dut.u_reloc.idle_o; wait_cycles++) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic read_line(core_id_t core, int unsigned index, req_op_e op, string what);
    issue(core, index, op);
    wait_idle(3000, what);
  endtask

  // Two bits of the entry handed to the slot are flipped two cycles after the hand-over, once
  // the write of the handing miss has reached the RAM and before any move operation reads.
  line_t    moved_line;
  dir_way_t moved_entry;
  bit       moved_seen;

  task automatic inject_on_move(int unsigned follow_index);
    logic [DIR_ROW_W-1:0] row;
    dir_set_t             dir_set;
    moved_seen = 1'b0;
    for (int unsigned wait_cycles = 0; !(dut.u_reloc.take_valid_i &&
         dut.u_reloc.take_i.kind == MOVE_RELOCATE); wait_cycles++) begin
      if (wait_cycles == 5000) return;
      @(posedge clk);
    end
    moved_line  = dut.u_reloc.take_i.line;
    moved_entry = dut.u_reloc.take_i.dir_way;
    moved_seen  = 1'b1;
    dir_set     = line_dir_set(moved_line);
    check(dir_set == dir_set_t'(1), $sformatf("moved line %h is not of directory set 1", moved_line));
    repeat (2) @(posedge clk);
    #1;
    row = dut.u_tagpipe.u_dir.gen_bank[1].u_dir_ram.backdoor_read(0);
    row[int'(moved_entry)*DIR_CODE_W+3] = !row[int'(moved_entry)*DIR_CODE_W+3];
    row[int'(moved_entry)*DIR_CODE_W+9] = !row[int'(moved_entry)*DIR_CODE_W+9];
    dut.u_tagpipe.u_dir.gen_bank[1].u_dir_ram.backdoor_write(0, row);
    unheld_allowed = 1'b1;

    // another read in the row finds the error first, so the pointer finds the entry quarantined
    if (follow_index < line_count) issue(core_id_t'(3), follow_index, REQ_READ_SHARED);
  endtask

  // lines of LLC set 1 as its tag row holds them, from the RAM while the slice is quiet
  // the row is read whole, only the valid, relocated and tag fields of one entry matter
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int way_line(int unsigned way);
    logic [TAG_ROW_W-1:0] row;
    tag_entry_t           entry;
    row   = dut.u_tagpipe.gen_bank[1].u_tag_ram.backdoor_read(0);
    entry = tag_entry_t'(row[way*TAG_CODE_W+:TAG_ENTRY_W]);
    if (!entry.valid || entry.relocated) return -1;
    for (int unsigned i = 0; i < line_count; i++) begin
      if (lines[i] == {entry.tag, set_t'(1)}) return int'(i);
    end
    return -1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit in_set1(int unsigned index);
    for (int unsigned way = 0; way < LLC_WAYS; way++) begin
      if (way_line(way) == int'(index)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a line of set 1 that is neither in the LLC nor held, so a read of it misses
  function automatic int absent_line();
    for (int unsigned i = 0; i < line_count; i++) begin
      bit held_now;
      held_now = 1'b0;
      for (int unsigned c = 0; c < NUM_CORES; c++) held_now |= state[c][i] != C_I;
      if (line_set(lines[i]) == set_t'(1) && !held_now && !in_set1(i)) return int'(i);
    end
    return -1;
  endfunction

  // Ways 0 and 1, the only ways of partition 0 here, are filled with lines that core 0 holds in
  // E, made dirty in the LLC first when asked.
  task automatic hold_ways(bit dirty, output bit ok);
    ok = 1'b1;
    for (int unsigned way = 0; way < 2 && ok; way++) begin
      int index;
      index = way_line(way);
      if (index < 0) begin
        index = absent_line();
        if (index < 0) begin
          ok = 1'b0;
          break;
        end
        read_line(core_id_t'(0), index, REQ_READ_SHARED, "fill of an empty way");
        read_line(core_id_t'(0), index, REQ_EVICT, "fill of an empty way");
        index = way_line(way);
        if (index < 0) begin
          ok = 1'b0;
          break;
        end
      end
      if (dirty) begin
        read_line(core_id_t'(0), index, REQ_READ_UNIQUE, "line made dirty");
        held[0][index]  = store_value(lines[index], core_id_t'(0));
        latest[index]   = held[0][index];
        state[0][index] = C_M;
        read_line(core_id_t'(0), index, REQ_WRITEBACK, "dirty line written back");
      end
      read_line(core_id_t'(0), index, REQ_READ_SHARED, "held line");
      ok = state[0][index] == C_E && way_line(way) == index;
      if (!ok) begin
        $display("way %0d: line %0d in %s, way holds %0d", way, index, state[0][index].name(),
                 way_line(way));
      end
    end
  endtask

  // The entry of a moved line is lost before its pointer operation. The holder in E writes
  // silently and another core reads, then the same with a dirty LLC copy and a clean holder.
  task automatic lost_entry_on_move();
    int          reader;
    int          follow;
    int unsigned moved;
    int unsigned relocations_before;
    int unsigned errors;
    int unsigned error_rate;
    int unsigned stores;
    bit          loss_logged;
    bit          ok;
    logic [NUM_PARTS-1:0][LLC_WAYS-1:0] masks;

    masks = cfg.part_mask;
    error_rate = read_error_percent;
    stores = store_percent;
    read_error_percent = 0;
    store_percent = 0;
    release_all();

    // two ways for partition 0, so a read that misses moves a held victim
    cfg.part_mask[0] = LLC_WAYS'(3);
    dir_ue_allowed = 1'b1;
    dir_ue_seen.delete();

    // clean line, the pointer operation finds the error itself
    hold_ways(1'b0, ok);
    reader = absent_line();
    check(ok && reader >= 0, $sformatf(
          "lost entry: set 1 could not be prepared (ways hold %0d %0d, free line %0d)",
          way_line(0), way_line(1), reader));
    if (ok && reader >= 0) begin
      relocations_before = relocations;
      fork
        inject_on_move(line_count);
      join_none
      read_line(core_id_t'(1), reader, REQ_READ_SHARED, "read that moves a held line");
      for (int unsigned wait_cycles = 0; wait_cycles < 2000 && !(moved_seen && dut.u_reloc.idle_o);
           wait_cycles++) begin
        @(posedge clk);
      end
      repeat (10) @(posedge clk);
      check(moved_seen, "lost entry: no held line was handed to a slot");
      if (moved_seen) begin
        moved = index_of(moved_line);
        check(relocations == relocations_before, "lost entry: a lost pointer counted a relocation");
        check(dir_ue_seen.size() == 1 && dir_ue_seen[0].way == way_t'(moved_entry) &&
              dir_ue_seen[0].set == set_t'(1) && dir_ue_seen[0].line == moved_line, $sformatf(
              "lost entry: %0d directory records, expected one for entry %0d with the line",
              dir_ue_seen.size(), moved_entry));
        check(!in_set1(moved), "lost entry: the moved line is still in its home set");
        check(state[0][moved] == C_E, "lost entry: the moved line is no longer held in E");
        held[0][moved]  = store_value(lines[moved], core_id_t'(0));
        latest[moved]   = held[0][moved];
        state[0][moved] = C_M;
        read_line(core_id_t'(2), moved, REQ_READ_SHARED, "read after a silent write");
        check(state[0][moved] == C_I && state[2][moved] == C_E, $sformatf(
              "lost entry: core 0 in %s and core 2 in %s after the read",
              state[0][moved].name(), state[2][moved].name()));
        n_lost_moves++;
      end
    end

    // dirty line, another read quarantines the entry before the pointer operation
    release_all();
    dir_ue_seen.delete();
    hold_ways(1'b1, ok);
    reader = absent_line();
    follow = -1;
    for (int unsigned i = 0; i < line_count && reader >= 0; i++) begin
      if (int'(i) != reader && line_set(lines[i]) == set_t'(1) && !in_set1(i) &&
          state[3][i] == C_I) begin
        follow = int'(i);
      end
    end
    check(ok && reader >= 0 && follow >= 0, "lost dirty entry: set 1 could not be prepared");
    if (ok && reader >= 0 && follow >= 0) begin
      fork
        inject_on_move(follow);
      join_none
      read_line(core_id_t'(1), reader, REQ_READ_SHARED, "read that moves a dirty held line");
      for (int unsigned wait_cycles = 0; wait_cycles < 4000 && !(moved_seen && dut.u_reloc.idle_o &&
           !any_pending()); wait_cycles++) begin
        @(posedge clk);
      end
      repeat (200) @(posedge clk);
      check(moved_seen, "lost dirty entry: no held line was handed to a slot");
      if (moved_seen) begin
        moved = index_of(moved_line);
        loss_logged = 1'b0;
        errors = 0;
        foreach (dir_ue_seen[k]) begin
          if (dir_ue_seen[k].way == way_t'(moved_entry) && dir_ue_seen[k].set == set_t'(1)) errors++;
          if (dir_ue_seen[k].line == moved_line) loss_logged = 1'b1;
        end
        check(loss_logged && errors inside {[1 : 2]} && errors == dir_ue_seen.size(), $sformatf(
              "lost dirty entry: %0d directory records, loss logged %0d", dir_ue_seen.size(),
              loss_logged));
        check(memory_read(lines[moved]) == latest[moved],
              "lost dirty entry: the dirty LLC copy was not written to memory");
        check(state[0][moved] == C_E, "lost dirty entry: the moved line is no longer held in E");
        read_line(core_id_t'(2), moved, REQ_READ_SHARED, "read of a dropped dirty line");
        check(state[0][moved] == C_I && state[2][moved] == C_E, $sformatf(
              "lost dirty entry: core 0 in %s and core 2 in %s after the read",
              state[0][moved].name(), state[2][moved].name()));
        n_lost_moves++;
      end
    end

    cfg.part_mask = masks;
    read_error_percent = error_rate;
    store_percent = stores;
    dir_ue_allowed = 1'b0;
    release_all();
  endtask

  // tag row of a set from the RAM, while the slice is quiet
  function automatic logic [TAG_ROW_W-1:0] tag_row(set_t set);
    unique case (set[BANK_W-1:0])
      2'd0: return dut.u_tagpipe.gen_bank[0].u_tag_ram.backdoor_read(32'(set[LLC_SET_BITS-1:BANK_W]));
      2'd1: return dut.u_tagpipe.gen_bank[1].u_tag_ram.backdoor_read(32'(set[LLC_SET_BITS-1:BANK_W]));
      2'd2: return dut.u_tagpipe.gen_bank[2].u_tag_ram.backdoor_read(32'(set[LLC_SET_BITS-1:BANK_W]));
      default: return dut.u_tagpipe.gen_bank[3].u_tag_ram.backdoor_read(32'(set[LLC_SET_BITS-1:BANK_W]));
    endcase
  endfunction

  function automatic tag_entry_t tag_of(set_t set, int unsigned way);
    logic [TAG_ROW_W-1:0] row;
    row = tag_row(set);
    return tag_entry_t'(row[way*TAG_CODE_W+:TAG_ENTRY_W]);
  endfunction

  // a line of a set that is neither in the LLC nor held
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int fresh_line(set_t set);
    for (int unsigned i = 0; i < line_count; i++) begin
      bit known;
      known = 1'b0;
      for (int unsigned c = 0; c < NUM_CORES; c++) known |= state[c][i] != C_I;
      for (int unsigned way = 0; way < LLC_WAYS; way++) begin
        tag_entry_t entry;
        entry = tag_of(set, way);
        known |= entry.valid && !entry.relocated && {entry.tag, set} == lines[i];
      end
      if (line_set(lines[i]) == set && !known) return int'(i);
    end
    return -1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Right after a reset the first relocation of a held line of set 1 lands in set 0. Partition 1
  // is then narrowed to that way, as a commit would, and its next miss in set 0 must move the
  // line out under the given policy. With lose set, the line's home entry is damaged first, so
  // the move-on drops it.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic move_on_round(incl_policy_e policy, bit lose);
    int          reader;
    int          fresh;
    int          moved;
    int          way;
    int unsigned relocations_before;
    int unsigned victims_before;
    bit          ok;
    int unsigned errors_before;
    incl_policy_e seed_policy;
    logic [NUM_PARTS-1:0][LLC_WAYS-1:0] masks;

    seed_policy = cfg.incl;
    masks  = cfg.part_mask;
    reset_all();
    wait (init_done);
    repeat (20) @(posedge clk);

    cfg.incl = POLICY_RELOCATING;
    cfg.part_mask[0] = LLC_WAYS'(3);
    hold_ways(1'b0, ok);
    reader = absent_line();
    check(ok && reader >= 0, "move-on: set 1 could not be prepared");
    if (!(ok && reader >= 0)) begin
      cfg.incl = seed_policy;
      cfg.part_mask = masks;
      return;
    end
    read_line(core_id_t'(1), reader, REQ_READ_SHARED, "read that relocates a held line");
    for (int unsigned wait_cycles = 0; wait_cycles < 2000 && !dut.u_reloc.idle_o; wait_cycles++) begin
      @(posedge clk);
    end

    way = -1;
    moved = -1;
    for (int unsigned slot_way = 0; slot_way < LLC_WAYS; slot_way++) begin
      tag_entry_t entry;
      entry = tag_of(set_t'(0), slot_way);
      if (entry.valid && entry.relocated && entry.home == set_t'(1)) begin
        way   = int'(slot_way);
        moved = int'(index_of({entry.tag, set_t'(1)}));
      end
    end
    check(way >= 0, "move-on: no line of set 1 was relocated into set 0");
    if (way < 0) begin
      cfg.incl = seed_policy;
      cfg.part_mask = masks;
      return;
    end

    // the narrowed mask leaves partition 1 only the relocated way
    cfg.incl = policy;
    cfg.part_mask[1] = LLC_WAYS'(1) << way;
    if (lose) begin
      lose_entry(lines[moved]);
    end
    fresh = fresh_line(set_t'(0));
    check(fresh >= 0, "move-on: no free line of set 0");
    relocations_before = relocations;
    victims_before = incl_victims;
    errors_before = dir_ue_seen.size();
    issue_part = part_t'(1);
    read_line(core_id_t'(2), fresh, REQ_READ_SHARED, "read that moves a relocated line out");
    issue_part = '0;
    for (int unsigned wait_cycles = 0; wait_cycles < 2000 && !dut.u_reloc.idle_o; wait_cycles++) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    check(tag_of(set_t'(0), way).valid && !tag_of(set_t'(0), way).relocated &&
          {tag_of(set_t'(0), way).tag, set_t'(0)} == lines[fresh],
          "move-on: the read did not take the freed way");
    check(relocations == relocations_before + (!lose && policy == POLICY_RELOCATING ? 1 : 0),
          $sformatf("move-on in the %s policy: %0d relocations counted", policy.name(),
          relocations - relocations_before));
    check(incl_victims == victims_before + (!lose && policy == POLICY_CLASSIC ? 1 : 0),
          $sformatf("move-on in the %s policy: %0d inclusion victims counted", policy.name(),
          incl_victims - victims_before));
    check(dir_ue_seen.size() == errors_before + (lose ? 1 : 0) &&
          (!lose || dir_ue_seen[dir_ue_seen.size()-1].line == lines[moved]), $sformatf(
          "move-on: %0d directory errors, expected %0d with the moved line",
          dir_ue_seen.size() - errors_before, lose));
    if (!lose && policy == POLICY_CLASSIC) begin
      check(state[0][moved] == C_I, "move-on: the holder of the moved line was not invalidated");
    end else begin
      check(state[0][moved] == C_E, "move-on: the moved line is no longer held in E");
    end
    n_move_ons++;

    // the moved line is still served with its latest value
    read_line(core_id_t'(3), moved, REQ_READ_SHARED, "read of the moved line");
    if (lose || policy == POLICY_CLASSIC) begin
      check(state[0][moved] == C_I && state[3][moved] == C_E, $sformatf(
            "move-on: core 0 in %s and core 3 in %s after the read",
            state[0][moved].name(), state[3][moved].name()));
    end else begin
      check(state[0][moved] == C_S && state[3][moved] == C_S, $sformatf(
            "move-on: core 0 in %s and core 3 in %s after the read",
            state[0][moved].name(), state[3][moved].name()));
    end

    release_all();
    cfg.incl = seed_policy;
    cfg.part_mask = masks;
    dir_ue_allowed = 1'b0;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // two bits of the home entry of a line of set 1 are flipped, so its next reader quarantines it
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic lose_entry(line_t line);
    logic [DIR_ROW_W-1:0] row;
    row = dut.u_tagpipe.u_dir.gen_bank[1].u_dir_ram.backdoor_read(0);
    for (int unsigned e = 0; e < DIR_WAYS; e++) begin
      dir_entry_t entry;
      entry = dir_entry_t'(row[e*DIR_CODE_W+:DIR_ENTRY_W]);
      if (entry.valid && entry.tag == line_dir_tag(line)) begin
        row[e*DIR_CODE_W+3] = !row[e*DIR_CODE_W+3];
        row[e*DIR_CODE_W+9] = !row[e*DIR_CODE_W+9];
      end
    end
    dut.u_tagpipe.u_dir.gen_bank[1].u_dir_ram.backdoor_write(0, row);
    dir_ue_allowed = 1'b1;
    unheld_allowed = 1'b1;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    int unsigned store;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // hot lines, victims of both kinds, read errors, slow snoops
    unique case (seed % 4)
      0: begin
        line_count = 24;
        store_percent = 50;
        read_error_percent = 0;
        snoop_delay = 6;
        snoop_timeout = 0;
      end
      1: begin
        line_count = 96;
        store_percent = 40;
        read_error_percent = 0;
        snoop_delay = 6;
        snoop_timeout = 0;
      end
      2: begin
        line_count = 64;
        store_percent = 30;
        read_error_percent = 3;
        snoop_delay = 6;
        snoop_timeout = 0;
      end
      default: begin
        line_count = 80;
        store_percent = 20;
        read_error_percent = 0;
        snoop_delay = 40;
        snoop_timeout = 25;
      end
    endcase

    // lines in LLC sets 0 and 8, which share directory set 0, and in set 1
    for (int unsigned i = 0; i < line_count; i++) begin
      lines[i]  = line_t'({32'(i / 3 + 5), 4'(i % 3 == 0 ? 0 : i % 3 == 1 ? 8 : 1)});
      latest[i] = initial_value(lines[i]);
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        state[c][i] = C_I;
        pend[c][i]  = P_NONE;
      end
    end

    cfg               = '0;
    // seeds 5 to 8 repeat seeds 1 to 4 in the relocating policy
    cfg.incl          = (seed - 1) / 4 % 2 == 1 ? POLICY_RELOCATING : POLICY_CLASSIC;
    cfg.repl          = seed % 2 == 0 ? REPL_SRRIP : REPL_PLRU;
    cfg.slices        = SLICES_8;
    cfg.reloc_limit   = 4'd4;
    cfg.snoop_timeout = SNOOP_TIMEOUT_W'(snoop_timeout);
    for (int p = 0; p < NUM_PARTS; p++) cfg.part_mask[p] = '1;

    passed         = 0;
    failed         = 0;
    cycle          = 0;
    credits        = 0;
    evict_credits  = 0;
    wdata_next     = 0;
    beat1_expected = 1'b0;
    hit_latency    = '1;
    traffic        = 1'b0;
    unheld_allowed = 1'b0;
    dir_ue_allowed = 1'b0;
    n_lost_moves   = 0;
    n_move_ons     = 0;
    issue_part     = '0;
    rst_n          = 1'b0;
    req_valid      = 1'b0;
    wdata_valid    = 1'b0;
    snprsp_valid   = 1'b0;
    deliver        = '0;
    rdata_grant    = '0;
    rsp_grant      = '0;
    snp_grant      = '0;
    arready        = 1'b0;
    awready        = 1'b0;
    wready         = 1'b0;
    rvalid         = 1'b0;
    bvalid         = 1'b0;
    r              = '0;
    b              = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fork
      forever begin
        @(posedge clk);
        cycle++;
        if (rst_n) begin
          if (traffic && chance(60)) core_step();
          ingress_cycle();
          memory_cycle();
        end
      end
    join_none

    wait (init_done);
    repeat (60) @(posedge clk);

    // an unloaded hit: miss, Evict, then read the line again, without stores
    store = store_percent;
    store_percent = 0;
    issue(core_id_t'(0), 0, REQ_READ_SHARED);
    wait_idle(500, "first read");
    issue(core_id_t'(0), 0, REQ_EVICT);
    wait_idle(500, "Evict");
    hit_latency = '1;
    issue(core_id_t'(0), 0, REQ_READ_SHARED);
    wait_idle(500, "hit");
    check(hit_latency + PORT_CYCLES <= HIT_TARGET, $sformatf(
          "unloaded hit takes %0d cycles at the port", hit_latency + PORT_CYCLES));
    $display("unloaded hit: %0d cycles from req_i to beat 0 on rdata_o, %0d at the port",
             hit_latency, hit_latency + PORT_CYCLES);

    // random traffic, then every request must finish
    store_percent = store;
    traffic = 1'b1;
    repeat (20000) @(posedge clk);
    traffic = 1'b0;
    wait_idle(20000, "random traffic");

    // read every line once more from a core that does not hold it
    final_reads();

    // the directory set stays marked until the reset below
    if (cfg.incl == POLICY_RELOCATING && line_count > 3 * (LLC_WAYS + 2)) begin
      lost_entry_on_move();
      check(n_lost_moves == 2, $sformatf("%0d of 2 lines lost on the move", n_lost_moves));
      $display("lines lost on the move and read back: %0d", n_lost_moves);
    end

    // reset in mid-traffic, then traffic from the first cycle in which credits come back
    traffic = 1'b1;
    repeat (rand_range(500, 3000)) @(posedge clk);
    traffic = 1'b0;
    reset_all();
    traffic = 1'b1;
    wait (init_done);
    repeat (5000) @(posedge clk);
    traffic = 1'b0;
    wait_idle(20000, "traffic after reset");
    final_reads();

    // a narrowed mask leaves a partition only a relocated way, in each policy
    store = read_error_percent;
    store_percent = 0;
    read_error_percent = 0;
    move_on_round(cfg.incl, 1'b0);
    move_on_round(cfg.incl, 1'b1);
    move_on_round(POLICY_NON_INCLUSIVE, 1'b0);
    read_error_percent = store;
    check(n_move_ons == 3, $sformatf("%0d of 3 move-ons ran", n_move_ons));
    $display("relocated lines moved out of a narrowed mask: %0d", n_move_ons);
    reset_all();
    wait (init_done);
    repeat (10) @(posedge clk);
    check(idle, "tag pipeline busy at the end");
    for (int unsigned wait_cycles = 0; wait_cycles < 2000 && !empty; wait_cycles++) begin
      @(posedge clk);
    end
    check(empty, "slice not empty of transactions at the end");

    check(read_error_percent == 0 || err_responses > 0, "no error response seen");
    check(snoop_timeout == 0 || timeouts > 0, "no snoop timeout seen");
    if (cfg.incl == POLICY_RELOCATING) begin
      check(incl_victims == 0, "inclusion victims in the relocating policy");
      check(line_count <= 3 * LLC_WAYS || relocations > 0,
            "no relocation in the relocating policy");
    end

    $display("lines %0d: %0d data responses (%0d with err), %0d dataless grants, %0d acks",
             line_count, data_responses, err_responses, dataless_grants, acks);
    $display("%0d snoops (%0d dirty, %0d timeouts), %0d hits, %0d misses, %0d inclusion victims",
             snoops, dirty_answers, timeouts, hits, misses, incl_victims);
    $display("%0d directory victims, %0d relocations, %0d AXI reads, %0d AXI writes", dir_victims,
             relocations, axi_reads, axi_writes);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "slice test failed");
    $finish;
  end

endmodule

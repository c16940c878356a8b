package sol_perf_pkg;
  import sol_pkg::*;
  import sol_tb_pkg::*;

  typedef enum int {
    MISS_ACCEPT_ALLOC,
    MISS_ALLOC_ISSUE,
    MISS_ISSUE_AR,
    MISS_AR_R,
    MISS_R_CORE,
    MISS_CORE_DELIVER,
    MISS_CORE_FREE,
    MISS_ACCEPT_FREE,
    MISS_ALLOC_FREE,
    MISS_PHASES
  } miss_phase_e;

  typedef enum int {
    EVICT_ACCEPT_ALLOC,
    EVICT_ALLOC_ISSUE,
    EVICT_ISSUE_ACK,
    EVICT_ACK_DELIVER,
    EVICT_DELIVER_FREE,
    EVICT_ALLOC_FREE,
    EVICT_PHASES
  } evict_phase_e;

  // one request from its arrival at slice 0 to the free of its tracker
  typedef struct {
    bit              bound;
    bit              read;
    bit              miss;
    bit              delivered;
    core_id_t        core;
    txn_t            txn;
    int unsigned     grants;
    longint unsigned accept;
    longint unsigned alloc;
    longint unsigned issue;
    longint unsigned ar;
    longint unsigned r_first;
    longint unsigned core_beat;
    longint unsigned ack;
    longint unsigned deliver;
  } perf_txn_t;

  // ports of the ingress and of slice 0 in one cycle
  typedef struct {
    logic        [NUM_CORES-1:0]   core_req_valid;
    logic        [NUM_CORES-1:0]   core_req_ready;
    core_req_t   [NUM_CORES-1:0]   core_req;
    logic        [NUM_CORES-1:0]   core_rdata_valid;
    logic        [NUM_CORES-1:0]   core_rdata_ready;
    core_rdata_t [NUM_CORES-1:0]   core_rdata;
    logic        [NUM_CORES-1:0]   core_rsp_valid;
    logic        [NUM_CORES-1:0]   core_rsp_ready;
    core_rsp_t   [NUM_CORES-1:0]   core_rsp;
    logic                          req_valid;
    slc_req_t                      req;
    logic                          credit;
    logic                          evict_credit;
    trk_vec_t                      deliver;
    logic                          rsp_valid;
    slc_rsp_t                      rsp;
    slc_grant_t                    rsp_grant;
    logic        [TRACKERS-1:0]    op_valid;
    tp_op_t      [TRACKERS-1:0]    op;
    logic        [TRACKERS-1:0]    op_grant;
    logic        [RELOC_SLOTS-1:0] move_grant;
    loc_rec_t    [TRACKERS-1:0]    loc;
    logic                          data_rsp_valid;
    logic        [BANKS-1:0] data_wr_valid;
    logic        [BANKS-1:0] data_wr_ready;
    logic        [WB_W:0]          wb_free;
    logic                          arvalid;
    logic                          arready;
    axi_ax_t                       ar;
    logic                          rvalid;
    logic                          rready;
    axi_r_t                        r;
    logic                          wvalid;
    logic                          wready;
  } perf_sample_t;

  class sol_perf_stats;
    longint unsigned accepted[NUM_CORES][MAX_TXN];
    perf_txn_t pending[longint unsigned];
    perf_txn_t trk[TRACKERS];
    int owner[NUM_CORES][MAX_TXN];
    int credits;
    int evict_credits;

    bit window_open;
    longint unsigned window_start;
    longint unsigned window_end;

    longint unsigned misses;
    longint unsigned miss_sum[MISS_PHASES];
    longint unsigned miss_incomplete;
    longint unsigned miss_replays;
    longint unsigned evictions;
    longint unsigned evict_sum[EVICT_PHASES];
    longint unsigned hits;
    longint unsigned unmatched;
    longint unsigned freed_early;
    longint unsigned acks_queued;

    longint unsigned cycles;
    longint unsigned grants;
    longint unsigned read_grants;
    longint unsigned move_grants;
    longint unsigned waiting_ungranted;
    longint unsigned data_beats;
    longint unsigned write_beats;
    longint unsigned write_stalls;
    longint unsigned r_beats;
    longint unsigned w_beats;
    longint unsigned ar_count;
    longint unsigned busy_sum;
    int unsigned busy_max;
    longint unsigned evict_busy_sum;
    longint unsigned evict_general_sum;
    longint credit_sum;
    int credit_min;
    longint unsigned credit_empty;
    longint evict_credit_sum;
    longint unsigned evict_credit_empty;
    longint unsigned evictions_sent;
    longint unsigned evictions_general;
    longint unsigned wb_sum;
    int unsigned wb_max;

    function new();
      reset();
    endfunction

    function void reset();
      pending.delete();
      foreach (trk[t]) trk[t] = '{default: 0};
      foreach (owner[c, x]) owner[c][x] = -1;
      foreach (accepted[c, x]) accepted[c][x] = 0;
      credits = 0;
      evict_credits = 0;
      window_open = 1'b0;
    endfunction

    function void clear_counts();
      misses = 0;
      miss_incomplete = 0;
      miss_replays = 0;
      foreach (miss_sum[k]) miss_sum[k] = 0;
      evictions = 0;
      foreach (evict_sum[k]) evict_sum[k] = 0;
      hits = 0;
      unmatched = 0;
      freed_early = 0;
      acks_queued = 0;
      cycles = 0;
      grants = 0;
      read_grants = 0;
      move_grants = 0;
      waiting_ungranted = 0;
      data_beats = 0;
      write_beats = 0;
      write_stalls = 0;
      r_beats = 0;
      w_beats = 0;
      ar_count = 0;
      busy_sum = 0;
      busy_max = 0;
      evict_busy_sum = 0;
      evict_general_sum = 0;
      credit_sum = 0;
      credit_min = TRACKERS;
      credit_empty = 0;
      evict_credit_sum = 0;
      evict_credit_empty = 0;
      evictions_sent = 0;
      evictions_general = 0;
      wb_sum = 0;
      wb_max = 0;
    endfunction

    function void start();
      clear_counts();
      window_open = 1'b1;
      window_start = cycle;
    endfunction

    function void stop();
      window_open = 1'b0;
      window_end = cycle;
    endfunction

    function bit in_window(longint unsigned when);
      return when >= window_start && (window_open || when < window_end);
    endfunction

    function longint unsigned line_key(core_id_t core, line_t line);
      return 64'({core, line});
    endfunction

    // phases of a request whose tracker has freed
    function void retire(int t, longint unsigned free);
      perf_txn_t x;
      x = trk[t];
      if (owner[x.core][x.txn] == t) owner[x.core][x.txn] = -1;
      trk[t] = '{default: 0};
      if (!in_window(free) || cycles == 0) return;

      if (x.read && x.miss) begin
        if (x.issue == 0 || x.r_first == 0 || x.core_beat == 0) begin
          miss_incomplete++;
          return;
        end
        misses++;
        miss_replays += 64'(x.grants - 1);
        miss_sum[MISS_ACCEPT_ALLOC] += x.alloc - x.accept;
        miss_sum[MISS_ALLOC_ISSUE] += x.issue - x.alloc;
        miss_sum[MISS_ISSUE_AR] += x.ar - x.issue;
        miss_sum[MISS_AR_R] += x.r_first - x.ar;
        miss_sum[MISS_R_CORE] += x.core_beat - x.r_first;
        miss_sum[MISS_CORE_DELIVER] += x.deliver - x.core_beat;
        miss_sum[MISS_CORE_FREE] += free - x.core_beat;
        miss_sum[MISS_ACCEPT_FREE] += free - x.accept;
        miss_sum[MISS_ALLOC_FREE] += free - x.alloc;
      end else if (x.read) begin
        hits++;
      end else if (x.issue != 0 && x.ack != 0) begin
        evictions++;
        evict_sum[EVICT_ACCEPT_ALLOC] += x.alloc - x.accept;
        evict_sum[EVICT_ALLOC_ISSUE] += x.issue - x.alloc;
        evict_sum[EVICT_ISSUE_ACK] += x.ack - x.issue;
        evict_sum[EVICT_ACK_DELIVER] += x.deliver - x.ack;
        evict_sum[EVICT_DELIVER_FREE] += free - x.deliver;
        evict_sum[EVICT_ALLOC_FREE] += free - x.alloc;
      end
    endfunction

    function void sample(perf_sample_t s);
      int t;
      int unsigned busy;

      // trackers whose delivery has passed free when their location record clears
      for (t = 0; t < TRACKERS; t++) begin
        if (trk[t].delivered && !s.loc[t].llc_valid && !s.loc[t].dir_valid) retire(t, cycle - 1);
      end

      // Trackers are counted busy from allocation to free. The tracker's own busy flag is internal.
      busy = 0;
      foreach (pending[key]) busy += int'(pending[key].alloc <= cycle);
      foreach (trk[k]) busy += int'(trk[k].bound);

      // resources in the window
      if (window_open) begin
        cycles++;
        grants += 64'($countones(s.op_grant) + $countones(s.move_grant));
        move_grants += 64'($countones(s.move_grant));
        if (s.op_grant == '0 && s.move_grant == '0 && s.op_valid != '0) waiting_ungranted++;
        data_beats += 64'(s.data_rsp_valid);
        write_beats += 64'($countones(s.data_wr_valid & s.data_wr_ready));
        write_stalls += 64'($countones(s.data_wr_valid & ~s.data_wr_ready));
        r_beats += 64'(s.rvalid && s.rready);
        w_beats += 64'(s.wvalid && s.wready);
        ar_count += 64'(s.arvalid && s.arready);
        busy_sum += 64'(busy);
        if (busy > busy_max) busy_max = busy;
        credit_sum += longint'(credits);
        if (credits < credit_min) credit_min = credits;
        credit_empty += 64'(credits <= 0);
        evict_credit_sum += longint'(evict_credits);
        evict_credit_empty += 64'(evict_credits <= 0);
        for (int k = 0; k < TRACKERS; k++) begin
          if (k >= GENERAL_TRACKERS) evict_busy_sum += 64'(trk[k].bound);
          else evict_general_sum += 64'(trk[k].bound && !trk[k].read);
        end
        if (s.req_valid && s.req.op inside {REQ_EVICT, REQ_WRITEBACK}) begin
          evictions_sent++;
          evictions_general += 64'(!s.req.evict_credit);
        end
        wb_sum += 64'(WB_ENTRIES - int'(s.wb_free));
        if (WB_ENTRIES - int'(s.wb_free) > wb_max) wb_max = WB_ENTRIES - int'(s.wb_free);
      end

      // acceptance at the core ports
      for (int c = 0; c < NUM_CORES; c++) begin
        if (s.core_req_valid[c] && s.core_req_ready[c]) accepted[c][s.core_req[c].txn] = cycle;
      end

      // arrival at slice 0, allocated in the next cycle
      if (s.req_valid) begin
        perf_txn_t x;
        x = '{default: 0};
        x.core = s.req.core;
        x.txn = s.req.txn;
        x.read = s.req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE};
        x.accept = accepted[s.req.core][s.req.txn];
        x.alloc = cycle + 1;
        pending[line_key(s.req.core, s.req.line)] = x;
        if (s.req.evict_credit) evict_credits--;
        else credits--;
      end
      if (s.credit) credits++;
      if (s.evict_credit) evict_credits++;

      // lookup issue, which also names the tracker of a request
      for (t = 0; t < TRACKERS; t++) begin
        if (s.op_grant[t]) begin
          tp_op_t op;
          op = s.op[t];
          if (op.op == TP_READ) read_grants++;
          if (op.op inside {TP_READ, TP_EVICT, TP_WRITEBACK}) begin
            longint unsigned key;
            key = line_key(op.core, op.line);

            // A tracker granted for a new request before its delivery report was freed early.
            // The old request is dropped from the phase sums and counted.
            if (trk[t].bound && pending.exists(key)) begin
              if (in_window(cycle)) freed_early++;
              owner[trk[t].core][trk[t].txn] = -1;
              trk[t] = '{default: 0};
            end

            if (!trk[t].bound && pending.exists(key)) begin
              trk[t] = pending[key];
              trk[t].bound = 1'b1;
              pending.delete(key);
              owner[trk[t].core][trk[t].txn] = t;
            end else if (!trk[t].bound && window_open) begin
              unmatched++;
            end
          end
          if (trk[t].bound && !trk[t].miss) begin
            trk[t].grants++;
            trk[t].issue = cycle;
          end
        end
      end

      // memory, where the AXI id is the tracker
      if (s.arvalid && s.arready) begin
        t = int'(s.ar.id);
        if (trk[t].bound) begin
          trk[t].miss = 1'b1;
          trk[t].ar = cycle;
        end
      end
      if (s.rvalid && s.rready) begin
        t = int'(s.r.id);
        if (trk[t].bound && trk[t].miss && trk[t].r_first == 0) trk[t].r_first = cycle;
      end

      // first data beat and acknowledgement at the core ports
      for (int c = 0; c < NUM_CORES; c++) begin
        if (s.core_rdata_valid[c] && s.core_rdata_ready[c] && !s.core_rdata[c].beat) begin
          t = owner[c][s.core_rdata[c].txn];
          if (t >= 0 && trk[t].core_beat == 0) trk[t].core_beat = cycle;
        end
        if (s.core_rsp_valid[c] && s.core_rsp_ready[c]) begin
          t = owner[c][s.core_rsp[c].txn];
          if (t >= 0 && trk[t].ack == 0) trk[t].ack = cycle;
        end
      end

      // delivery reports
      for (t = 0; t < TRACKERS; t++) begin
        if (s.deliver[t] && trk[t].bound) begin
          trk[t].delivered = 1'b1;
          trk[t].deliver = cycle;
        end
      end

      // An acknowledgement sent without a tracker index comes from a queue and gets no delivery
      // report, so its tracker has freed at some earlier cycle that no port shows. It is retired
      // here, which counts its hold up to the acknowledgement.
      if (s.rsp_valid && s.rsp_grant.valid && int'(s.rsp.tracker) >= TRACKERS) begin
        t = owner[s.rsp_grant.core][s.rsp.rsp.txn];
        if (t >= 0) begin
          trk[t].deliver = cycle;
          if (trk[t].ack == 0) trk[t].ack = cycle;
          if (in_window(cycle)) acks_queued++;
          retire(t, cycle);
        end
      end
    endfunction

    function real average(longint unsigned sum, longint unsigned count);
      return count == 0 ? 0.0 : real'(sum) / real'(count);
    endfunction

    function void row(string label, real value, string unit);
      string padded;
      padded = label;
      while (padded.len() < 50) padded = {padded, " "};
      $display("PERF   %s %8.2f  %s", padded, value, unit);
    endfunction

    function void report(string name, bit dirty);
      real rate_miss;
      real rate_evict;
      rate_miss = average(misses, cycles);
      rate_evict = average(evictions, cycles);
      $display("PERF %s: slice 0, %0d cycles, %0d misses and %0d evictions retired", name, cycles, misses, evictions);

      $display("PERF miss phases, average cycles per miss");
      row("ingress acceptance to tracker allocation", average(miss_sum[MISS_ACCEPT_ALLOC], misses), "");
      row("tracker allocation to lookup issue", average(miss_sum[MISS_ALLOC_ISSUE], misses), "");
      row("lookup issue to AR handshake", average(miss_sum[MISS_ISSUE_AR], misses), "");
      row("AR handshake to first R beat", average(miss_sum[MISS_AR_R], misses), "");
      row("first R beat to first core beat", average(miss_sum[MISS_R_CORE], misses), "");
      row("first core beat to delivery report", average(miss_sum[MISS_CORE_DELIVER], misses), "");
      row("first core beat to tracker free", average(miss_sum[MISS_CORE_FREE], misses), "");
      row("ingress acceptance to tracker free", average(miss_sum[MISS_ACCEPT_FREE], misses), "");
      row("tracker held (allocation to free)", average(miss_sum[MISS_ALLOC_FREE], misses), "");
      row("lookups replayed per miss", average(miss_replays, misses), "");

      $display("PERF eviction phases, average cycles per Evict or WriteBack");
      row("ingress acceptance to tracker allocation", average(evict_sum[EVICT_ACCEPT_ALLOC], evictions), "");
      row("tracker allocation to lookup issue", average(evict_sum[EVICT_ALLOC_ISSUE], evictions), "");
      row("lookup issue to acknowledgement at the core", average(evict_sum[EVICT_ISSUE_ACK], evictions), "");
      row("acknowledgement to delivery report", average(evict_sum[EVICT_ACK_DELIVER], evictions), "");
      row("delivery report to tracker free", average(evict_sum[EVICT_DELIVER_FREE], evictions), "");
      row("tracker held (allocation to free)", average(evict_sum[EVICT_ALLOC_FREE], evictions), "");

      $display("PERF utilization over the window");
      row("misses retired", rate_miss, "per cycle");
      row("tag pipeline issue slots used", average(grants, cycles), "grants per cycle");
      row("TP_READ grants", average(read_grants, cycles), "per cycle");
      row("cycles with an operation waiting and no grant", average(waiting_ungranted, cycles), "of cycles");
      row("data array read return", average(data_beats, cycles), "beats per cycle");
      row("array write ports", average(write_beats, cycles), "beats per cycle");
      row("array write refused", average(write_stalls, cycles), "port cycles per cycle");
      row("AXI AR", average(ar_count, cycles), "per cycle");
      row("AXI R", average(r_beats, cycles), "beats per cycle");
      row("AXI W", average(w_beats, cycles), "beats per cycle");
      row($sformatf("trackers busy, average of %0d", TRACKERS), average(busy_sum, cycles), "trackers");
      row("trackers busy, maximum", real'(busy_max), "trackers");
      row($sformatf("eviction trackers busy, average of %0d", EVICT_TRACKERS), average(evict_busy_sum, cycles), "trackers");
      row("general trackers held by evictions, average", average(evict_general_sum, cycles), "trackers");
      row($sformatf("ingress credits held, average of %0d", GENERAL_TRACKERS - 1), cycles == 0 ? 0.0 : real'(credit_sum) / real'(cycles), "credits");
      row("ingress credits held, minimum", real'(credit_min), "credits");
      row("ingress credits exhausted", average(credit_empty, cycles), "of cycles");
      row($sformatf("eviction credits held, average of %0d", EVICT_TRACKERS), cycles == 0 ? 0.0 : real'(evict_credit_sum) / real'(cycles), "credits");
      row("eviction credits exhausted", average(evict_credit_empty, cycles), "of cycles");
      row("evictions sent on a general credit", average(evictions_general, evictions_sent), "of evictions");
      if (dirty) begin
        row($sformatf("writeback buffer entries in use, average of %0d", WB_ENTRIES), average(wb_sum, cycles), "entries");
        row("writeback buffer entries in use, maximum", real'(wb_max), "entries");
      end

      $display("PERF sizing, rate times cycles held");
      row("trackers held by misses", rate_miss * average(miss_sum[MISS_ALLOC_FREE], misses), "trackers");
      row("trackers held by evictions", rate_evict * average(evict_sum[EVICT_ALLOC_FREE], evictions), "trackers");
      if (acks_queued != 0)
        $display("PERF %0d acknowledgements left a queue, and their hold is counted to the acknowledgement", acks_queued);
      if (unmatched != 0 || miss_incomplete != 0 || hits != 0 || freed_early != 0)
        $display("PERF not in the phases: %0d grants without a request, %0d misses incomplete, %0d hits, %0d freed before delivery",
                 unmatched, miss_incomplete, hits, freed_early);
    endfunction
  endclass

  sol_perf_stats perf_stats = new();

endpackage

module sol_perf_mon
  import sol_pkg::*;
  import sol_perf_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic        [NUM_CORES-1:0]    core_req_valid_i,
  input logic        [NUM_CORES-1:0]    core_req_ready_i,
  input core_req_t   [NUM_CORES-1:0]    core_req_i,
  input logic        [NUM_CORES-1:0]    core_rdata_valid_i,
  input logic        [NUM_CORES-1:0]    core_rdata_ready_i,
  input core_rdata_t [NUM_CORES-1:0]    core_rdata_i,
  input logic        [NUM_CORES-1:0]    core_rsp_valid_i,
  input logic        [NUM_CORES-1:0]    core_rsp_ready_i,
  input core_rsp_t   [NUM_CORES-1:0]    core_rsp_i,
  input logic                           req_valid_i,
  input slc_req_t                       req_i,
  input logic                           credit_i,
  input logic                           evict_credit_i,
  input trk_vec_t                       deliver_i,
  input logic                           rsp_valid_i,
  input slc_rsp_t                       rsp_i,
  input slc_grant_t                     rsp_grant_i,
  input logic        [TRACKERS-1:0]     op_valid_i,
  input tp_op_t      [TRACKERS-1:0]     op_i,
  input logic        [TRACKERS-1:0]     op_grant_i,
  input logic        [RELOC_SLOTS-1:0]  move_grant_i,
  input loc_rec_t    [TRACKERS-1:0]     loc_i,
  input logic                           data_rsp_valid_i,
  input logic        [BANKS-1:0]  data_wr_valid_i,
  input logic        [BANKS-1:0]  data_wr_ready_i,
  input logic        [WB_W:0]           wb_free_i,
  input logic                           arvalid_i,
  input logic                           arready_i,
  input axi_ax_t                        ar_i,
  input logic                           rvalid_i,
  input logic                           rready_i,
  input axi_r_t                         r_i,
  input logic                           wvalid_i,
  input logic                           wready_i
);

  perf_sample_t sampled;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      perf_stats.reset();
    end else begin
      sampled.core_req_valid = core_req_valid_i;
      sampled.core_req_ready = core_req_ready_i;
      sampled.core_req = core_req_i;
      sampled.core_rdata_valid = core_rdata_valid_i;
      sampled.core_rdata_ready = core_rdata_ready_i;
      sampled.core_rdata = core_rdata_i;
      sampled.core_rsp_valid = core_rsp_valid_i;
      sampled.core_rsp_ready = core_rsp_ready_i;
      sampled.core_rsp = core_rsp_i;
      sampled.req_valid = req_valid_i;
      sampled.req = req_i;
      sampled.credit = credit_i;
      sampled.evict_credit = evict_credit_i;
      sampled.deliver = deliver_i;
      sampled.rsp_valid = rsp_valid_i;
      sampled.rsp = rsp_i;
      sampled.rsp_grant = rsp_grant_i;
      sampled.op_valid = op_valid_i;
      sampled.op = op_i;
      sampled.op_grant = op_grant_i;
      sampled.move_grant = move_grant_i;
      sampled.loc = loc_i;
      sampled.data_rsp_valid = data_rsp_valid_i;
      sampled.data_wr_valid = data_wr_valid_i;
      sampled.data_wr_ready = data_wr_ready_i;
      sampled.wb_free = wb_free_i;
      sampled.arvalid = arvalid_i;
      sampled.arready = arready_i;
      sampled.ar = ar_i;
      sampled.rvalid = rvalid_i;
      sampled.rready = rready_i;
      sampled.r = r_i;
      sampled.wvalid = wvalid_i;
      sampled.wready = wready_i;
      perf_stats.sample(sampled);
    end
  end

endmodule

package sol_core_pkg;
  import sol_pkg::*;
  import sol_tb_pkg::*;
  import sol_ref_pkg::*;

  class sol_core_agent;
    // wdata and snprsp held back longer than this count as blocked
    localparam int unsigned HOLD_LIMIT = 48;

    typedef struct {
      mesi_e           state;
      line_data_t      data;
      line_poison_t    poison;
      longint unsigned order;
    } cline_t;

    typedef struct {
      bit              valid;
      req_op_e         op;
      line_t           line;
      bit              store_after;
      bit              sent;
      longint unsigned start;
      bit              beat0;
      beat_data_t      data0;
      poison_t         poison0;
      logic            err0;
      grant_e          state0;
      bit              first_seen;
      bit              lost;
      bit              snooped;
      bit              overdue;
      bit              behind_write;
      mesi_e           evict_state;
      line_data_t      wb_data;
      found_e          found;
    } pending_t;

    typedef struct {
      wdata_kind_e kind;
      snoop_tag_t  tag;
      line_data_t  data;
    } wline_t;

    typedef struct {
      core_snprsp_t    rsp;
      line_data_t      data;
      longint unsigned due;
    } answer_t;

    int unsigned core;
    sol_core_ctl ctl;

    cline_t cache[line_t];
    pending_t pend[MAX_TXN];
    int unsigned line_txn[line_t];
    int unsigned fills_pending;
    int unsigned txn_next;
    core_req_t req_q[$];
    wline_t wdata_q[$];
    answer_t answer_q[$];
    longint unsigned store_count;
    longint unsigned fill_order;
    int wait_left;

    bit sending_beat1;
    bit expect_beat1;
    txn_t beat1_txn;
    int unsigned rsp_run;
    int unsigned rdata_run;
    int unsigned snp_run;
    int unsigned wdata_hold;
    int unsigned snprsp_hold;

    logic prev_rsp_stall;
    logic prev_rdata_stall;
    logic prev_snp_stall;
    core_rsp_t prev_rsp;
    core_rdata_t prev_rdata;
    core_snp_t prev_snp;

    // port values, outputs as driven in the current cycle
    logic req_valid;
    core_req_t req;
    logic wdata_valid;
    core_wdata_t wdata;
    logic snprsp_valid;
    core_snprsp_t snprsp;
    logic rsp_ready;
    logic rdata_ready;
    logic snp_ready;
    logic in_req_ready;
    logic in_wdata_ready;
    logic in_rsp_valid;
    core_rsp_t in_rsp;
    logic in_rdata_valid;
    core_rdata_t in_rdata;
    logic in_snp_valid;
    core_snp_t in_snp;
    logic in_snprsp_ready;

    function new(int unsigned index);
      core = index;
      reset_state();
    endfunction

    // requests transferred and not yet answered whose line belongs to a slice
    function int unsigned outstanding_to(int unsigned slice);
      int unsigned count;
      count = 0;
      for (int t = 0; t < MAX_TXN; t++)
        if (pend[t].valid && pend[t].sent && home_slice(pend[t].line) == slice) count++;
      return count;
    endfunction

    function mesi_e state_of(line_t line);
      if (!cache.exists(line)) return MESI_I;
      return cache[line].state;
    endfunction

    function string who();
      return $sformatf("core %0d", core);
    endfunction

    function bit tracing(line_t line);
      return trace_on && line == trace_line;
    endfunction

    // the core's view of a line, for failure messages
    function string describe(line_t line);
      string text;
      text = cache.exists(line) ? $sformatf("held in %s", cache[line].state.name()) : "not held";
      if (line_busy(line)) begin
        pending_t p;
        p = pend[line_txn[line]];
        text = {text, $sformatf(", %s transaction %0d %s since cycle %0d%s%s", p.op.name(), line_txn[line],
                                p.sent ? "sent" : "queued", p.start, p.snooped ? ", already answered a snoop" : "",
                                p.lost ? ", copy lost" : "")};
      end else begin
        text = {text, ", no request in flight"};
      end
      return text;
    endfunction

    function bit line_busy(line_t line);
      return line_txn.exists(line);
    endfunction

    function bit slot_free();
      return cache.size() + fills_pending < CORE_LINES;
    endfunction

    function void reset_state();
      if (ctl == null) ctl = core_ctl[core];
      cache.delete();
      line_txn.delete();
      req_q.delete();
      wdata_q.delete();
      answer_q.delete();
      for (int t = 0; t < MAX_TXN; t++) pend[t].valid = 1'b0;
      fills_pending = 0;
      txn_next = 0;
      wait_left = -1;
      sending_beat1 = 1'b0;
      expect_beat1 = 1'b0;
      rsp_run = 0;
      rdata_run = 0;
      snp_run = 0;
      wdata_hold = 0;
      snprsp_hold = 0;
      prev_rsp_stall = 1'b0;
      prev_rdata_stall = 1'b0;
      prev_snp_stall = 1'b0;
      req_valid = 1'b0;
      req = '0;
      wdata_valid = 1'b0;
      wdata = '0;
      snprsp_valid = 1'b0;
      snprsp = '0;
      rsp_ready = 1'b0;
      rdata_ready = 1'b0;
      snp_ready = 1'b0;
      if (ctl != null) begin
        ctl.cmd_q.delete();
        ctl.keep_until.delete();
        ctl.outstanding = 0;
        ctl.busy = 1'b0;
        ctl.req_ready_first_cycle = 0;
      end
    endfunction

    // local accesses

    function void local_load(line_t line);
      ctl.hits_local++;
      ref_model.check_load(core, line, cache[line].data, cache[line].poison);
    endfunction

    function void local_store(line_t line);
      int unsigned word;
      logic [WORD_W-1:0] value;
      if (cache[line].poison != '0) return;
      word = $urandom_range(LINE_WORDS - 1);
      store_count++;
      value = store_word(core, store_count);
      cache[line].state = MESI_M;
      cache[line].data[word*WORD_W+:WORD_W] = value;
      ref_model.set_state(core, line, MESI_M);
      ref_model.store(core, line, word, value);
      ctl.stores++;
    endfunction

    // requests

    function int alloc_txn();
      for (int i = 0; i < MAX_TXN; i++) begin
        int unsigned t;
        t = (txn_next + i) % MAX_TXN;
        if (!pend[t].valid) begin
          txn_next = (t + 1) % MAX_TXN;
          return t;
        end
      end
      return -1;
    endfunction

    function void start_request(req_op_e op, line_t line, bit store_after);
      int t;
      core_req_t request;
      t = alloc_txn();
      if (t < 0) begin
        fail($sformatf("%s: no free transaction id", who()));
        return;
      end
      pend[t].valid = 1'b1;
      pend[t].sent = 1'b0;
      pend[t].start = 0;
      pend[t].beat0 = 1'b0;
      pend[t].first_seen = 1'b0;
      pend[t].lost = 1'b0;
      pend[t].snooped = 1'b0;
      pend[t].overdue = 1'b0;
      pend[t].behind_write = 1'b0;
      pend[t].evict_state = MESI_I;
      pend[t].op = op;
      pend[t].line = line;
      pend[t].store_after = store_after;
      pend[t].found = ref_model.found(core, line);
      line_txn[line] = t;
      ctl.outstanding++;
      ctl.requests++;
      if (op == REQ_EVICT || op == REQ_WRITEBACK) begin
        pend[t].evict_state = cache[line].state;
        pend[t].wb_data = cache[line].data;
        if (pend[t].found == FOUND_NO_HOLDER) pend[t].found = FOUND_REQUESTER_HOLDS;
        cache.delete(line);
        ref_model.set_state(core, line, MESI_I);
        ref_model.set_evicting(core, line, 1'b1);
      end else begin
        ref_model.set_reading(core, line, 1'b1);
        if (op == REQ_UPGRADE) begin
          if (pend[t].found == FOUND_NO_HOLDER) pend[t].found = FOUND_REQUESTER_HOLDS;
        end else begin
          fills_pending++;
        end
      end
      request.op = op;
      request.line = line;
      request.txn = txn_t'(t);
      request.part = ctl.part;
      req_q.push_back(request);
      if (tracing(line)) note($sformatf("%s: %s of %s queued as transaction %0d", who(), op.name(), hex_line(line), t));
    endfunction

    function void evict_line(line_t line);
      start_request(cache[line].state == MESI_M ? REQ_WRITEBACK : REQ_EVICT, line, 1'b0);
    endfunction

    function bit kept(line_t line);
      return ctl.keep_until.exists(line) && ctl.keep_until[line] > cycle;
    endfunction

    // drop stale keeps
    function void prune_keep();
      line_t gone[$];
      foreach (ctl.keep_until[line]) if (!kept(line) || !cache.exists(line)) gone.push_back(line);
      foreach (gone[i]) ctl.keep_until.delete(gone[i]);
    endfunction

    function void keep_fill(line_t line);
      if (ctl.keep_pct == 0 || $urandom_range(99) >= ctl.keep_pct) return;
      prune_keep();
      if (ctl.keep_until.size() >= ctl.keep_max) return;
      ctl.keep_until[line] = cycle + 64'($urandom_range(ctl.keep_max_cycles, ctl.keep_min_cycles));
    endfunction

    // pick a cached line with no request in flight, the oldest one in stream mode, and a kept
    // line only for a flush
    function bit pick_victim(output line_t victim, input bit oldest, input bit any = 1'b0);
      int unsigned count;
      int unsigned skip;
      longint unsigned best;
      bit found;
      found = 1'b0;
      count = 0;
      foreach (cache[line]) if (!line_busy(line) && (any || !kept(line))) count++;
      if (count == 0) return 1'b0;
      skip = $urandom_range(count - 1);
      best = '1;
      foreach (cache[line]) begin
        if (line_busy(line) || (!any && kept(line))) continue;
        if (oldest) begin
          if (cache[line].order < best) begin
            best = cache[line].order;
            victim = line;
            found = 1'b1;
          end
        end else if (skip == 0) begin
          victim = line;
          return 1'b1;
        end else skip--;
      end
      return found;
    endfunction

    // make room for a fill, true when a slot is free now
    function bit need_slot(bit oldest);
      line_t victim;
      if (slot_free()) return 1'b1;
      if (ctl.outstanding < ctl.max_outstanding && pick_victim(victim, oldest)) evict_line(victim);
      return slot_free();
    endfunction

    // one load or store, true when done or issued
    function bit access(line_t line, bit is_store, bit oldest);
      if (line_busy(line)) return 1'b0;
      if (cache.exists(line)) begin
        if (!is_store) begin
          local_load(line);
          return 1'b1;
        end
        if (cache[line].poison != '0) return 1'b1;
        if (cache[line].state == MESI_S) begin
          if (ctl.outstanding >= ctl.max_outstanding) return 1'b0;
          start_request(REQ_UPGRADE, line, 1'b1);
          return 1'b1;
        end
        local_store(line);
        return 1'b1;
      end
      if (ctl.outstanding >= ctl.max_outstanding) return 1'b0;
      if (!need_slot(oldest)) return 1'b0;
      if (ctl.outstanding >= ctl.max_outstanding) return 1'b0;
      start_request(is_store ? REQ_READ_UNIQUE : REQ_READ_SHARED, line, is_store);
      return 1'b1;
    endfunction

    function bit run_command(core_cmd_t cmd);
      line_t victim;
      case (cmd.kind)
        CMD_WAIT: begin
          if (wait_left < 0) wait_left = cmd.cycles;
          if (wait_left == 0) begin
            wait_left = -1;
            return 1'b1;
          end
          wait_left--;
          return 1'b0;
        end
        CMD_FLUSH: begin
          if (cache.size() == 0) return 1'b1;
          if (ctl.outstanding < ctl.max_outstanding && pick_victim(victim, 1'b0, 1'b1)) evict_line(victim);
          return 1'b0;
        end
        CMD_LOAD: return access(cmd.line, 1'b0, 1'b0);
        CMD_STORE: return access(cmd.line, 1'b1, 1'b0);
        default: ;
      endcase
      if (line_busy(cmd.line) || ctl.outstanding >= ctl.max_outstanding) return 1'b0;
      case (cmd.kind)
        CMD_READ_SHARED, CMD_READ_UNIQUE: begin
          if (cache.exists(cmd.line)) begin
            fail($sformatf("%s: directed read of %s that the core holds", who(), hex_line(cmd.line)));
            return 1'b1;
          end
          if (!need_slot(1'b0)) return 1'b0;
          if (ctl.outstanding >= ctl.max_outstanding) return 1'b0;
          start_request(cmd.kind == CMD_READ_SHARED ? REQ_READ_SHARED : REQ_READ_UNIQUE, cmd.line,
                        cmd.store_after);
        end
        CMD_UPGRADE: begin
          // a copy lost to another core's request turns the Upgrade into a store
          if (!cache.exists(cmd.line) || cache[cmd.line].state != MESI_S) return access(cmd.line, 1'b1, 1'b0);
          start_request(REQ_UPGRADE, cmd.line, cmd.store_after);
        end
        CMD_EVICT: begin
          // a line already taken by another core's request has nothing to evict
          if (cache.exists(cmd.line)) evict_line(cmd.line);
        end
        default: ;
      endcase
      return 1'b1;
    endfunction

    function void random_op();
      int unsigned pick;
      line_t line;
      line_t victim;
      longint unsigned sent;
      if (ctl.outstanding >= ctl.max_outstanding || req_q.size() > 2) return;
      if ($urandom_range(99) >= ctl.issue_pct) return;
      if (ctl.stream_on) begin
        if (access(ctl.stream_next, ctl.stream_dirty, 1'b1))
          ctl.stream_next = ctl.stream_next + line_t'(ctl.stream_step);
        return;
      end
      // local hits do not use up the cycle
      sent = ctl.requests;
      for (int attempt = 0; attempt < 4 && ctl.requests == sent; attempt++) begin
        pick = $urandom_range(ctl.w_load + ctl.w_store + ctl.w_evict - 1);
        if (pick < ctl.w_evict) begin
          if (pick_victim(victim, 1'b0)) evict_line(victim);
          return;
        end
        if (ctl.footprint.size() == 0) return;
        line = ctl.footprint[$urandom_range(ctl.footprint.size() - 1)];
        void'(access(line, pick >= ctl.w_evict + ctl.w_load, 1'b0));
      end
    endfunction

    function void generate_ops();
      if (ctl.cmd_q.size() > 0) begin
        if (run_command(ctl.cmd_q[0])) void'(ctl.cmd_q.pop_front());
      end else if (ctl.random_on) begin
        random_op();
      end
    endfunction

    // responses

    function void complete(int unsigned t);
      longint unsigned took;
      longint unsigned bound;
      if (tracing(pend[t].line))
        note($sformatf("%s: %s of %s complete, state %s", who(), pend[t].op.name(), hex_line(pend[t].line),
                       state_of(pend[t].line).name()));

      // the watchdog looks every 16 cycles, so the answer is checked as well
      took = cycle - pend[t].start;
      if (took > longest_took || took > completion_bound()) begin
        bound = transaction_bound(pend[t].start, pend[t].op != REQ_EVICT && pend[t].op != REQ_WRITEBACK);
        if (took > longest_took) begin
          longest_took = took;
          longest_bound = bound;
          longest_what = $sformatf("%s %s of %s at cycle %0d", who(), pend[t].op.name(), hex_line(pend[t].line),
                                   pend[t].start);
        end
        if (took > bound && !pend[t].overdue)
          fail($sformatf("%s: %s of %s answered after %0d cycles (bound %0d)", who(), pend[t].op.name(),
                         hex_line(pend[t].line), took, bound));
      end
      pend[t].valid = 1'b0;
      line_txn.delete(pend[t].line);
      ctl.outstanding--;
    endfunction

    function bit known_txn(txn_t txn, string channel);
      if (!pend[txn].valid || !pend[txn].sent) begin
        fail($sformatf("%s: %s for transaction %0d that is not outstanding", who(), channel, txn));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void take_rsp(core_rsp_t rsp);
      int unsigned t;
      line_t line;
      if (!known_txn(rsp.txn, "rsp")) return;
      t = int'(rsp.txn);
      line = pend[t].line;
      check(rsp.err == 1'b0, $sformatf("%s: rsp err set for %s", who(), hex_line(line)));
      case (rsp.kind)
        RSP_GRANT_E: begin
          if (pend[t].op != REQ_UPGRADE) begin
            fail($sformatf("%s: dataless grant for %s of %s", who(), pend[t].op.name(), hex_line(line)));
            return;
          end
          if (!cache.exists(line) || cache[line].state != MESI_S) begin
            fail($sformatf("%s: dataless grant for %s after the core lost its copy", who(), hex_line(line)));
            return;
          end
          pass();
          cache[line].state = MESI_E;
          ref_model.set_state(core, line, MESI_E);
          ref_model.set_reading(core, line, 1'b0);
          ref_model.grant(core, line, REQ_UPGRADE, GRANT_E, '0, '0, 1'b0, 1'b1);
          ref_model.cov.req(REQ_UPGRADE, pend[t].found);
          if (pend[t].store_after) local_store(line);
        end
        RSP_EVICT_ACK: begin
          if (pend[t].op != REQ_EVICT) begin
            fail($sformatf("%s: Evict acknowledgement for %s of %s", who(), pend[t].op.name(), hex_line(line)));
            return;
          end
          pass();
          ref_model.set_evicting(core, line, 1'b0);
          ref_model.cov.req(REQ_EVICT, pend[t].snooped ? FOUND_NO_HOLDER : pend[t].found);
        end
        RSP_WB_ACK: begin
          if (pend[t].op != REQ_WRITEBACK) begin
            fail($sformatf("%s: WriteBack acknowledgement for %s of %s", who(), pend[t].op.name(),
                           hex_line(line)));
            return;
          end
          pass();
          ref_model.set_evicting(core, line, 1'b0);
          if (pend[t].snooped) ref_model.cov.race(RACE_STALE_WRITEBACK);
          ref_model.cov.req(REQ_WRITEBACK, pend[t].snooped ? FOUND_OTHER_OWNER : pend[t].found);
        end
        default: begin
          fail($sformatf("%s: rsp kind %0d", who(), rsp.kind));
          return;
        end
      endcase
      complete(t);
    endfunction

    function void take_rdata(core_rdata_t beat);
      int unsigned t;
      line_t line;
      line_data_t data;
      line_poison_t poison;
      grant_e state;
      if (!known_txn(beat.txn, "rdata")) return;
      t = int'(beat.txn);
      line = pend[t].line;
      if (pend[t].op == REQ_EVICT || pend[t].op == REQ_WRITEBACK) begin
        fail($sformatf("%s: data response to %s of %s", who(), pend[t].op.name(), hex_line(line)));
        return;
      end
      if (beat.beat == 1'b0) begin
        if (pend[t].beat0) fail($sformatf("%s: second beat 0 for %s", who(), hex_line(line)));
        pend[t].beat0 = 1'b1;
        pend[t].data0 = beat.data;
        pend[t].poison0 = beat.poison;
        pend[t].err0 = beat.err;
        pend[t].state0 = beat.state;
        return;
      end
      if (!pend[t].beat0) begin
        fail($sformatf("%s: beat 1 before beat 0 for %s", who(), hex_line(line)));
        return;
      end
      check(beat.err == pend[t].err0, $sformatf("%s: err differs between beats of %s", who(), hex_line(line)));
      check(beat.state == pend[t].state0,
            $sformatf("%s: state differs between beats of %s", who(), hex_line(line)));
      data = {beat.data, pend[t].data0};
      poison = {beat.poison, pend[t].poison0};
      state = pend[t].state0;
      ref_model.set_reading(core, line, 1'b0);
      if (pend[t].op == REQ_UPGRADE) begin
        if (!pend[t].lost) begin
          fail($sformatf("%s: Upgrade of %s answered with data while the core is still a sharer", who(),
                         hex_line(line)));
          if (cache.exists(line)) cache.delete(line);
        end else begin
          ref_model.cov.race(RACE_UPGRADE_LOST);
          fills_pending--;
        end
        ref_model.cov.req(REQ_UPGRADE, FOUND_OTHER_OWNER);
      end else begin
        fills_pending--;
        ref_model.cov.req(pend[t].op, pend[t].found);
      end
      if (pend[t].err0 || beat.err) begin
        ctl.errors_seen++;
        if (cache.exists(line)) cache.delete(line);
        ref_model.set_state(core, line, MESI_I);
        ref_model.grant(core, line, pend[t].op, state, data, poison, 1'b1, 1'b0);
        complete(t);
        return;
      end
      if (poison != '0) ctl.poison_seen++;
      fill_order++;
      cache[line] = '{state: state == GRANT_E ? MESI_E : MESI_S, data: data, poison: poison, order: fill_order};
      ref_model.set_state(core, line, state == GRANT_E ? MESI_E : MESI_S);
      ref_model.grant(core, line, pend[t].op, state, data, poison, 1'b0, 1'b0);
      ctl.lines_received++;
      ctl.read_latency_sum += cycle - pend[t].start;
      keep_fill(line);
      if (pend[t].store_after && state == GRANT_E) local_store(line);
      complete(t);

      // after complete, which would otherwise clear the new request's entry in line_txn
      if (ctl.stream_on && ctl.stream_writeback_at_grant) evict_line(line);
    endfunction

    // snoops

    function void take_snoop(core_snp_t snp);
      answer_t answer;
      bit legal;
      line_t line;
      int unsigned t;
      line = snp.line;
      legal = 1'b1;
      ctl.snoops++;
      answer.rsp.tag = snp.tag;
      answer.rsp.held = 1'b0;
      answer.rsp.dirty = 1'b0;
      answer.data = '0;
      if (line_busy(line) && (pend[line_txn[line]].op == REQ_EVICT || pend[line_txn[line]].op == REQ_WRITEBACK)) begin
        t = line_txn[line];
        if (!ref_model.other_reading(core, line)) begin
          ref_model.cov.victim(pend[t].op == REQ_WRITEBACK ? VICTIM_WRITEBACK : VICTIM_EVICTING);
          ref_model.victim_snoop(core, line, snp.op);
        end
        // the WriteBack data goes to the first snoop only, later snoops find the line gone
        if (pend[t].op == REQ_WRITEBACK) begin
          if (!pend[t].snooped) begin
            answer.rsp.held = 1'b1;
            answer.rsp.dirty = 1'b1;
            answer.data = pend[t].wb_data;
          end else begin
            ref_model.cov.race(RACE_SECOND_SNOOP);
          end
          ref_model.cov.race(RACE_WRITEBACK_SNOOP);
        end else begin
          if (snp.op == SNP_DOWNGRADE && pend[t].evict_state == MESI_S) legal = 1'b0;
          ref_model.cov.race(RACE_EVICT_SNOOP);
        end
        pend[t].snooped = 1'b1;
      end else if (cache.exists(line)) begin
        answer.rsp.held = 1'b1;
        if (!ref_model.other_reading(core, line)) begin
          ref_model.victim_snoop(core, line, snp.op);
          case (cache[line].state)
            MESI_S: ref_model.cov.victim(VICTIM_SHARED);
            MESI_E: ref_model.cov.victim(VICTIM_EXCLUSIVE);
            default: ref_model.cov.victim(VICTIM_MODIFIED);
          endcase
        end
        case (cache[line].state)
          MESI_M: begin
            answer.rsp.dirty = 1'b1;
            answer.data = cache[line].data;
          end
          MESI_S: begin
            if (snp.op == SNP_DOWNGRADE) legal = 1'b0;
          end
          default: ;
        endcase
        if (snp.op == SNP_INVALIDATE) begin
          if (line_busy(line) && pend[line_txn[line]].op == REQ_UPGRADE) begin
            pend[line_txn[line]].lost = 1'b1;
            fills_pending++;
          end
          cache.delete(line);
          ref_model.set_state(core, line, MESI_I);
        end else if (cache[line].state != MESI_S) begin
          cache[line].state = MESI_S;
          ref_model.set_state(core, line, MESI_S);
        end
      end else begin
        legal = 1'b0;
      end
      if (!legal && !ctl.allow_unheld_snoop)
        fail($sformatf("%s: %s of %s (tag slice %0d tracker %0d) is illegal: %s", who(), snp.op.name(), hex_line(line),
                       snp.tag.slice, snp.tag.tracker, describe(line)));
      else pass();
      if (tracing(line))
        note($sformatf("%s: %s of %s from slice %0d tracker %0d answered held %0d dirty %0d", who(), snp.op.name(),
                       hex_line(line), snp.tag.slice, snp.tag.tracker, answer.rsp.held, answer.rsp.dirty));
      answer.due = cycle + 64'(ctl.snp_delay_max > ctl.snp_delay_min ?
                               $urandom_range(ctl.snp_delay_max, ctl.snp_delay_min) : ctl.snp_delay_min);
      answer_q.push_back(answer);
    endfunction

    // channel checks from the core side

    function void check_stable();
      if (prev_rsp_stall)
        check(in_rsp_valid && in_rsp == prev_rsp, $sformatf("%s: rsp dropped or changed before ready", who()));
      if (prev_rdata_stall)
        check(in_rdata_valid && in_rdata == prev_rdata,
              $sformatf("%s: rdata dropped or changed before ready", who()));
      if (prev_snp_stall)
        check(in_snp_valid && in_snp == prev_snp, $sformatf("%s: snp dropped or changed before ready", who()));
      if (expect_beat1) begin
        check(in_rdata_valid && in_rdata.beat == 1'b1 && in_rdata.txn == beat1_txn,
              $sformatf("%s: beat 1 of transaction %0d not presented in the cycle after beat 0", who(),
                        beat1_txn));
        expect_beat1 = 1'b0;
      end
      prev_rsp_stall = in_rsp_valid && !rsp_ready;
      prev_rdata_stall = in_rdata_valid && !rdata_ready;
      prev_snp_stall = in_snp_valid && !snp_ready;
      prev_rsp = in_rsp;
      prev_rdata = in_rdata;
      prev_snp = in_snp;
    endfunction

    function void check_watchdog();
      longint unsigned normal;
      longint unsigned bound;
      normal = completion_bound();
      for (int t = 0; t < MAX_TXN; t++) begin
        if (!pend[t].valid || !pend[t].sent || pend[t].overdue || cycle - pend[t].start <= normal) continue;
        bound = transaction_bound(pend[t].start, pend[t].op != REQ_EVICT && pend[t].op != REQ_WRITEBACK);
        if (cycle - pend[t].start > bound) begin
          pend[t].overdue = 1'b1;
          fail($sformatf("%s: %s of %s not complete after %0d cycles (bound %0d)", who(), pend[t].op.name(),
                         hex_line(pend[t].line), cycle - pend[t].start, bound));
        end
      end
    endfunction

    function logic roll_ready(int unsigned pct, ref int unsigned run);
      logic ready;
      ready = $urandom_range(99) < pct || run >= 3;
      run = ready ? 0 : run + 1;
      return ready;
    endfunction

    function bit stalled();
      int unsigned period;
      if (ctl.stall_low == 0) return 1'b0;
      period = ctl.stall_low + ctl.stall_high;
      return (cycle + 64'(core * 37)) % 64'(period) < 64'(ctl.stall_low);
    endfunction

    // one clock edge: take this cycle's transfers, then choose the next outputs
    function void step();
      logic req_valid_d;
      core_req_t req_d;
      logic wdata_valid_d;
      core_wdata_t wdata_d;
      logic snprsp_valid_d;
      core_snprsp_t snprsp_d;
      check_stable();

      // snoops see the state before this cycle's grants
      if (in_snp_valid && snp_ready) take_snoop(in_snp);

      if (in_rdata_valid && rdata_ready) begin
        if (in_rdata.beat == 1'b0) begin
          expect_beat1 = 1'b1;
          beat1_txn = in_rdata.txn;
        end
        take_rdata(in_rdata);
      end
      if (in_rdata_valid && in_rdata.beat == 1'b0 && pend[in_rdata.txn].valid && !pend[in_rdata.txn].first_seen) begin
        pend[in_rdata.txn].first_seen = 1'b1;
        if (pend[in_rdata.txn].behind_write)
          check(!mem_image.writes_pending.exists(pend[in_rdata.txn].line) ||
                mem_image.writes_pending[pend[in_rdata.txn].line] == 0,
                $sformatf("%s: data for %s presented before the memory write of the line was acknowledged", who(),
                          hex_line(pend[in_rdata.txn].line)));
        ctl.last_first_beat_latency = cycle - pend[in_rdata.txn].start;
        if (ctl.last_first_beat_latency > ctl.first_beat_latency_max)
          ctl.first_beat_latency_max = ctl.last_first_beat_latency;
      end
      if (in_rsp_valid && rsp_ready) take_rsp(in_rsp);

      // request sent
      if (req_valid && in_req_ready) begin
        int unsigned t;
        t = int'(req.txn);
        pend[t].sent = 1'b1;
        pend[t].start = cycle;
        if (tracing(pend[t].line)) note($sformatf("%s: transaction %0d sent", who(), t));
        if (ctl.req_ready_first_cycle == 0) ctl.req_ready_first_cycle = cycle;
        ref_model.req_sent(core, req.line, req.op, int'(req.part));
        if ((req.op == REQ_READ_SHARED || req.op == REQ_READ_UNIQUE) && mem_image.writes_pending.exists(req.line) &&
            mem_image.writes_pending[req.line] != 0) begin
          pend[t].behind_write = 1'b1;
          ref_model.cov.race(RACE_FILL_BEHIND_WRITE);
          if (tracing(req.line)) note($sformatf("%s: transaction %0d sent while the line's write awaits B", who(), t));
        end
        if (req.op == REQ_WRITEBACK) wdata_q.push_back('{kind: WDATA_WRITEBACK, tag: '0, data: pend[t].wb_data});
        void'(req_q.pop_front());
      end

      // snoop answer sent
      if (snprsp_valid && in_snprsp_ready) begin
        if (answer_q[0].rsp.dirty) wdata_q.push_back('{kind: WDATA_SNOOP, tag: answer_q[0].rsp.tag, data: answer_q[0].data});
        void'(answer_q.pop_front());
        snprsp_hold = 0;
      end else if (snprsp_valid) begin
        snprsp_hold++;
        if (snprsp_hold == HOLD_LIMIT) fail($sformatf("%s: snprsp held back %0d cycles", who(), HOLD_LIMIT));
        if (64'(snprsp_hold) > ctl.max_hold) ctl.max_hold = 64'(snprsp_hold);
      end

      // write data beat sent
      if (wdata_valid && in_wdata_ready) begin
        wdata_hold = 0;
        if (sending_beat1) begin
          sending_beat1 = 1'b0;
          void'(wdata_q.pop_front());
        end else begin
          sending_beat1 = 1'b1;
        end
      end else if (wdata_valid) begin
        wdata_hold++;
        if (wdata_hold == HOLD_LIMIT) fail($sformatf("%s: wdata held back %0d cycles", who(), HOLD_LIMIT));
        if (64'(wdata_hold) > ctl.max_hold) ctl.max_hold = 64'(wdata_hold);
      end

      generate_ops();
      if (cycle % 16 == 64'(core)) check_watchdog();

      // next request
      if (req_valid && !in_req_ready) begin
        req_valid_d = 1'b1;
        req_d = req;
      end else if (req_q.size() > 0 && !ctl.req_gate && $urandom_range(99) < ctl.req_valid_pct) begin
        req_valid_d = 1'b1;
        req_d = req_q[0];
      end else begin
        req_valid_d = 1'b0;
        req_d = req;
      end

      // next write data beat
      if (sending_beat1) begin
        wdata_valid_d = 1'b1;
        wdata_d = '{kind: wdata_q[0].kind, tag: wdata_q[0].tag, beat: 1'b1,
                    data: wdata_q[0].data[BEAT_W+:BEAT_W]};
      end else if (wdata_valid && !in_wdata_ready) begin
        wdata_valid_d = 1'b1;
        wdata_d = wdata;
      end else if (wdata_q.size() > 0 && $urandom_range(99) < ctl.wdata_valid_pct) begin
        wdata_valid_d = 1'b1;
        wdata_d = '{kind: wdata_q[0].kind, tag: wdata_q[0].tag, beat: 1'b0, data: wdata_q[0].data[0+:BEAT_W]};
      end else begin
        wdata_valid_d = 1'b0;
        wdata_d = wdata;
      end

      // next snoop answer
      if (snprsp_valid && !in_snprsp_ready) begin
        snprsp_valid_d = 1'b1;
        snprsp_d = snprsp;
      end else if (answer_q.size() > 0 && answer_q[0].due <= cycle) begin
        snprsp_valid_d = 1'b1;
        snprsp_d = answer_q[0].rsp;
      end else begin
        snprsp_valid_d = 1'b0;
        snprsp_d = snprsp;
      end

      ctl.busy = ctl.outstanding > 0 || req_q.size() > 0 || wdata_q.size() > 0 || answer_q.size() > 0;

      req_valid = req_valid_d;
      req = req_d;
      wdata_valid = wdata_valid_d;
      wdata = wdata_d;
      snprsp_valid = snprsp_valid_d;
      snprsp = snprsp_d;
      if (stalled()) begin
        rsp_ready = 1'b0;
        rdata_ready = 1'b0;
        snp_ready = 1'b0;
      end else begin
        rsp_ready = !ctl.rsp_hold && roll_ready(ctl.rsp_ready_pct, rsp_run);
        rdata_ready = roll_ready(ctl.rdata_ready_pct, rdata_run);
        snp_ready = roll_ready(ctl.snp_ready_pct, snp_run);
      end
    endfunction

  endclass

  typedef sol_core_agent agent_array_t[NUM_CORES];

  function automatic agent_array_t make_agents();
    agent_array_t list;
    for (int unsigned c = 0; c < NUM_CORES; c++) list[c] = new(c);
    return list;
  endfunction

  sol_core_agent agents[NUM_CORES] = make_agents();

endpackage

module sol_core_model
  import sol_pkg::*;
  import sol_tb_pkg::*;
  import sol_core_pkg::*;
#(
  parameter int unsigned CORE = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  output logic         req_valid_o,
  input  logic         req_ready_i,
  output core_req_t    req_o,
  output logic         wdata_valid_o,
  input  logic         wdata_ready_i,
  output core_wdata_t  wdata_o,
  input  logic         rsp_valid_i,
  output logic         rsp_ready_o,
  input  core_rsp_t    rsp_i,
  input  logic         rdata_valid_i,
  output logic         rdata_ready_o,
  input  core_rdata_t  rdata_i,
  input  logic         snp_valid_i,
  output logic         snp_ready_o,
  input  core_snp_t    snp_i,
  output logic         snprsp_valid_o,
  input  logic         snprsp_ready_i,
  output core_snprsp_t snprsp_o
);

  sol_core_agent agent = agents[CORE];
  bit seeded;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent.reset_state();
    end else begin
      if (!seeded) begin
        seeded = 1'b1;
        void'($urandom(seed * 7919 + CORE));
      end
      agent.in_req_ready = req_ready_i;
      agent.in_wdata_ready = wdata_ready_i;
      agent.in_rsp_valid = rsp_valid_i;
      agent.in_rsp = rsp_i;
      agent.in_rdata_valid = rdata_valid_i;
      agent.in_rdata = rdata_i;
      agent.in_snp_valid = snp_valid_i;
      agent.in_snp = snp_i;
      agent.in_snprsp_ready = snprsp_ready_i;
      agent.step();
    end
    req_valid_o <= agent.req_valid;
    req_o <= agent.req;
    wdata_valid_o <= agent.wdata_valid;
    wdata_o <= agent.wdata;
    snprsp_valid_o <= agent.snprsp_valid;
    snprsp_o <= agent.snprsp;
    rsp_ready_o <= agent.rsp_ready;
    rdata_ready_o <= agent.rdata_ready;
    snp_ready_o <= agent.snp_ready;
  end

endmodule

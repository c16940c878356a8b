module tb_ingress_slice
  import sol_pkg::*;
  import tb_ingress_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         init_done_i,
    input slice_knobs_t knobs_i,

    input  logic        req_valid_i,
    input  slc_req_t    req_i,
    output logic        credit_o,
    output logic        evict_credit_o,
    input  logic        wdata_valid_i,
    input  slc_wdata_t  wdata_i,
    input  logic        snprsp_valid_i,
    input  slc_snprsp_t snprsp_i,
    input  trk_vec_t    deliver_i,

    output core_vec_t  rdata_offer_o,
    input  slc_grant_t rdata_grant_i,
    output logic       rdata_valid_o,
    output slc_rdata_t rdata_o,
    output core_vec_t  rsp_offer_o,
    input  slc_grant_t rsp_grant_i,
    output logic       rsp_valid_o,
    output slc_rsp_t   rsp_o,
    output core_vec_t  snp_offer_o,
    input  slc_grant_t snp_grant_i,
    output logic       snp_valid_o,
    output core_snp_t  snp_o,

    output int errors_o,
    output int busy_o
);

  typedef enum {
    TRK_IDLE,
    TRK_WAIT_DATA,
    TRK_WAIT_DUE,
    TRK_QUEUED,
    TRK_SENT
  } trk_state_e;

  typedef enum {
    SNP_IDLE,
    SNP_QUEUED,
    SNP_SENT,
    SNP_DATA
  } snp_state_e;

  trk_state_e                  state           [ TRACKERS];
  slc_req_t                    request         [ TRACKERS];
  logic                        from_request    [ TRACKERS];
  logic                        with_data       [ TRACKERS];
  grant_e                      granted         [ TRACKERS];
  rsp_kind_e                   kind            [ TRACKERS];
  longint                      due             [ TRACKERS];
  int                          wb_beats        [ TRACKERS];
  int unsigned                 message_number  [ TRACKERS];
  snp_state_e                  snoop_state     [ TRACKERS];
  core_id_t                    snoop_core      [ TRACKERS];
  int                          snoop_beats     [ TRACKERS];

  int unsigned                 rdata_list      [NUM_CORES] [$];
  int unsigned                 rsp_list        [NUM_CORES] [$];
  core_snp_t                   snp_list        [NUM_CORES] [$];
  int unsigned                 wb_wait         [NUM_CORES] [$];

  core_vec_t                   rdata_offer_q;
  core_vec_t                   rsp_offer_q;
  core_vec_t                   snp_offer_q;
  slc_rdata_t  [NUM_CORES-1:0] rdata_head_q;
  slc_rsp_t    [NUM_CORES-1:0] rsp_head_q;
  core_snp_t   [NUM_CORES-1:0] snp_head_q;
  logic                        withdraw_q;
  logic                        beat1_pending_q;
  slc_rdata_t                  beat1_q;

  // per pool, general credits at index 0 and eviction credits at index 1
  int                          credits_owed    [2];
  int                          credit_balance  [2];
  logic                        credit_return   [2];
  longint                      cycle;
  int unsigned                 messages;
  int                          errors = 0;

  assign errors_o = errors;

  // offers and messages answer the grant registers of the ingress combinationally
  assign rdata_offer_o = rdata_offer_q &
      ~(rdata_grant_i.valid ? core_vec_t'(1) << rdata_grant_i.core : '0);
  assign rsp_offer_o = rsp_offer_q & ~(rsp_grant_i.valid ? core_vec_t'(1) << rsp_grant_i.core : '0);
  assign snp_offer_o = snp_offer_q & ~(snp_grant_i.valid ? core_vec_t'(1) << snp_grant_i.core : '0);

  assign rdata_valid_o = (rdata_grant_i.valid && !withdraw_q) || beat1_pending_q;
  assign rdata_o = beat1_pending_q ? beat1_q : rdata_head_q[rdata_grant_i.core];
  assign rsp_valid_o = rsp_grant_i.valid && !withdraw_q;
  assign rsp_o = rsp_head_q[rsp_grant_i.core];
  assign snp_valid_o = snp_grant_i.valid && !withdraw_q;
  assign snp_o = snp_head_q[snp_grant_i.core];

  always_comb begin
    busy_o = int'(beat1_pending_q);
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      busy_o += int'(state[t] != TRK_IDLE) + int'(snoop_state[t] != SNP_IDLE);
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("[%0t] slice %0d: %s", $time, SLICE_ID, message);
    end
  endfunction

  function automatic int free_tracker();
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (state[t] == TRK_IDLE) begin
        return int'(t);
      end
    end
    return -1;
  endfunction

  function automatic int free_snoop();
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (snoop_state[t] == SNP_IDLE) begin
        return int'(t);
      end
    end
    return -1;
  endfunction

  function automatic slc_rdata_t rdata_beat(int unsigned t, logic beat);
    slc_rdata_t message;
    message.tracker = trk_id_t'(t);
    message.beat = '{
        txn: request[t].txn,
        state: granted[t],
        beat: beat,
        poison: '0,
        err: 1'b0,
        data: beat_pattern(16'((SLICE_ID << 8) | t), 42'(message_number[t]), beat, 4'd3)
    };
    return message;
  endfunction

  function automatic slc_rsp_t rsp_message(int unsigned t);
    return '{tracker: trk_id_t'(t), rsp: '{kind: kind[t], txn: request[t].txn, err: 1'b0}};
  endfunction

  // directed stimulus
  task automatic send_snoop(core_id_t core);
    int id;
    id = free_snoop();
    if (id < 0) begin
      fail("no free snoop id");
      return;
    end
    snoop_state[id] = SNP_QUEUED;
    snoop_core[id]  = core;
    snp_list[core].push_back('{op: SNP_INVALIDATE, line: random_line(),
                             tag: '{slice: slice_id_t'(SLICE_ID), tracker: trk_id_t'(id)}});
  endtask

  function automatic int snoops_waiting_data(core_id_t core);
    int count;
    count = 0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (snoop_state[t] != SNP_IDLE && snoop_core[t] == core) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int requests_from(core_id_t core, req_op_e op);
    int count;
    count = 0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (state[t] != TRK_IDLE && from_request[t] && request[t].core == core &&
          request[t].op == op) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void stream_item(core_id_t core, logic data);
    int t;
    t = free_tracker();
    if (t < 0) begin
      return;
    end
    state[t] = TRK_QUEUED;
    from_request[t] = 1'b0;
    request[t] = '{core: core, op: REQ_READ_SHARED, line: '0, txn: '0, part: '0, evict_credit: 1'b0};
    granted[t] = GRANT_S;
    with_data[t] = data;
    kind[t] = RSP_GRANT_E;
    message_number[t] = messages++;
    if (data) begin
      rdata_list[core].push_back(t);
    end else begin
      rsp_list[core].push_back(t);
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        state[t] = TRK_IDLE;
        snoop_state[t] = SNP_IDLE;
      end
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        rdata_list[c].delete();
        rsp_list[c].delete();
        snp_list[c].delete();
        wb_wait[c].delete();
      end
      rdata_offer_q   <= '0;
      rsp_offer_q     <= '0;
      snp_offer_q     <= '0;
      rdata_head_q    <= '0;
      rsp_head_q      <= '0;
      snp_head_q      <= '0;
      withdraw_q      <= 1'b0;
      beat1_pending_q <= 1'b0;
      beat1_q         <= '0;
      credit_o        <= 1'b0;
      evict_credit_o  <= 1'b0;
      credits_owed[0] = GENERAL_TRACKERS;
      credits_owed[1] = EVICT_TRACKERS;
      credit_balance  = '{0, 0};
      cycle = 0;
      messages = 0;
    end else begin
      cycle++;

      // grants answered in this cycle
      beat1_pending_q <= 1'b0;
      if (rdata_grant_i.valid) begin
        if (beat1_pending_q) begin
          fail("rdata grant in the cycle after an rdata grant");
        end
        if (rdata_list[rdata_grant_i.core].size() == 0) begin
          fail("rdata grant without an offer");
        end else if (!withdraw_q) begin
          int unsigned t;
          t = rdata_list[rdata_grant_i.core].pop_front();
          state[t] = TRK_SENT;
          beat1_pending_q <= 1'b1;
          beat1_q <= rdata_beat(t, 1'b1);
        end
      end
      if (rsp_grant_i.valid) begin
        if (rsp_list[rsp_grant_i.core].size() == 0) begin
          fail("rsp grant without an offer");
        end else if (!withdraw_q) begin
          int unsigned t;
          t = rsp_list[rsp_grant_i.core].pop_front();
          state[t] = TRK_SENT;
        end
      end
      if (snp_grant_i.valid) begin
        if (snp_list[snp_grant_i.core].size() == 0) begin
          fail("snp grant without an offer");
        end else if (!withdraw_q) begin
          core_snp_t snoop;
          snoop = snp_list[snp_grant_i.core].pop_front();
          snoop_state[snoop.tag.tracker] = SNP_SENT;
        end
      end

      // write data, checked before this cycle's request so that it cannot overtake one
      if (wdata_valid_i) begin
        if (wdata_i.kind == WDATA_WRITEBACK) begin
          if (wb_wait[wdata_i.core].size() == 0) begin
            fail($sformatf("WriteBack data from core %0d ahead of its request", wdata_i.core));
          end else begin
            int unsigned t;
            t = wb_wait[wdata_i.core][0];
            if (wdata_i.beat != wb_beats[t][0]) begin
              fail("WriteBack beats out of order");
            end
            wb_beats[t]++;
            if (wb_beats[t] == BEATS) begin
              void'(wb_wait[wdata_i.core].pop_front());
              state[t] = TRK_WAIT_DUE;
              due[t]   = cycle + longint'(random_delay(knobs_i.response_delay));
            end
          end
        end else begin
          int unsigned id;
          id = 32'(wdata_i.tracker);
          if (snoop_state[id] != SNP_DATA || snoop_core[id] != wdata_i.core) begin
            fail($sformatf(
                 "snoop data for tracker %0d from core %0d ahead of its response", id, wdata_i.core
                 ));
          end else begin
            if (wdata_i.beat != snoop_beats[id][0]) begin
              fail("snoop data beats out of order");
            end
            snoop_beats[id]++;
            if (snoop_beats[id] == BEATS) begin
              snoop_state[id] = SNP_IDLE;
            end
          end
        end
      end

      // snoop responses
      if (snprsp_valid_i) begin
        int unsigned id;
        id = 32'(snprsp_i.tracker);
        if (snoop_state[id] != SNP_SENT || snoop_core[id] != snprsp_i.core) begin
          fail($sformatf(
               "unexpected snoop response from core %0d for tracker %0d", snprsp_i.core, id));
        end else if (snprsp_i.dirty) begin
          snoop_state[id] = SNP_DATA;
          snoop_beats[id] = 0;
        end else begin
          snoop_state[id] = SNP_IDLE;
        end
      end

      // delivery reports free the tracker
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (deliver_i[t]) begin
          if (state[t] != TRK_SENT) begin
            fail($sformatf("delivery for tracker %0d that sent nothing", t));
          end else begin
            state[t] = TRK_IDLE;
            if (from_request[t]) begin
              credits_owed[request[t].evict_credit]++;
            end
          end
        end
      end

      // requests
      if (req_valid_i) begin
        if (credit_balance[req_i.evict_credit] <= 0) begin
          fail("request without a credit");
        end
        if (req_i.evict_credit && !(req_i.op inside {REQ_EVICT, REQ_WRITEBACK})) begin
          fail("read sent on an eviction credit");
        end
        credit_balance[req_i.evict_credit]--;
        if (knobs_i.sink) begin
          // A sink answers at once with a bare response, because the port counts every request
          // as open until the core takes its response, and the credit returns at the delivery.
          int t;
          t = free_tracker();
          if (t < 0) begin
            fail("sink request with no free tracker");
          end else begin
            state[t] = TRK_QUEUED;
            request[t] = req_i;
            from_request[t] = 1'b1;
            message_number[t] = messages++;
            with_data[t] = 1'b0;
            granted[t] = GRANT_E;
            kind[t] = req_i.op == REQ_EVICT ? RSP_EVICT_ACK :
                req_i.op == REQ_WRITEBACK ? RSP_WB_ACK : RSP_GRANT_E;
            rsp_list[req_i.core].push_back(t);
          end
        end else begin
          int t;
          t = free_tracker();
          if (t < 0) begin
            fail("request with no free tracker");
          end else begin
            state[t] = req_i.op == REQ_WRITEBACK ? TRK_WAIT_DATA : TRK_WAIT_DUE;
            request[t] = req_i;
            from_request[t] = 1'b1;
            message_number[t] = messages++;
            due[t] = cycle + longint'(random_delay(knobs_i.response_delay));
            wb_beats[t] = 0;
            granted[t] = chance(50) ? GRANT_E : GRANT_S;
            case (req_i.op)
              REQ_READ_SHARED: with_data[t] = 1'b1;
              REQ_READ_UNIQUE: begin
                with_data[t] = 1'b1;
                granted[t]   = GRANT_E;
              end
              REQ_UPGRADE: begin
                with_data[t] = chance(30);
                granted[t]   = GRANT_E;
                kind[t]      = RSP_GRANT_E;
              end
              REQ_EVICT: begin
                with_data[t] = 1'b0;
                kind[t]      = RSP_EVICT_ACK;
              end
              default: begin
                with_data[t] = 1'b0;
                kind[t]      = RSP_WB_ACK;
                wb_wait[req_i.core].push_back(t);
              end
            endcase
          end
        end
      end

      // responses become ready
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (state[t] == TRK_WAIT_DUE && due[t] <= cycle && !knobs_i.hold_responses) begin
          state[t] = TRK_QUEUED;
          if (with_data[t]) begin
            rdata_list[request[t].core].push_back(t);
          end else begin
            rsp_list[request[t].core].push_back(t);
          end
        end
      end

      // streaming responses to the chosen cores
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (knobs_i.stream[c] && rdata_list[c].size() < 2) begin
          stream_item(core_id_t'(c), 1'b1);
        end
        if (knobs_i.stream[c] && knobs_i.stream_rsp && rsp_list[c].size() < 2) begin
          stream_item(core_id_t'(c), 1'b0);
        end
      end

      // random snoops
      if (chance(knobs_i.snoop_percent)) begin
        send_snoop(core_id_t'($urandom_range(NUM_CORES - 1)));
      end

      // credits
      for (int pool = 0; pool < 2; pool++) begin
        credit_return[pool] = init_done_i && !knobs_i.hold_credits && credits_owed[pool] > 0 &&
            chance(knobs_i.credit_percent);
        if (credit_return[pool]) begin
          credits_owed[pool]--;
          credit_balance[pool]++;
        end
      end
      credit_o <= credit_return[0];
      evict_credit_o <= credit_return[1];

      // offers for the next cycle
      withdraw_q <= chance(knobs_i.withdraw_percent);
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        rdata_offer_q[c] <= rdata_list[c].size() != 0 && chance(knobs_i.offer_percent);
        rsp_offer_q[c]   <= rsp_list[c].size() != 0 && chance(knobs_i.offer_percent);
        snp_offer_q[c]   <= snp_list[c].size() != 0 && chance(knobs_i.offer_percent);
        if (rdata_list[c].size() != 0) begin
          rdata_head_q[c] <= rdata_beat(rdata_list[c][0], 1'b0);
        end
        if (rsp_list[c].size() != 0) begin
          rsp_head_q[c] <= rsp_message(rsp_list[c][0]);
        end
        if (snp_list[c].size() != 0) begin
          snp_head_q[c] <= snp_list[c][0];
        end
      end
    end
  end

endmodule

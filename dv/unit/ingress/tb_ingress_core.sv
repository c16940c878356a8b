module tb_ingress_core
  import sol_pkg::*;
  import tb_ingress_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input core_knobs_t knobs_i,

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
    output core_snprsp_t snprsp_o,

    output int errors_o,
    output int busy_o
);

  localparam int unsigned TXNS = 1 << TXN_W;

  typedef struct {
    wdata_kind_e kind;
    snoop_tag_t  tag;
    beat_data_t  data[BEATS];
  } data_line_t;

  typedef struct {
    core_snp_t snp;
    longint    due;
  } snoop_wait_t;

  logic        [TXNS-1:0] txn_busy;
  req_op_e                txn_op          [TXNS];
  core_req_t              directed_q      [   $];
  data_line_t             wb_lines        [   $];
  data_line_t             snoop_lines     [   $];
  data_line_t             current_line;
  logic                   line_active;
  logic                   next_beat;
  snoop_wait_t            snoops          [   $];
  logic                   beat1_due;
  txn_t                   beat0_txn;
  longint                 cycle;
  int unsigned            sequence_number;
  int                     errors = 0;

  assign errors_o = errors;

  always_comb begin
    busy_o = $countones(txn_busy) + wb_lines.size() + snoop_lines.size() + snoops.size() +
        directed_q.size() + int'(line_active) + int'(snprsp_valid_o) + int'(req_valid_o);
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("[%0t] core %0d: %s", $time, CORE_ID, message);
    end
  endfunction

  // directed stimulus
  task automatic push_request(req_op_e op, line_t line);
    directed_q.push_back('{op: op, line: line, txn: '0, part: '0});
  endtask

  function automatic int free_txn();
    for (int unsigned txn = 0; txn < TXNS; txn++) begin
      if (!txn_busy[txn]) begin
        return int'(txn);
      end
    end
    return -1;
  endfunction

  function automatic req_op_e random_op();
    if (chance(knobs_i.writeback_percent)) begin
      return REQ_WRITEBACK;
    end
    case ($urandom_range(
        3
    ))
      0: return REQ_READ_SHARED;
      1: return REQ_READ_UNIQUE;
      2: return REQ_UPGRADE;
      default: return REQ_EVICT;
    endcase
  endfunction

  function automatic data_line_t writeback_line(core_req_t req);
    data_line_t line;
    line.kind = WDATA_WRITEBACK;
    line.tag  = '0;
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      line.data[beat] = beat_pattern(16'(CORE_ID), req.line, beat[0], 4'd1);
    end
    return line;
  endfunction

  function automatic data_line_t snoop_line(snoop_tag_t tag);
    data_line_t line;
    line.kind = WDATA_SNOOP;
    line.tag  = tag;
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      line.data[beat] = beat_pattern(16'(CORE_ID), {33'(sequence_number), tag}, beat[0], 4'd2);
    end
    return line;
  endfunction

  function automatic void check_response(txn_t txn, logic data, rsp_kind_e kind);
    if (knobs_i.free_run) begin
      return;
    end
    if (!txn_busy[txn]) begin
      fail($sformatf("response for idle txn %0d", txn));
      return;
    end
    case (txn_op[txn])
      REQ_READ_SHARED, REQ_READ_UNIQUE: if (!data) fail("dataless response to a read");
      REQ_UPGRADE: if (!data && kind != RSP_GRANT_E) fail("wrong Upgrade response");
      REQ_EVICT: if (data || kind != RSP_EVICT_ACK) fail("wrong Evict response");
      default: if (data || kind != RSP_WB_ACK) fail("wrong WriteBack response");
    endcase
    txn_busy[txn] = 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_o    <= 1'b0;
      req_o          <= '0;
      wdata_valid_o  <= 1'b0;
      wdata_o        <= '0;
      snprsp_valid_o <= 1'b0;
      snprsp_o       <= '0;
      rsp_ready_o    <= 1'b0;
      rdata_ready_o  <= 1'b0;
      snp_ready_o    <= 1'b0;
      txn_busy = '0;
      directed_q.delete();
      wb_lines.delete();
      snoop_lines.delete();
      snoops.delete();
      line_active = 1'b0;
      next_beat = 1'b0;
      beat1_due = 1'b0;
      cycle = 0;
      sequence_number = 0;
    end else begin
      cycle++;

      // requests
      if (req_valid_o && req_ready_i) begin
        if (req_o.op == REQ_WRITEBACK) begin
          wb_lines.push_back(writeback_line(req_o));
        end
        if (knobs_i.free_run) begin
          txn_busy[req_o.txn] = 1'b0;
        end
      end
      if (!req_valid_o || req_ready_i) begin
        int txn;
        core_req_t req;
        logic present;
        txn = free_txn();
        present = 1'b0;
        if (txn >= 0 && directed_q.size() != 0) begin
          req = directed_q.pop_front();
          present = 1'b1;
        end else if (txn >= 0 && knobs_i.traffic && chance(knobs_i.req_percent)) begin
          req = '{
              op: random_op(),
              line: knobs_i.aim ? line_for_slice(knobs_i.aim_slice, SLICES_8) : random_line(),
              txn: '0,
              part: part_t'($urandom())
          };
          present = 1'b1;
        end
        if (present) begin
          req.txn = txn_t'(txn);
          txn_busy[txn] = 1'b1;
          txn_op[txn] = req.op;
          req_o <= req;
        end
        req_valid_o <= present;
      end

      // write data, two beats of a line back to back
      if (wdata_valid_o && wdata_ready_i) begin
        if (next_beat) begin
          line_active = 1'b0;
        end
        next_beat = !next_beat;
      end
      if (!line_active && !chance(knobs_i.gap_percent)) begin
        if (wb_lines.size() != 0 && (snoop_lines.size() == 0 || chance(50))) begin
          current_line = wb_lines.pop_front();
          line_active  = 1'b1;
        end else if (snoop_lines.size() != 0) begin
          current_line = snoop_lines.pop_front();
          line_active  = 1'b1;
        end
      end
      wdata_valid_o <= line_active;
      if (line_active) begin
        wdata_o <= '{
            kind: current_line.kind,
            tag: current_line.tag,
            beat: next_beat,
            data: current_line.data[next_beat]
        };
      end

      // snoops
      if (snp_valid_i && snp_ready_o) begin
        snoops.push_back('{snp: snp_i, due: cycle + longint'(random_delay(knobs_i.snoop_delay))});
      end
      snp_ready_o <= !knobs_i.stall && chance(knobs_i.ready_percent);

      if (snprsp_valid_o && snprsp_ready_i) begin
        if (snprsp_o.dirty) begin
          snoop_lines.push_back(snoop_line(snprsp_o.tag));
          sequence_number++;
        end
      end
      if (!snprsp_valid_o || snprsp_ready_i) begin
        if (snoops.size() != 0 && snoops[0].due <= cycle) begin
          snoop_wait_t answer;
          logic dirty;
          answer = snoops.pop_front();
          dirty  = chance(knobs_i.dirty_percent);
          snprsp_o <= '{tag: answer.snp.tag, held: dirty || chance(50), dirty: dirty};
          snprsp_valid_o <= 1'b1;
        end else begin
          snprsp_valid_o <= 1'b0;
        end
      end

      // responses
      if (rsp_valid_i && rsp_ready_o) begin
        if (rsp_i.err) begin
          fail("response with err set");
        end
        check_response(rsp_i.txn, 1'b0, rsp_i.kind);
      end
      rsp_ready_o <= !knobs_i.stall && chance(knobs_i.ready_percent);

      // the second beat must follow its first without a gap
      if (beat1_due) begin
        if (!rdata_valid_i || !rdata_i.beat || rdata_i.txn != beat0_txn) begin
          fail("second rdata beat not presented right after the first");
        end
      end
      beat1_due = 1'b0;
      if (rdata_valid_i && rdata_ready_o) begin
        if (!rdata_i.beat) begin
          beat1_due = 1'b1;
          beat0_txn = rdata_i.txn;
        end else begin
          check_response(rdata_i.txn, 1'b1, RSP_GRANT_E);
        end
      end
      rdata_ready_o <= !knobs_i.stall && chance(knobs_i.ready_percent);
    end
  end

endmodule

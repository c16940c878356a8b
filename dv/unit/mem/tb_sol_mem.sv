module tb_sol_mem;
  import sol_pkg::*;

  localparam int unsigned TRAFFIC_CYCLES = 8000;
  localparam int unsigned DRAIN_LIMIT = 4000;
  localparam int unsigned POOL = 20;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned STREAM_CYCLES = 4000;
  localparam int unsigned WRITE_LATENCY = 100;

  typedef enum logic [3:0] {
    CHECK_AXI_FIELDS,
    CHECK_WRITE_DATA,
    CHECK_WRITE_ORDER,
    CHECK_FILL_DATA,
    CHECK_FILL_ORDER,
    CHECK_LINES,
    CHECK_BUFFER,
    CHECK_ERRORS,
    CHECK_RESET,
    CHECK_DRAIN,
    CHECK_THROUGHPUT,
    CHECK_GROUPS
  } check_e;

  typedef struct {
    bit         busy;
    line_t      line;
    bit         auto_release;
    bit         drop;
    bit         released;
    int         age;
    bit         from_array[BEATS];
    bit         from_tracker[BEATS];
    bit         by_slot;
    bit         by_lbuf;
    bit         array_sent[BEATS];
    bit         tracker_sent[BEATS];
    beat_data_t array_data[BEATS];
    poison_t    array_poison[BEATS];
    beat_data_t tracker_data[BEATS];
    poison_t    tracker_poison[BEATS];
  } entry_t;

  typedef struct {
    line_t      line;
    beat_data_t data[BEATS];
    poison_t    poison[BEATS];
  } write_t;

  typedef struct {
    int unsigned id;
    line_t       line;
    logic        user;
  } address_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    int                  due;
    int unsigned         beat;
    logic [1:0]          resp[BEATS];
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    int                  due;
    line_t               line;
  } response_t;

  typedef struct {
    trk_id_t    tracker;
    logic       beat;
    beat_data_t data;
    poison_t    poison;
    logic       err;
  } fill_t;

  typedef struct {
    err_kind_e kind;
    line_t     line;
  } error_t;

  logic                            clk;
  logic                            rst_n;

  logic                            awvalid;
  logic                            awready;
  axi_ax_t                         aw;
  logic                            wvalid;
  logic                            wready;
  axi_w_t                          w;
  logic                            bvalid;
  logic                            bready;
  axi_b_t                          b;
  logic                            arvalid;
  logic                            arready;
  axi_ax_t                         ar_out;
  logic                            rvalid;
  logic                            rready;
  axi_r_t                          r;
  logic                            ar_valid;
  mem_ar_t                         ar;
  logic                            ar_ready;
  logic                            fill_valid;
  mem_fill_t                       fill;
  logic            [       WB_W:0] wb_free;
  logic                            wb_alloc_valid;
  mem_wb_alloc_t                   wb_alloc;
  wb_id_t                          wb_alloc_id;
  logic                            data_rsp_valid;
  data_rd_rsp_t                    data_rsp;
  logic                            wbdata_valid;
  mem_wbdata_t                     wbdata;
  logic                            wb_release_valid;
  mem_wb_release_t                 wb_release;
  logic                            slot_wbdata_valid;
  mem_wbdata_t                     slot_wbdata;
  logic                            lbuf_wbdata_valid;
  mem_wbdata_t                     lbuf_wbdata;
  logic                            slot_release_valid;
  mem_wb_release_t                 slot_release;
  int unsigned                     tracker_beat_percent = 30;
  int unsigned                     slot_beats_beside = 0;
  int unsigned                     lbuf_beats_beside = 0;
  mem_line_t       [MEM_LINES-1:0] lines;
  err_rec_t                        err;
  logic                            wr_resp_valid;
  line_t                           wr_resp_line;
  logic                            wr_resp_err;

  sol_mem dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .m_axi_awvalid_o     (awvalid),
      .m_axi_awready_i     (awready),
      .m_axi_aw_o          (aw),
      .m_axi_wvalid_o      (wvalid),
      .m_axi_wready_i      (wready),
      .m_axi_w_o           (w),
      .m_axi_bvalid_i      (bvalid),
      .m_axi_bready_o      (bready),
      .m_axi_b_i           (b),
      .m_axi_arvalid_o     (arvalid),
      .m_axi_arready_i     (arready),
      .m_axi_ar_o          (ar_out),
      .m_axi_rvalid_i      (rvalid),
      .m_axi_rready_o      (rready),
      .m_axi_r_i           (r),
      .ar_valid_i          (ar_valid),
      .ar_i                (ar),
      .ar_ready_o          (ar_ready),
      .fill_valid_o        (fill_valid),
      .fill_o              (fill),
      .wb_free_o           (wb_free),
      .wb_alloc_valid_i    (wb_alloc_valid),
      .wb_alloc_i          (wb_alloc),
      .wb_alloc_id_o       (wb_alloc_id),
      .data_rsp_valid_i    (data_rsp_valid),
      .data_rsp_i          (data_rsp),
      .wb_pend_i           ('0),
      .wbdata_valid_i      (wbdata_valid),
      .wbdata_i            (wbdata),
      .lbuf_wbdata_valid_i (lbuf_wbdata_valid),
      .lbuf_wbdata_i       (lbuf_wbdata),
      .wb_release_valid_i  (wb_release_valid),
      .wb_release_i        (wb_release),
      .slot_wbdata_valid_i (slot_wbdata_valid),
      .slot_wbdata_i       (slot_wbdata),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_i      (slot_release),
      .lines_o             (lines),
      .wr_resp_valid_o     (wr_resp_valid),
      .wr_resp_line_o      (wr_resp_line),
      .wr_resp_err_o       (wr_resp_err),
      .err_o               (err)
  );

  // results
  int unsigned             passes             [CHECK_GROUPS];
  int unsigned             failures           [CHECK_GROUPS];
  int unsigned             reports;

  // traffic model
  line_t                   pool               [        POOL];
  entry_t                  entries            [  WB_ENTRIES];
  write_t                  expected           [           $];
  int                      inflight           [      line_t];
  line_t                   recent_lines       [           $];
  bit                      tracker_busy       [    TRACKERS];
  line_t                   tracker_line       [    TRACKERS];
  int unsigned             tracker_beats      [    TRACKERS];
  int unsigned             accepted_ars       [           $];
  error_t                  errors_due         [           $];
  error_t                  responses_due      [           $];
  fill_t                   fills_due          [           $];

  // memory model
  beat_data_t  [BEATS-1:0] memory_data        [      line_t];
  poison_t     [BEATS-1:0] memory_poison      [      line_t];
  address_t                addresses          [           $];
  axi_w_t                  beats_in           [           $];
  int                      writes_open        [      line_t];
  line_t                   write_line         [int unsigned];
  burst_t                  bursts             [           $];
  response_t               responses          [           $];
  int unsigned             w_beat;
  logic                    r_beat;

  int                      cycle;
  int unsigned             error_rate;

  // dirty streaming at two victims every five cycles
  bit                      streaming;
  int unsigned             stream_credit;
  int unsigned             stream_backlog;
  int unsigned             stream_backlog_max;
  int unsigned             stream_writes;

  function automatic void check(check_e group, bit condition, string message);
    if (condition) begin
      passes[group]++;
    end else begin
      failures[group]++;
      if (reports < MAX_REPORTS) begin
        $display("[%0d] FAIL %s: %s", cycle, group.name(), message);
      end
      reports++;
    end
  endfunction

  function automatic beat_data_t initial_beat(line_t line, int unsigned beat);
    beat_data_t value;
    for (int unsigned part = 0; part < BEAT_W / 64; part++) begin
      value[part*64+:64] = {22'(part + BEATS * beat), line};
    end
    return value;
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t value;
    for (int unsigned part = 0; part < BEAT_W / 32; part++) begin
      value[part*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic poison_t random_poison();
    return $urandom_range(0, 9) == 0 ? poison_t'($urandom_range(1, (1 << WORDS) - 1)) : '0;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic logic [1:0] random_resp();
    if (!chance(error_rate)) begin
      return AXI_RESP_OKAY;
    end
    return chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  endfunction

  function automatic bit line_reading(line_t line);
    for (int unsigned tracker = 0; tracker < TRACKERS; tracker++) begin
      if (tracker_busy[tracker] && tracker_line[tracker] == line) begin
        return 1'b1;
      end
    end
    return ar_valid && ar.line == line;
  endfunction

  function automatic int open_writes(line_t line);
    return inflight.exists(line) ? inflight[line] : 0;
  endfunction

  function automatic bit entry_sendable(wb_id_t entry);
    return entries[entry].busy && !entries[entry].drop &&
        (entries[entry].auto_release || entries[entry].released) &&
        (!entries[entry].from_array[0] || entries[entry].array_sent[0]) &&
        (!entries[entry].from_array[1] || entries[entry].array_sent[1]) &&
        (!entries[entry].from_tracker[0] || entries[entry].tracker_sent[0]) &&
        (!entries[entry].from_tracker[1] || entries[entry].tracker_sent[1]);
  endfunction

  function automatic bit all_beats_in(wb_id_t entry);
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      if (entries[entry].from_array[beat] && !entries[entry].array_sent[beat]) return 1'b0;
      if (entries[entry].from_tracker[beat] && !entries[entry].tracker_sent[beat]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // observation of the cycle that ends at this edge
  task automatic check_lines();
    foreach (inflight[line]) begin
      bit found = 1'b0;
      if (inflight[line] == 0) continue;
      for (int unsigned index = 0; index < MEM_LINES; index++) begin
        found |= lines[index].valid && lines[index].line == line;
      end
      check(CHECK_LINES, found, $sformatf("line %h in flight but not listed", line));
    end
    for (int unsigned index = 0; index < MEM_LINES; index++) begin
      bit known;
      if (!lines[index].valid) continue;
      known = open_writes(lines[index].line) > 0;
      foreach (recent_lines[position]) known |= recent_lines[position] == lines[index].line;
      check(CHECK_LINES, known, $sformatf("listed line %h has no write", lines[index].line));
    end
    check(CHECK_BUFFER, 32'(wb_free) <= WB_ENTRIES, "free count above the buffer size");
  endtask

  // every write response is reported to the trackers with its line, one cycle after B
  task automatic check_response();
    error_t due;
    if (!wr_resp_valid) return;
    check(CHECK_ERRORS, responses_due.size() > 0, "write response report without a B");
    if (responses_due.size() == 0) return;
    due = responses_due.pop_front();
    check(CHECK_ERRORS, wr_resp_line == due.line && wr_resp_err == (due.kind == ERR_AXI_WRITE),
          $sformatf("write response report for line %h err %0b, expected %h err %0b",
                    wr_resp_line, wr_resp_err, due.line, due.kind == ERR_AXI_WRITE));
  endtask

  task automatic check_error();
    int match = -1;
    if (!err.valid) return;
    foreach (errors_due[position]) begin
      if (match < 0 && errors_due[position].kind == err.kind &&
          errors_due[position].line == err.line) begin
        match = position;
      end
    end
    check(CHECK_ERRORS, match >= 0, $sformatf(
          "unexpected error record %s line %h", err.kind.name(), err.line));
    if (match >= 0) errors_due.delete(match);
    check(CHECK_ERRORS, err.set == '0 && err.way == '0 && err.core == '0 && err.syndrome == '0,
          "error record carries array fields");
  endtask

  task automatic check_fill();
    fill_t due;
    if (!fill_valid) return;
    check(CHECK_FILL_DATA, fills_due.size() > 0, "fill beat without an R beat");
    if (fills_due.size() == 0) return;
    due = fills_due.pop_front();
    check(CHECK_FILL_DATA,
          fill.tracker == due.tracker && fill.beat == due.beat &&
          fill.err == due.err && fill.poison == due.poison && fill.data == due.data,
          $sformatf(
          "fill tracker %0d beat %0d err %0d poison %h, expected %0d %0d %0d %h",
          fill.tracker,
          fill.beat,
          fill.err,
          fill.poison,
          due.tracker,
          due.beat,
          due.err,
          due.poison
          ));
    check(CHECK_FILL_DATA, tracker_busy[fill.tracker], "fill for an idle tracker");
    tracker_beats[fill.tracker]++;
    if (tracker_beats[fill.tracker] == BEATS) begin
      tracker_busy[fill.tracker] = 1'b0;
    end
  endtask

  task automatic check_ax(axi_ax_t field, bit write);
    check(CHECK_AXI_FIELDS,
          field.len == 8'd1 && field.size == 3'd5 &&
          field.burst == AXI_BURST_INCR && field.lock == 1'b0 && field.cache == 4'b0011 &&
          field.prot == 3'd0 && field.qos == 4'd0 && field.addr[LINE_OFFSET_W-1:0] == '0 &&
          (write || field.user == 1'b0),
          $sformatf("address fields %p", field));
  endtask

  task automatic observe_axi();
    // read address
    if (arvalid && arready) begin
      burst_t burst;
      line_t  line = ar_out.addr[PA_W-1:LINE_OFFSET_W];
      check_ax(ar_out, 1'b0);
      check(CHECK_FILL_ORDER, open_writes(line) == 0, $sformatf(
            "read of line %h while its write is open", line));
      check(CHECK_FILL_ORDER, accepted_ars.size() > 0 && accepted_ars[0] == 32'(ar_out.id),
            $sformatf("read address id %0d out of order", ar_out.id));
      if (accepted_ars.size() > 0) void'(accepted_ars.pop_front());
      burst.id = ar_out.id;
      burst.line = line;
      burst.due = cycle + $urandom_range(2, 60);
      burst.beat = 0;
      burst.resp[0] = random_resp();
      burst.resp[1] = chance(70) ? burst.resp[0] : random_resp();
      if (burst.resp[0][1] || burst.resp[1][1]) begin
        errors_due.push_back('{kind: ERR_AXI_READ, line: line});
      end
      if (!memory_data.exists(line)) begin
        for (int unsigned beat = 0; beat < BEATS; beat++) begin
          memory_data[line][beat]   = initial_beat(line, beat);
          memory_poison[line][beat] = '0;
        end
      end
      bursts.push_back(burst);
    end

    // write address
    if (awvalid && awready) begin
      line_t line = aw.addr[PA_W-1:LINE_OFFSET_W];
      check_ax(aw, 1'b1);
      check(CHECK_WRITE_ORDER, !writes_open.exists(line) || writes_open[line] == 0, $sformatf(
            "second write to line %h before the first response", line));
      check(CHECK_AXI_FIELDS, !write_line.exists(32'(aw.id)), $sformatf(
            "write id %0d reused before its response", aw.id));
      writes_open[line] = writes_open.exists(line) ? writes_open[line] + 1 : 1;
      write_line[32'(aw.id)] = line;
      addresses.push_back('{id: 32'(aw.id), line: line, user: aw.user});
    end

    // write data
    if (wvalid && wready) begin
      check(CHECK_AXI_FIELDS, w.strb == '1 && w.last == (w_beat == 1), $sformatf(
            "write beat %0d strobe or last wrong", w_beat));
      beats_in.push_back(w);
      w_beat = (w_beat + 1) % BEATS;
    end

    // a write is complete with its address and both beats
    while (addresses.size() > 0 && beats_in.size() >= BEATS) begin
      address_t  address = addresses.pop_front();
      response_t response;
      int        match = -1;
      axi_w_t    beat                            [BEATS];
      for (int unsigned index = 0; index < BEATS; index++) beat[index] = beats_in.pop_front();
      foreach (expected[position]) begin
        if (match < 0 && expected[position].line == address.line) match = position;
      end
      check(CHECK_WRITE_DATA, match >= 0, $sformatf("write of line %h not expected", address.line));
      if (match >= 0) begin
        write_t want = expected[match];
        check(CHECK_WRITE_DATA,
              beat[0].data == want.data[0] && beat[1].data == want.data[1] &&
              beat[0].user == want.poison[0] && beat[1].user == want.poison[1],
              $sformatf(
              "write data of line %h: %h %h %h %h, expected %h %h %h %h",
              address.line,
              beat[0].data[63:0],
              beat[1].data[63:0],
              beat[0].user,
              beat[1].user,
              want.data[0][63:0],
              want.data[1][63:0],
              want.poison[0],
              want.poison[1]
              ));
        check(CHECK_AXI_FIELDS, address.user == (|want.poison[0] || |want.poison[1]), $sformatf(
              "write user bit of line %h", address.line));
        expected.delete(match);
      end
      response.id   = AXI_ID_W'(address.id);
      response.resp = random_resp();
      response.due  = streaming ? cycle + WRITE_LATENCY : cycle + $urandom_range(1, 80);
      response.line = address.line;
      if (response.resp == AXI_RESP_OKAY) begin
        for (int unsigned index = 0; index < BEATS; index++) begin
          memory_data[address.line][index]   = beat[index].data;
          memory_poison[address.line][index] = beat[index].user;
        end
      end
      responses.push_back(response);
    end

    // read data
    if (rvalid && rready) begin
      fill_t sent;
      sent.tracker = trk_id_t'(r.id);
      sent.beat    = r_beat;
      sent.data   = r.data;
      sent.err    = r.resp[1];
      sent.poison = r.resp[1] ? '1 : r.user;
      fills_due.push_back(sent);
    end

    // write response
    recent_lines.delete();
    if (bvalid && bready) begin
      line_t line = write_line[32'(b.id)];
      write_line.delete(32'(b.id));
      writes_open[line]--;
      inflight[line]--;
      stream_writes++;
      recent_lines.push_back(line);
      if (b.resp[1]) errors_due.push_back('{kind: ERR_AXI_WRITE, line: line});
      responses_due.push_back('{kind: b.resp[1] ? ERR_AXI_WRITE : ERR_NONE, line: line});
    end
  endtask

  task automatic observe_ports();
    // fill request
    // a fill may be accepted while its line's write is open, its AR waits for the write
    if (ar_valid) begin
      if (ar_ready) begin
        tracker_busy[ar.tracker]  = 1'b1;
        tracker_line[ar.tracker]  = ar.line;
        tracker_beats[ar.tracker] = 0;
        accepted_ars.push_back(32'(ar.tracker));
      end
    end

    // allocation
    if (wb_alloc_valid) begin
      int unsigned entry = 32'(wb_alloc_id);
      check(CHECK_BUFFER, !entries[entry].busy || entry_sendable(wb_id_t'(entry)), $sformatf(
            "entry %0d handed out while still in use", entry));
      entries[entry].busy         = 1'b1;
      entries[entry].line         = wb_alloc.line;
      entries[entry].auto_release = wb_alloc.auto_release;
      entries[entry].released     = 1'b0;
      entries[entry].age          = 0;
      entries[entry].drop         = !wb_alloc.auto_release && chance(20);
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        entries[entry].from_array[beat]     = 1'b1;
        entries[entry].from_tracker[beat]   = !wb_alloc.auto_release && chance(40);
        entries[entry].array_sent[beat]     = 1'b0;
        entries[entry].tracker_sent[beat]   = 1'b0;
        entries[entry].array_data[beat]     = random_beat();
        entries[entry].array_poison[beat]   = random_poison();
        entries[entry].tracker_data[beat]   = random_beat();
        entries[entry].tracker_poison[beat] = random_poison();
      end
      entries[entry].by_slot = 1'b0;
      entries[entry].by_lbuf = 1'b0;
      if (!wb_alloc.auto_release && chance(20)) begin
        entries[entry].from_array   = '{1'b0, 1'b0};
        entries[entry].from_tracker = '{1'b1, 1'b1};
        // A slot's return to memory brings both beats on its own port, and so does the
        // line buffer lane a WriteBack that goes to memory. Neither is dropped.
        entries[entry].by_slot      = chance(50);
        entries[entry].by_lbuf      = !entries[entry].by_slot && chance(50);
        if (entries[entry].by_slot || entries[entry].by_lbuf) entries[entry].drop = 1'b0;
      end
      inflight[wb_alloc.line] = open_writes(wb_alloc.line) + 1;
      if (!entries[entry].drop) begin
        write_t write;
        write.line = wb_alloc.line;
        for (int unsigned beat = 0; beat < BEATS; beat++) begin
          write.data[beat] = entries[entry].from_tracker[beat] ?
              entries[entry].tracker_data[beat] : entries[entry].array_data[beat];
          write.poison[beat] = entries[entry].from_tracker[beat] ?
              entries[entry].tracker_poison[beat] : entries[entry].array_poison[beat];
        end
        expected.push_back(write);
      end
    end

    // beats and releases
    if (data_rsp_valid && data_rsp.dest == DEST_WB) begin
      entries[wb_id_t'(data_rsp.dest_id)].array_sent[data_rsp.beat] = 1'b1;
    end
    if (wbdata_valid) begin
      entries[wbdata.entry].tracker_sent[wbdata.beat] = 1'b1;
    end
    if (slot_wbdata_valid) begin
      entries[slot_wbdata.entry].tracker_sent[slot_wbdata.beat] = 1'b1;
      if (wbdata_valid) slot_beats_beside++;
    end
    if (lbuf_wbdata_valid) begin
      entries[lbuf_wbdata.entry].tracker_sent[lbuf_wbdata.beat] = 1'b1;
      if (wbdata_valid || slot_wbdata_valid) lbuf_beats_beside++;
    end
    if (slot_release_valid) begin
      entries[slot_release.entry].released = 1'b1;
    end
    if (wb_release_valid) begin
      entries[wb_release.entry].released = 1'b1;
      if (wb_release.drop) begin
        entries[wb_release.entry].busy = 1'b0;
        inflight[entries[wb_release.entry].line]--;
      end
    end
  endtask

  // stimulus for the cycle that starts at this edge
  task automatic drive_memory();
    int pick;

    arready <= streaming || chance(70);
    awready <= streaming || chance(60);
    wready  <= streaming || chance(70);

    if (!rvalid || rready) begin
      int ready_count = 0;
      rvalid <= 1'b0;
      pick = -1;
      foreach (bursts[position]) begin
        if (bursts[position].due <= cycle) begin
          ready_count++;
          if ($urandom_range(1, ready_count) == 1) pick = position;
        end
      end
      if (pick >= 0 && chance(80)) begin
        burst_t burst = bursts[pick];
        axi_r_t beat;
        beat.id   = burst.id;
        beat.data = memory_data[burst.line][burst.beat];
        beat.user = memory_poison[burst.line][burst.beat];
        beat.resp = burst.resp[burst.beat];
        beat.last = burst.beat == BEATS - 1;
        rvalid <= 1'b1;
        r      <= beat;
        r_beat <= 1'(burst.beat);
        if (beat.last) begin
          bursts.delete(pick);
        end else begin
          bursts[pick].beat++;
        end
      end
    end

    if (!bvalid || bready) begin
      bvalid <= 1'b0;
      pick = -1;
      foreach (responses[position]) begin
        if (pick < 0 && responses[position].due <= cycle && (streaming || chance(50))) begin
          pick = position;
        end
      end
      if (pick >= 0) begin
        bvalid <= 1'b1;
        b      <= '{id: responses[pick].id, resp: responses[pick].resp};
        responses.delete(pick);
      end
    end
  endtask

  task automatic drive_ports(bit traffic);
    int          pick;
    int unsigned reserved;

    // fill request, held until taken
    if (!ar_valid || ar_ready) begin
      ar_valid <= 1'b0;
      if (traffic && chance(30)) begin
        trk_id_t tracker = trk_id_t'($urandom_range(0, TRACKERS - 1));
        line_t   line = pool[$urandom_range(0, POOL-1)];
        bit      taken = ar_valid && ar_ready && ar.tracker == tracker;
        if (!tracker_busy[tracker] && !taken && !line_reading(
                line
            ) && !(ar_valid && ar_ready && ar.line == line)) begin
          ar_valid <= 1'b1;
          ar       <= '{tracker: tracker, line: line};
        end
      end
    end

    // allocation, never for a line being read
    wb_alloc_valid <= 1'b0;
    reserved = 32'(wb_alloc_valid);
    if (streaming) begin
      stream_credit += 2;
      if (stream_credit >= 5) begin
        stream_credit -= 5;
        stream_backlog++;
      end
      if (stream_backlog > stream_backlog_max) stream_backlog_max = stream_backlog;
      if (stream_backlog > 0 && 32'(wb_free) > reserved) begin
        stream_backlog--;
        wb_alloc_valid <= 1'b1;
        wb_alloc       <= '{line: LINE_W'({$urandom, $urandom}), auto_release: 1'b1};
      end
    end else if (traffic && 32'(wb_free) > reserved && chance(45)) begin
      line_t line = pool[$urandom_range(0, POOL-1)];
      if (!line_reading(line) && !(ar_valid && ar.line == line)) begin
        wb_alloc_valid <= 1'b1;
        wb_alloc       <= '{line: line, auto_release: chance(50)};
      end
    end

    // array beats come in order from three cycles after allocation
    data_rsp_valid <= 1'b0;
    pick = -1;
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      entries[entry].age++;
      if (pick < 0 && entries[entry].busy && entries[entry].age >= 3 &&
          ((entries[entry].from_array[0] && !entries[entry].array_sent[0]) ||
           (entries[entry].from_array[1] && !entries[entry].array_sent[1]))) begin
        pick = entry;
      end
    end
    if (pick >= 0) begin
      bit beat = entries[pick].array_sent[0];
      data_rsp_valid <= 1'b1;
      data_rsp <= '{
          dest: DEST_WB,
          dest_id: trk_id_t'(pick),
          beat: beat,
          data: entries[pick].array_data[beat],
          poison: entries[pick].array_poison[beat]
      };
    end else if (chance(20)) begin
      data_rsp_valid <= 1'b1;
      data_rsp <= '{
          dest: chance(50) ? DEST_TRACKER : DEST_RELOC,
          dest_id: trk_id_t'($urandom_range(0, TRACKERS - 1)),
          beat: 1'($urandom),
          data: random_beat(),
          poison: '0
      };
    end

    // tracker beats, before or after the array beats
    wbdata_valid <= 1'b0;
    pick = -1;
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      if (pick < 0 && entries[entry].busy && !entries[entry].by_slot && !entries[entry].by_lbuf && chance(
              tracker_beat_percent
          ) && ((entries[entry].from_tracker[0] && !entries[entry].tracker_sent[0]) ||
                (entries[entry].from_tracker[1] && !entries[entry].tracker_sent[1]))) begin
        pick = entry;
      end
    end
    if (pick >= 0) begin
      bit beat = entries[pick].from_tracker[0] && !entries[pick].tracker_sent[0] ? 1'b0 : 1'b1;
      if (entries[pick].from_tracker[1] && !entries[pick].tracker_sent[1] && chance(50))
        beat = 1'b1;
      wbdata_valid <= 1'b1;
      wbdata <= '{
          entry: wb_id_t'(pick),
          beat: beat,
          data: entries[pick].tracker_data[beat],
          poison: entries[pick].tracker_poison[beat]
      };
    end

    // slot beats in order, then the release, in any cycle whatever the tracker port does
    slot_wbdata_valid  <= 1'b0;
    slot_release_valid <= 1'b0;
    pick = -1;
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      if (pick < 0 && entries[entry].busy && entries[entry].by_slot && !entries[entry].released &&
          chance(50)) begin
        pick = entry;
      end
    end
    if (pick >= 0) begin
      if (!entries[pick].tracker_sent[0] || !entries[pick].tracker_sent[1]) begin
        bit beat = entries[pick].tracker_sent[0];
        slot_wbdata_valid <= 1'b1;
        slot_wbdata <= '{
            entry: wb_id_t'(pick),
            beat: beat,
            data: entries[pick].tracker_data[beat],
            poison: entries[pick].tracker_poison[beat]
        };
      end else begin
        slot_release_valid <= 1'b1;
        slot_release <= '{entry: wb_id_t'(pick), drop: 1'b0};
      end
    end

    // line buffer beats in order, whatever the other ports do
    lbuf_wbdata_valid <= 1'b0;
    pick = -1;
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      if (pick < 0 && entries[entry].busy && entries[entry].by_lbuf &&
          (!entries[entry].tracker_sent[0] || !entries[entry].tracker_sent[1]) && chance(50)) begin
        pick = entry;
      end
    end
    if (pick >= 0) begin
      bit beat = entries[pick].tracker_sent[0];
      lbuf_wbdata_valid <= 1'b1;
      lbuf_wbdata <= '{
          entry: wb_id_t'(pick),
          beat: beat,
          data: entries[pick].tracker_data[beat],
          poison: entries[pick].tracker_poison[beat]
      };
    end

    // release once every beat is in, as a tracker releases only after its snoops
    wb_release_valid <= 1'b0;
    pick = -1;
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      if (pick < 0 && entries[entry].busy && !entries[entry].auto_release &&
          !entries[entry].by_slot &&
          !entries[entry].released && all_beats_in(
              wb_id_t'(entry)
          ) && chance(
              10
          )) begin
        pick = entry;
      end
    end
    if (pick >= 0) begin
      wb_release_valid <= 1'b1;
      wb_release <= '{entry: wb_id_t'(pick), drop: entries[pick].drop};
    end
  endtask

  task automatic clear_models();
    foreach (entries[entry]) entries[entry].busy = 1'b0;
    foreach (tracker_busy[tracker]) tracker_busy[tracker] = 1'b0;
    expected.delete();
    inflight.delete();
    recent_lines.delete();
    accepted_ars.delete();
    errors_due.delete();
    responses_due.delete();
    fills_due.delete();
    addresses.delete();
    beats_in.delete();
    writes_open.delete();
    write_line.delete();
    bursts.delete();
    responses.delete();
    w_beat = 0;
  endtask

  task automatic idle_inputs();
    arready          = 1'b0;
    awready          = 1'b0;
    wready           = 1'b0;
    rvalid           = 1'b0;
    r                = '0;
    bvalid           = 1'b0;
    b                = '0;
    ar_valid         = 1'b0;
    ar               = '0;
    wb_alloc_valid   = 1'b0;
    wb_alloc         = '0;
    data_rsp_valid   = 1'b0;
    data_rsp         = '0;
    wbdata_valid     = 1'b0;
    wbdata           = '0;
    wb_release_valid = 1'b0;
    wb_release       = '0;
    slot_wbdata_valid  = 1'b0;
    slot_wbdata        = '0;
    slot_release_valid = 1'b0;
    slot_release       = '0;
    lbuf_wbdata_valid  = 1'b0;
    lbuf_wbdata        = '0;
  endtask

  task automatic observe_and_drive(bit traffic);
    check_lines();
    check_error();
    check_response();
    observe_axi();
    check_fill();
    observe_ports();
    drive_memory();
    drive_ports(traffic);
  endtask

  task automatic step(bit traffic);
    @(posedge clk);
    cycle++;
    observe_and_drive(traffic);
  endtask

  function automatic bit drained();
    bit busy = expected.size() > 0 || bursts.size() > 0 || responses.size() > 0 ||
        fills_due.size() > 0 || ar_valid;
    foreach (tracker_busy[tracker]) busy |= tracker_busy[tracker];
    foreach (entries[entry]) busy |= entries[entry].busy && !entry_sendable(wb_id_t'(entry));
    foreach (inflight[line]) busy |= inflight[line] != 0;
    return !busy;
  endfunction

  task automatic run_traffic(int unsigned cycles);
    for (int unsigned count = 0; count < cycles; count++) begin
      step(1'b1);
    end
    for (int unsigned count = 0; count < DRAIN_LIMIT && !drained(); count++) begin
      step(1'b0);
    end
    for (int unsigned count = 0; count < 8; count++) begin
      step(1'b0);
    end
    check(CHECK_DRAIN, drained(), "traffic did not drain");
    check(CHECK_DRAIN, 32'(wb_free) == WB_ENTRIES, $sformatf("%0d buffer entries free", wb_free));
    check(CHECK_DRAIN, responses_due.size() == 0, $sformatf(
          "%0d write response reports missing", responses_due.size()));
    check(CHECK_DRAIN, errors_due.size() == 0, $sformatf(
          "%0d error records missing", errors_due.size()));
    foreach (lines[index]) begin
      check(CHECK_DRAIN, !lines[index].valid, $sformatf("line slot %0d still valid", index));
    end
  endtask

  // reset is applied and released at the falling edge, away from the stimulus
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      check(CHECK_RESET,
            !ar_ready && !arvalid && !awvalid && !wvalid && !rready && !bready &&
            !fill_valid && !err.valid,
            "port active in reset");
    end
    @(negedge clk);
    clear_models();
    rst_n = 1'b1;
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    automatic int unsigned seed = 1;
    automatic int unsigned groups_passed = 0;
    automatic int unsigned groups_failed = 0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sol_mem seed %0d", seed);

    foreach (pool[index]) begin
      pool[index] = LINE_W'({$urandom, $urandom});
      pool[index][3:0] = 4'(index);
    end

    rst_n = 1'b0;
    cycle = 0;
    idle_inputs();
    clear_models();

    // clean traffic, then errors, then a reset in mid-traffic
    apply_reset(4);
    error_rate = 0;
    run_traffic(TRAFFIC_CYCLES);
    error_rate = 10;
    run_traffic(TRAFFIC_CYCLES);
    for (int unsigned count = 0; count < TRAFFIC_CYCLES / 4; count++) begin
      step(1'b1);
    end
    apply_reset(3);

    // a request in the first cycle after reset
    ar_valid = 1'b1;
    ar       = '{tracker: trk_id_t'(5), line: pool[0]};
    @(posedge clk);
    cycle++;
    check(CHECK_RESET, !ar_ready, "fill request taken in the first cycle after reset");
    check(CHECK_RESET, 32'(wb_free) == WB_ENTRIES && lines == '0, "buffer not empty after reset");
    observe_and_drive(1'b1);
    error_rate = 5;
    run_traffic(TRAFFIC_CYCLES);

    // tracker beats in most cycles while slots write theirs beside them
    error_rate = 0;
    tracker_beat_percent = 100;
    slot_beats_beside = 0;
    lbuf_beats_beside = 0;
    run_traffic(TRAFFIC_CYCLES);
    tracker_beat_percent = 30;
    check(CHECK_BUFFER, slot_beats_beside > 0, "no slot beat beside a tracker beat");
    check(CHECK_BUFFER, lbuf_beats_beside > 0, "no line buffer beat beside a tracker or slot beat");
    $display("slot beats beside tracker beats: %0d, line buffer beats beside either: %0d", slot_beats_beside,
             lbuf_beats_beside);

    // dirty victims at 0.4 a cycle against a fixed write latency
    streaming  = 1'b1;
    error_rate = 0;
    for (int unsigned count = 0; count < STREAM_CYCLES / 4; count++) step(1'b0);
    stream_writes = 0;
    stream_backlog_max = 0;
    for (int unsigned count = 0; count < STREAM_CYCLES; count++) step(1'b0);
    check(CHECK_THROUGHPUT, stream_writes * 100 >= STREAM_CYCLES * 39, $sformatf(
          "%0d writes in %0d cycles", stream_writes, STREAM_CYCLES));
    check(CHECK_THROUGHPUT, stream_backlog_max <= 2, $sformatf(
          "allocation backlog reached %0d", stream_backlog_max));
    $display("streaming: %0d writes in %0d cycles, backlog at most %0d", stream_writes,
             STREAM_CYCLES, stream_backlog_max);
    streaming = 1'b0;
    run_traffic(0);


    for (int group = 0; group < CHECK_GROUPS; group++) begin
      automatic check_e name = check_e'(group);
      automatic bit good = failures[group] == 0 && passes[group] > 0;
      $display("%-18s %8d checks %6d failures %s", name.name(), passes[group] + failures[group],
               failures[group], good ? "pass" : "FAIL");
      if (good) groups_passed++;
      else groups_failed++;
    end
    $display("%0d passed, %0d failed", groups_passed, groups_failed);
    if (groups_failed != 0) $fatal(1, "tb_sol_mem failed");
    $finish;
  end

endmodule

`include "sol_assert.svh"

module sol_mem_write
  import sol_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            active_i,
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    output axi_ax_t                         m_axi_aw_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    output axi_w_t                          m_axi_w_o,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o,
    input  axi_b_t                          m_axi_b_i,
    output logic            [       WB_W:0] wb_free_o,
    input  logic                            wb_alloc_valid_i,
    input  mem_wb_alloc_t                   wb_alloc_i,
    output wb_id_t                          wb_alloc_id_o,
    input  logic                            data_rsp_valid_i,
    input  data_rd_rsp_t                    data_rsp_i,
    input  wb_mask_t                        array_pend_i,
    input  logic                            wbdata_valid_i,
    input  mem_wbdata_t                     wbdata_i,
    input  logic                            lbuf_wbdata_valid_i,
    input  mem_wbdata_t                     lbuf_wbdata_i,
    input  logic                            wb_release_valid_i,
    input  mem_wb_release_t                 wb_release_i,
    input  logic                            slot_wbdata_valid_i,
    input  mem_wbdata_t                     slot_wbdata_i,
    input  logic                            slot_release_valid_i,
    input  mem_wb_release_t                 slot_release_i,
    output mem_line_t       [MEM_LINES-1:0] lines_o,
    output logic                            error_valid_o,
    output line_t                           error_line_o,
    output logic                            resp_valid_o
);

  localparam int unsigned COUNT_W = WB_W + 1;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_W / 8));
  localparam logic [7:0] AXI_LEN_LINE = 8'(BEATS - 1);

  typedef logic [WB_ENTRIES-1:0] wb_vec_t;
  typedef logic [WRITE_TABLE-1:0] wt_vec_t;
  typedef logic [WT_W-1:0] wt_id_t;

  // writeback buffer
  wb_vec_t                                 wb_valid_q;
  line_t      [ WB_ENTRIES-1:0]            wb_line_q;
  wb_vec_t                                 wb_auto_q;
  wb_vec_t                                 wb_released_q;
  wb_vec_t                                 wb_drop_q;
  logic       [ WB_ENTRIES-1:0][BEATS-1:0] wb_have_q;
  logic       [ WB_ENTRIES-1:0][BEATS-1:0] wb_tracker_q;
  wb_vec_t                                 wb_sent_q;
  wb_vec_t    [ WB_ENTRIES-1:0]            wb_after_q;
  beat_data_t [ WB_ENTRIES-1:0][BEATS-1:0] wb_data_q;
  poison_t    [ WB_ENTRIES-1:0][BEATS-1:0] wb_poison_q;
  logic       [    COUNT_W-1:0]            free_count_q;
  logic       [    COUNT_W-1:0]            free_left;

  // buffer events
  wb_vec_t                                 alloc;
  wb_vec_t                                 alloc_lowest;
  wb_vec_t                                 same_line;
  wb_vec_t                                 release_keep;
  wb_vec_t                                 release_drop;
  wb_vec_t                                 drop_now;
  wb_vec_t                                 sent_out;
  wb_vec_t                                 freed;
  logic       [ WB_ENTRIES-1:0][BEATS-1:0] tracker_write;
  logic       [ WB_ENTRIES-1:0][BEATS-1:0] lbuf_write;
  logic       [ WB_ENTRIES-1:0][BEATS-1:0] slot_write;
  logic       [ WB_ENTRIES-1:0][BEATS-1:0] array_write;
  logic                                    array_valid;
  wb_id_t                                  array_entry;
  wb_vec_t                                 ready;

  // address pick and issue
  wb_vec_t                                 pick_request;
  wb_vec_t                                 pick;
  wb_id_t                                  pick_id;
  logic                                    pick_valid;
  logic                                    pick_load;
  logic                                    staged_valid_q;
  wb_vec_t                                 staged_q;
  wb_id_t                                  staged_id_q;
  line_t                                   staged_line_q;
  logic                                    staged_ready;
  logic                                    staged_leave;
  logic                                    pick_blocked;
  logic                                    aw_room;
  logic                                    issue;
  wt_vec_t                                 table_match;
  wt_vec_t                                 table_lowest;
  wt_id_t                                  table_id;

  // write table
  wt_vec_t                                 wt_valid_q;
  line_t      [WRITE_TABLE-1:0]            wt_line_q;

  // address channel
  logic                                    aw_valid_q;
  wt_id_t                                  aw_id_q;
  line_t                                   aw_line_q;
  logic                                    aw_poisoned_q;

  // data channel
  logic                                    order_ready;
  logic       [    COUNT_W-1:0]            order_count;
  logic                                    order_valid;
  wb_id_t                                  order_id;
  logic                                    order_pop;
  logic                                    w_load;
  logic                                    w_beat_q;
  logic                                    w_valid_q;
  axi_w_t                                  w_q;

  // response channel
  logic                                    b_valid_q;
  axi_b_t                                  b_q;
  wt_id_t                                  b_id;

  // allocation
  assign alloc_lowest = ~wb_valid_q & (wb_valid_q + 1'b1);
  assign alloc = wb_alloc_valid_i ? alloc_lowest : '0;

  always_comb begin
    wb_alloc_id_o = '0;
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      if (alloc_lowest[entry]) begin
        wb_alloc_id_o = wb_id_t'(entry);
      end
    end
  end

  // an older entry of the same line keeps this one out of the write table until it has left
  always_comb begin
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      same_line[entry] = wb_valid_q[entry] && !freed[entry] && wb_line_q[entry] == wb_alloc_i.line;
    end
  end

  // data arrival
  // a beat written by the tracker is never overwritten by an array beat, whichever comes first
  assign array_valid = data_rsp_valid_i && data_rsp_i.dest == DEST_WB;
  assign array_entry = wb_id_t'(data_rsp_i.dest_id);

  always_comb begin
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        tracker_write[entry][beat] = wbdata_valid_i && wbdata_i.entry == wb_id_t'(entry) &&
            wbdata_i.beat == 1'(beat);
        lbuf_write[entry][beat] = lbuf_wbdata_valid_i && lbuf_wbdata_i.entry == wb_id_t'(entry) &&
            lbuf_wbdata_i.beat == 1'(beat);
        slot_write[entry][beat] = slot_wbdata_valid_i && slot_wbdata_i.entry == wb_id_t'(entry) &&
            slot_wbdata_i.beat == 1'(beat);
        array_write[entry][beat] = array_valid && array_entry == wb_id_t'(entry) &&
            data_rsp_i.beat == 1'(beat) && !tracker_write[entry][beat] &&
            !lbuf_write[entry][beat] && !slot_write[entry][beat] && !wb_tracker_q[entry][beat];
      end
    end
  end

  // release
  always_comb begin
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      release_keep[entry] = wb_release_valid_i && wb_release_i.entry == wb_id_t'(entry) &&
          !wb_release_i.drop ||
          slot_release_valid_i && slot_release_i.entry == wb_id_t'(entry) && !slot_release_i.drop;
      release_drop[entry] = wb_release_valid_i && wb_release_i.entry == wb_id_t'(entry) &&
          wb_release_i.drop ||
          slot_release_valid_i && slot_release_i.entry == wb_id_t'(entry) && slot_release_i.drop;
    end
  end

  // an entry whose array beats are still to come is kept until they have landed
  assign drop_now = (release_drop | wb_drop_q) & ~array_pend_i;
  assign freed = drop_now | sent_out;

  // Buffer state. The lowest free entry takes the allocation's fields in every cycle and only
  // its valid bit follows wb_alloc_valid_i, which arrives late in the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q    <= '0;
      wb_line_q     <= '0;
      wb_auto_q     <= '0;
      wb_released_q <= '0;
      wb_drop_q     <= '0;
      wb_have_q     <= '0;
      wb_tracker_q  <= '0;
      wb_sent_q     <= '0;
      wb_after_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        if (alloc_lowest[entry]) begin
          wb_valid_q[entry]    <= wb_alloc_valid_i;
          wb_line_q[entry]     <= wb_alloc_i.line;
          wb_auto_q[entry]     <= wb_alloc_i.auto_release;
          wb_released_q[entry] <= 1'b0;
          wb_drop_q[entry]     <= 1'b0;
          wb_have_q[entry]     <= '0;
          wb_tracker_q[entry]  <= '0;
          wb_sent_q[entry]     <= 1'b0;
          wb_after_q[entry]    <= same_line;
        end else begin
          if (freed[entry]) begin
            wb_valid_q[entry] <= 1'b0;
          end
          if (release_keep[entry]) begin
            wb_released_q[entry] <= 1'b1;
          end
          wb_drop_q[entry] <= (wb_drop_q[entry] || release_drop[entry]) && array_pend_i[entry];
          wb_have_q[entry] <= wb_have_q[entry] | tracker_write[entry] | lbuf_write[entry] |
              slot_write[entry] | array_write[entry];
          wb_tracker_q[entry] <= wb_tracker_q[entry] | tracker_write[entry] | lbuf_write[entry] |
              slot_write[entry];
          if (issue && staged_q[entry]) begin
            wb_sent_q[entry] <= 1'b1;
          end
          wb_after_q[entry] <= wb_after_q[entry] & ~freed;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        if (tracker_write[entry][beat]) begin
          wb_data_q[entry][beat]   <= wbdata_i.data;
          wb_poison_q[entry][beat] <= wbdata_i.poison;
        end else if (lbuf_write[entry][beat]) begin
          wb_data_q[entry][beat]   <= lbuf_wbdata_i.data;
          wb_poison_q[entry][beat] <= lbuf_wbdata_i.poison;
        end else if (slot_write[entry][beat]) begin
          wb_data_q[entry][beat]   <= slot_wbdata_i.data;
          wb_poison_q[entry][beat] <= slot_wbdata_i.poison;
        end else if (array_write[entry][beat]) begin
          wb_data_q[entry][beat]   <= data_rsp_i.data;
          wb_poison_q[entry][beat] <= data_rsp_i.poison;
        end
      end
    end
  end

  // free count
  assign free_left = free_count_q + COUNT_W'($countones(freed));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= COUNT_W'(WB_ENTRIES);
    end else begin
      free_count_q <= |alloc ? free_left - 1'b1 : free_left;
    end
  end

  assign wb_free_o = free_count_q;

  // address issue
  // a write waits while the table holds an earlier write of its line
  always_comb begin
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      ready[entry] = wb_valid_q[entry] && &wb_have_q[entry] &&
          (wb_auto_q[entry] || wb_released_q[entry]) && !wb_sent_q[entry] &&
          wb_after_q[entry] == '0 && !array_pend_i[entry];
    end
  end

  // The pick is staged for a cycle, and the write table is compared with the staged line.
  // The staged entry is left out of the next pick.
  assign pick_request = ready & ~(staged_valid_q ? staged_q : '0);

  sol_rr_arb #(
      .N(WB_ENTRIES)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pick_request),
      .advance_i  (pick_load),
      .gnt_o      (pick),
      .gnt_idx_o  (pick_id),
      .gnt_valid_o(pick_valid)
  );

  assign pick_load = !staged_valid_q || staged_leave;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_valid_q <= 1'b0;
      staged_q       <= '0;
      staged_id_q    <= '0;
      staged_line_q  <= '0;
    end else if (pick_load) begin
      staged_valid_q <= pick_valid;
      staged_q       <= pick;
      staged_id_q    <= pick_id;
      staged_line_q  <= wb_line_q[pick_id];
    end
  end

  // the entry is checked again, because its array beats may still be owed
  assign staged_ready = |(ready & staged_q);

  always_comb begin
    for (int unsigned index = 0; index < WRITE_TABLE; index++) begin
      table_match[index] = wt_valid_q[index] && wt_line_q[index] == staged_line_q;
    end
  end

  assign table_lowest = ~wt_valid_q & (wt_valid_q + 1'b1);

  always_comb begin
    table_id = '0;
    for (int unsigned index = 0; index < WRITE_TABLE; index++) begin
      if (table_lowest[index]) begin
        table_id = wt_id_t'(index);
      end
    end
  end

  // a blocked or stale pick leaves the stage, so other lines are not held behind it
  assign pick_blocked = staged_valid_q && (|table_match || !staged_ready);
  assign aw_room = !aw_valid_q || m_axi_awready_i;
  assign issue = staged_valid_q && !pick_blocked && |table_lowest && aw_room;
  assign staged_leave = issue || pick_blocked;

  // write table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_valid_q <= '0;
      wt_line_q  <= '0;
    end else begin
      for (int unsigned index = 0; index < WRITE_TABLE; index++) begin
        if (issue && table_lowest[index]) begin
          wt_valid_q[index] <= 1'b1;
          wt_line_q[index]  <= staged_line_q;
        end else if (b_valid_q && b_id == wt_id_t'(index)) begin
          wt_valid_q[index] <= 1'b0;
        end
      end
    end
  end

  // address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q    <= 1'b0;
      aw_id_q       <= '0;
      aw_line_q     <= '0;
      aw_poisoned_q <= 1'b0;
    end else if (issue) begin
      aw_valid_q    <= 1'b1;
      aw_id_q       <= table_id;
      aw_line_q     <= staged_line_q;
      aw_poisoned_q <= |wb_poison_q[staged_id_q];
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;

  always_comb begin
    m_axi_aw_o       = '0;
    m_axi_aw_o.id    = AXI_ID_W'(aw_id_q);
    m_axi_aw_o.addr  = {aw_line_q, LINE_OFFSET_W'(0)};
    m_axi_aw_o.len   = AXI_LEN_LINE;
    m_axi_aw_o.size  = AXI_SIZE_BEAT;
    m_axi_aw_o.burst = AXI_BURST_INCR;
    m_axi_aw_o.cache = AXI_CACHE;
    m_axi_aw_o.user  = aw_poisoned_q;
  end

  // data channel
  // beats follow the address order and may go out before their address is accepted
  sol_fifo #(
      .T    (wb_id_t),
      .DEPTH(WB_ENTRIES)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (order_ready),
      .in_data_i  (staged_id_q),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_id),
      .count_o    (order_count)
  );

  assign w_load = order_valid && (!w_valid_q || m_axi_wready_i);
  assign order_pop = w_load && w_beat_q;

  always_comb begin
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      sent_out[entry] = order_pop && order_id == wb_id_t'(entry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q  <= 1'b0;
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_beat_q  <= !w_beat_q;
      w_valid_q <= 1'b1;
    end else if (m_axi_wready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_q.data <= wb_data_q[order_id][w_beat_q];
      w_q.strb <= '1;
      w_q.last <= w_beat_q;
      w_q.user <= wb_poison_q[order_id][w_beat_q];
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_w_o = w_q;

  // response channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && active_i;
      if (m_axi_bvalid_i) begin
        b_q <= m_axi_b_i;
      end
    end
  end

  assign m_axi_bready_o = active_i;
  assign b_id = wt_id_t'(b_q.id);
  assign resp_valid_o = b_valid_q;
  assign error_valid_o = b_valid_q && b_q.resp[1];
  assign error_line_o = wt_line_q[b_id];

  // line compare
  always_comb begin
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      lines_o[entry].valid = wb_valid_q[entry];
      lines_o[entry].line  = wb_line_q[entry];
    end
    for (int unsigned index = 0; index < WRITE_TABLE; index++) begin
      lines_o[WB_ENTRIES+index].valid = wt_valid_q[index];
      lines_o[WB_ENTRIES+index].line  = wt_line_q[index];
    end
  end

  // parameters
  `SOL_ASSERT_INIT(table_ids_fit, WRITE_TABLE <= 1 << AXI_ID_W)
  `SOL_ASSERT_INIT(line_count, MEM_LINES == WB_ENTRIES + WRITE_TABLE)

  // buffer
  `SOL_ASSERT_KNOWN(alloc_valid_known, wb_alloc_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(wbdata_valid_known, wbdata_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(release_valid_known, wb_release_valid_i, clk_i, rst_ni)
  `SOL_ASSERT(alloc_only_when_free, wb_alloc_valid_i |-> free_count_q != '0, clk_i, rst_ni)
  `SOL_ASSERT(free_count_matches, 32'(free_count_q) == 32'($countones(~wb_valid_q)), clk_i, rst_ni)
  `SOL_ASSERT(array_entry_in_range, array_valid |-> 32'(data_rsp_i.dest_id) < WB_ENTRIES, clk_i,
              rst_ni)
  `SOL_ASSERT(array_beat_to_entry, array_valid |-> wb_valid_q[array_entry], clk_i, rst_ni)
  `SOL_ASSERT(array_beat_before_send, array_valid |-> !wb_sent_q[array_entry], clk_i, rst_ni)
  `SOL_ASSERT(array_beat_once, array_write != '0 |-> (array_write & wb_have_q) == '0, clk_i, rst_ni)
  `SOL_ASSERT(tracker_beat_to_entry, wbdata_valid_i |-> wb_valid_q[wbdata_i.entry], clk_i, rst_ni)
  `SOL_ASSERT(tracker_beat_before_send, wbdata_valid_i |-> !wb_sent_q[wbdata_i.entry], clk_i,
              rst_ni)
  `SOL_ASSERT(release_to_entry, wb_release_valid_i |-> wb_valid_q[wb_release_i.entry], clk_i,
              rst_ni)
  `SOL_ASSERT(release_once, wb_release_valid_i |-> !wb_released_q[wb_release_i.entry], clk_i,
              rst_ni)
  `SOL_ASSERT(release_only_held, wb_release_valid_i |-> !wb_auto_q[wb_release_i.entry], clk_i,
              rst_ni)
  `SOL_ASSERT_KNOWN(slot_wbdata_valid_known, slot_wbdata_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(slot_release_valid_known, slot_release_valid_i, clk_i, rst_ni)
  `SOL_ASSERT(slot_beat_to_entry, slot_wbdata_valid_i |-> wb_valid_q[slot_wbdata_i.entry], clk_i,
              rst_ni)
  `SOL_ASSERT(slot_beat_before_send, slot_wbdata_valid_i |-> !wb_sent_q[slot_wbdata_i.entry],
              clk_i, rst_ni)
  `SOL_ASSERT(slot_release_to_entry, slot_release_valid_i |-> wb_valid_q[slot_release_i.entry],
              clk_i, rst_ni)
  `SOL_ASSERT(slot_release_once, slot_release_valid_i |-> !wb_released_q[slot_release_i.entry],
              clk_i, rst_ni)
  `SOL_ASSERT(slot_release_only_held, slot_release_valid_i |-> !wb_auto_q[slot_release_i.entry],
              clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(lbuf_wbdata_valid_known, lbuf_wbdata_valid_i, clk_i, rst_ni)
  `SOL_ASSERT(lbuf_beat_to_entry, lbuf_wbdata_valid_i |-> wb_valid_q[lbuf_wbdata_i.entry], clk_i,
              rst_ni)
  `SOL_ASSERT(lbuf_beat_before_send, lbuf_wbdata_valid_i |-> !wb_sent_q[lbuf_wbdata_i.entry],
              clk_i, rst_ni)
  `SOL_ASSERT(writers_apart, (tracker_write & slot_write) == '0, clk_i, rst_ni)
  `SOL_ASSERT(lbuf_writer_apart, ((tracker_write | slot_write) & lbuf_write) == '0, clk_i, rst_ni)
  `SOL_ASSERT(
      releases_apart,
      wb_release_valid_i && slot_release_valid_i |-> wb_release_i.entry != slot_release_i.entry,
      clk_i, rst_ni)
  `SOL_ASSERT(freed_once, (drop_now & sent_out) == '0, clk_i, rst_ni)
  `SOL_ASSERT(pending_entry_kept, (alloc_lowest & array_pend_i) == '0, clk_i, rst_ni)
  `SOL_ASSERT(dropped_entry_idle, (wb_drop_q & ~wb_valid_q) == '0, clk_i, rst_ni)
  `SOL_COVER(drop_waits_for_array, release_drop != '0 && (release_drop & array_pend_i) != '0,
             clk_i, rst_ni)
  `SOL_ASSERT(sent_entry_complete, sent_out != '0 |-> (sent_out & ~wb_sent_q) == '0, clk_i, rst_ni)

  // table
  `SOL_ASSERT(issue_into_free_entry, issue |-> $onehot(table_lowest)
                                     && (table_lowest & wt_valid_q) == '0, clk_i, rst_ni)
  `SOL_ASSERT(order_has_room, issue |-> order_ready, clk_i, rst_ni)
  `SOL_ASSERT(order_matches_sent, 32'(order_count) == 32'($countones(wb_sent_q & wb_valid_q)),
              clk_i, rst_ni)
  `SOL_ASSERT(one_write_per_line, issue |-> (table_match == '0), clk_i, rst_ni)
  `SOL_ASSERT(b_to_table_entry, b_valid_q |-> 32'(b_q.id) < WRITE_TABLE && wt_valid_q[b_id], clk_i,
              rst_ni)
  `SOL_ASSERT(b_after_address, b_valid_q |-> !(aw_valid_q && aw_id_q == b_id), clk_i, rst_ni)
  `SOL_COVER(table_full, wt_valid_q == '1, clk_i, rst_ni)
  `SOL_COVER(write_waits_for_line, pick_blocked, clk_i, rst_ni)

  // handshakes
  `SOL_ASSERT(aw_held, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                       (m_axi_aw_o), clk_i, rst_ni)
  `SOL_ASSERT(w_held, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(m_axi_w_o),
              clk_i, rst_ni)
  `SOL_ASSERT(wlast_on_second_beat, m_axi_wvalid_o |-> m_axi_w_o.last == !w_beat_q, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(aw_known, m_axi_awvalid_o ? m_axi_aw_o : '0, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(w_control_known, m_axi_wvalid_o ? {m_axi_w_o.last, m_axi_w_o.strb} : '0, clk_i,
                    rst_ni)
  `SOL_ASSERT_KNOWN(bvalid_known, m_axi_bvalid_i, clk_i, rst_ni)

endmodule

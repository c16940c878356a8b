`include "sol_assert.svh"

module sol_mem
  import sol_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output logic                            m_axi_awvalid_o,
    input  logic                            m_axi_awready_i,
    output axi_ax_t                         m_axi_aw_o,
    output logic                            m_axi_wvalid_o,
    input  logic                            m_axi_wready_i,
    output axi_w_t                          m_axi_w_o,
    input  logic                            m_axi_bvalid_i,
    output logic                            m_axi_bready_o,
    input  axi_b_t                          m_axi_b_i,
    output logic                            m_axi_arvalid_o,
    input  logic                            m_axi_arready_i,
    output axi_ax_t                         m_axi_ar_o,
    input  logic                            m_axi_rvalid_i,
    output logic                            m_axi_rready_o,
    input  axi_r_t                          m_axi_r_i,
    input  logic                            ar_valid_i,
    input  mem_ar_t                         ar_i,
    output logic                            ar_ready_o,
    output logic                            fill_valid_o,
    output mem_fill_t                       fill_o,
    output logic            [       WB_W:0] wb_free_o,
    input  logic                            wb_alloc_valid_i,
    input  mem_wb_alloc_t                   wb_alloc_i,
    output wb_id_t                          wb_alloc_id_o,
    input  logic                            data_rsp_valid_i,
    input  data_rd_rsp_t                    data_rsp_i,
    input  wb_mask_t                        wb_pend_i,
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
    output logic                            wr_resp_valid_o,
    output line_t                           wr_resp_line_o,
    output logic                            wr_resp_err_o,
    output err_rec_t                        err_o
);

  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_W / 8));
  localparam logic [7:0] AXI_LEN_LINE = 8'(BEATS - 1);

  // ready from the first cycle after reset, so nothing is taken while in reset
  logic                     active_q;

  // fill requests
  logic     [MEM_LINES-1:0] line_match;
  logic                     ar_conflict;
  logic                     ar_take;
  logic                     ar_load;
  logic                     ar_valid_q;
  mem_ar_t                  ar_q;
  line_t    [ TRACKERS-1:0] read_line_q;
  logic                     ar_room;
  logic                     ar_head_valid;
  mem_ar_t                  ar_head;
  logic     [          1:0] ar_count;

  // fill data
  logic                     r_valid;
  trk_id_t                  r_tracker;
  logic                     r_error;
  trk_vec_t                 r_beat_q;
  trk_vec_t                 r_failed_q;

  // error log
  logic                     write_error;
  line_t                    write_error_line;
  logic                     read_error;
  logic                     write_pending_q;
  line_t                    write_pending_line_q;
  logic                     read_pending_q;
  line_t                    read_pending_line_q;
  logic                     write_ready;
  line_t                    write_ready_line;
  logic                     read_ready;
  line_t                    read_ready_line;
  logic                     report_write;
  logic                     report_read;
  logic                     last_write_q;
  err_rec_t                 err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // writes
  sol_mem_write u_write (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .active_i            (active_q),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_aw_o          (m_axi_aw_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_w_o           (m_axi_w_o),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o),
      .m_axi_b_i           (m_axi_b_i),
      .wb_free_o           (wb_free_o),
      .wb_alloc_valid_i    (wb_alloc_valid_i),
      .wb_alloc_i          (wb_alloc_i),
      .wb_alloc_id_o       (wb_alloc_id_o),
      .data_rsp_valid_i    (data_rsp_valid_i),
      .data_rsp_i          (data_rsp_i),
      .array_pend_i        (wb_pend_i),
      .wbdata_valid_i      (wbdata_valid_i),
      .wbdata_i            (wbdata_i),
      .lbuf_wbdata_valid_i (lbuf_wbdata_valid_i),
      .lbuf_wbdata_i       (lbuf_wbdata_i),
      .wb_release_valid_i  (wb_release_valid_i),
      .wb_release_i        (wb_release_i),
      .slot_wbdata_valid_i (slot_wbdata_valid_i),
      .slot_wbdata_i       (slot_wbdata_i),
      .slot_release_valid_i(slot_release_valid_i),
      .slot_release_i      (slot_release_i),
      .lines_o             (lines_o),
      .error_valid_o       (write_error),
      .error_line_o        (write_error_line),
      .resp_valid_o        (wr_resp_valid_o)
  );

  // write responses go to the trackers by line
  assign wr_resp_line_o = write_error_line;
  assign wr_resp_err_o = write_error;

  // fill requests
  // The requests pass a fall-through queue whose ready comes from its count alone, so the late
  // m_axi_arready_i moves only registers of this unit and never reaches the tracker.
  assign ar_take = ar_valid_i && ar_ready_o;

  sol_fifo #(
      .T           (mem_ar_t),
      .DEPTH       (2),
      .FALL_THROUGH(1'b1)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_valid_i && active_q),
      .in_ready_o (ar_room),
      .in_data_i  (ar_i),
      .out_valid_o(ar_head_valid),
      .out_ready_i(ar_load),
      .out_data_o (ar_head),
      .count_o    (ar_count)
  );

  assign ar_ready_o = active_q && ar_room;

  // a line still in the buffer or the table is written before it is read again
  always_comb begin
    for (int unsigned index = 0; index < MEM_LINES; index++) begin
      line_match[index] = lines_o[index].valid && lines_o[index].line == ar_head.line;
    end
  end

  assign ar_conflict = |line_match || (wb_alloc_valid_i && wb_alloc_i.line == ar_head.line);
  assign ar_load = ar_head_valid && !ar_conflict && (!ar_valid_q || m_axi_arready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q <= '0;
    end else if (ar_load) begin
      ar_q <= ar_head;
    end
  end

  // kept per tracker for the error log only
  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      read_line_q[ar_i.tracker] <= ar_i.line;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;

  always_comb begin
    m_axi_ar_o       = '0;
    m_axi_ar_o.id    = AXI_ID_W'(ar_q.tracker);
    m_axi_ar_o.addr  = {ar_q.line, LINE_OFFSET_W'(0)};
    m_axi_ar_o.len   = AXI_LEN_LINE;
    m_axi_ar_o.size  = AXI_SIZE_BEAT;
    m_axi_ar_o.burst = AXI_BURST_INCR;
    m_axi_ar_o.cache = AXI_CACHE;
  end

  // fill data
  // An R beat goes to fill_o in the cycle it arrives, because the tracker registers it with its
  // line buffer row decoded, and a register here would add a cycle to every miss. The beat index
  // comes from its place in the burst, because bursts of different IDs interleave.
  assign m_axi_rready_o = active_q;
  assign r_valid = m_axi_rvalid_i && active_q;
  assign r_tracker = trk_id_t'(m_axi_r_i.id);
  assign r_error = m_axi_r_i.resp[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q   <= '0;
      r_failed_q <= '0;
    end else if (r_valid) begin
      r_beat_q[r_tracker]   <= !m_axi_r_i.last;
      r_failed_q[r_tracker] <= !m_axi_r_i.last && (r_failed_q[r_tracker] || r_error);
    end
  end

  assign fill_valid_o = r_valid;
  assign fill_o = '{
          tracker: r_tracker,
          beat: r_beat_q[r_tracker],
          data: m_axi_r_i.data,
          poison: r_error ? '1 : m_axi_r_i.user,
          err: r_error
      };

  // error log
  // one record a cycle, alternating when both kinds wait, and a third error is lost while both wait
  assign read_error = r_valid && r_error && !r_failed_q[r_tracker];

  assign write_ready = write_pending_q || write_error;
  assign write_ready_line = write_pending_q ? write_pending_line_q : write_error_line;
  assign read_ready = read_pending_q || read_error;
  assign read_ready_line = read_pending_q ? read_pending_line_q : read_line_q[r_tracker];
  assign report_write = write_ready && (!read_ready || !last_write_q);
  assign report_read = read_ready && !report_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pending_q      <= 1'b0;
      write_pending_line_q <= '0;
      read_pending_q       <= 1'b0;
      read_pending_line_q  <= '0;
      last_write_q         <= 1'b0;
      err_q                <= '0;
    end else begin
      if (!report_write) begin
        write_pending_q      <= write_ready;
        write_pending_line_q <= write_ready_line;
      end else begin
        write_pending_q      <= write_pending_q && write_error;
        write_pending_line_q <= write_error_line;
      end
      if (!report_read) begin
        read_pending_q      <= read_ready;
        read_pending_line_q <= read_ready_line;
      end else begin
        read_pending_q      <= read_pending_q && read_error;
        read_pending_line_q <= read_line_q[r_tracker];
      end
      if (report_write || report_read) begin
        last_write_q <= report_write;
      end
      err_q <= '0;
      if (report_write || report_read) begin
        err_q.valid <= 1'b1;
        err_q.kind  <= report_write ? ERR_AXI_WRITE : ERR_AXI_READ;
        err_q.line  <= report_write ? write_ready_line : read_ready_line;
      end
    end
  end

  assign err_o = err_q;

  // parameters
  `SOL_ASSERT_INIT(tracker_ids_fit, TRACKERS <= 1 << AXI_ID_W)

  // fill requests
  `SOL_ASSERT_KNOWN(ar_valid_known, ar_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(ar_known, ar_valid_i ? ar_i : '0, clk_i, rst_ni)
  `SOL_ASSERT(ar_request_held, ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_i), clk_i,
              rst_ni)
  `SOL_ASSERT(ar_tracker_in_range, ar_valid_i |-> 32'(ar_i.tracker) < TRACKERS, clk_i, rst_ni)
  `SOL_ASSERT(ar_queue_valid, ar_head_valid == (ar_count != '0 || (ar_valid_i && active_q)), clk_i,
              rst_ni)
  for (genvar index = 0; index < MEM_LINES; index++) begin : gen_line_check
    `SOL_ASSERT(no_read_of_written_line,
                m_axi_arvalid_o |-> !(lines_o[index].valid && lines_o[index].line == ar_q.line),
                clk_i, rst_ni)
  end

  // axi
  `SOL_ASSERT(ar_held, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                       (m_axi_ar_o), clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(ar_out_known, m_axi_arvalid_o ? m_axi_ar_o : '0, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rvalid_known, m_axi_rvalid_i, clk_i, rst_ni)
  `SOL_ASSERT(r_id_in_range, r_valid |-> 32'(m_axi_r_i.id) < TRACKERS, clk_i, rst_ni)
  `SOL_ASSERT(r_last_on_second_beat, r_valid |-> m_axi_r_i.last == r_beat_q[r_tracker], clk_i,
              rst_ni)
  `SOL_COVER(r_interleaved, r_valid && r_beat_q != '0 && !r_beat_q[r_tracker], clk_i, rst_ni)
  `SOL_COVER(errors_meet, write_ready && read_ready, clk_i, rst_ni)

endmodule

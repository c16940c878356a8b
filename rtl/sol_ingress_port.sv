`include "sol_assert.svh"

module sol_ingress_port
  import sol_pkg::*;
  import sol_ingress_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input logic         clk_i,
    input logic         rst_ni,
    input slice_count_e slices_i,
    input logic         init_done_i,
    input logic         hold_i,
    output logic        idle_o,

    // core side
    input  logic         core_req_valid_i,
    output logic         core_req_ready_o,
    input  core_req_t    core_req_i,
    input  logic         core_wdata_valid_i,
    output logic         core_wdata_ready_o,
    input  core_wdata_t  core_wdata_i,
    input  logic         core_snprsp_valid_i,
    output logic         core_snprsp_ready_o,
    input  core_snprsp_t core_snprsp_i,
    output logic         core_rsp_valid_o,
    input  logic         core_rsp_ready_i,
    output core_rsp_t    core_rsp_o,
    output logic         core_rdata_valid_o,
    input  logic         core_rdata_ready_i,
    output core_rdata_t  core_rdata_o,
    output logic         core_snp_valid_o,
    input  logic         core_snp_ready_i,
    output core_snp_t    core_snp_o,

    // request heads, one per slice
    input  logic     [NUM_SLICES-1:0] read_open_i,
    input  logic     [NUM_SLICES-1:0] credit_open_i,
    output logic     [NUM_SLICES-1:0] req_valid_o,
    output slc_req_t [NUM_SLICES-1:0] req_o,
    input  logic     [NUM_SLICES-1:0] req_taken_i,

    // write data and snoop responses
    output logic           wdata_valid_o,
    output ingress_wdata_t wdata_o,
    input  logic           wdata_taken_i,
    output logic           snprsp_valid_o,
    output slice_id_t      snprsp_slice_o,
    output slc_snprsp_t    snprsp_o,
    input  logic           snprsp_taken_i,

    // return channels
    output logic           rdata_room_o,
    input  logic           rdata_reserve_i,
    input  logic           rdata_cancel_i,
    input  logic           rdata_push_valid_i,
    input  ingress_rdata_t rdata_push_i,
    output logic           rsp_room_o,
    input  logic           rsp_reserve_i,
    input  logic           rsp_cancel_i,
    input  logic           rsp_push_valid_i,
    input  ingress_rsp_t   rsp_push_i,
    output logic           snp_room_o,
    input  logic           snp_reserve_i,
    input  logic           snp_cancel_i,
    input  logic           snp_push_valid_i,
    input  core_snp_t      snp_push_i,

    // delivery
    output delivery_t rdata_delivery_o,
    output delivery_t rsp_delivery_o
);

  localparam core_id_t CORE = core_id_t'(CORE_ID);
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_QUEUE_DEPTH + 1);
  localparam int unsigned EVICT_COUNT_W = $clog2(EVICT_QUEUE_DEPTH + 1);
  localparam int unsigned RECORD_COUNT_W = $clog2(WB_RECORDS + 1);
  localparam int unsigned BUFFER_COUNT_W = $clog2(WB_BUFFER_DEPTH + 1);
  localparam int unsigned UNSENT_COUNT_W = $clog2(WB_UNSENT_LIMIT + 1);
  localparam int unsigned SNOOP_COUNT_W = $clog2(SNOOP_BUFFER_DEPTH + 1);
  localparam int unsigned OPEN_COUNT_W = $clog2(PORT_OPEN_LIMIT + 1);

  slice_id_t                                            req_slice;
  logic                                                 req_writeback;
  logic                                                 req_eviction;
  logic                                                 req_allowed;
  logic                                                 req_accept;
  slc_req_t                                             req_entry;
  logic           [    NUM_SLICES-1:0]                  queue_in_valid;
  logic           [    NUM_SLICES-1:0]                  queue_in_ready;
  logic           [    NUM_SLICES-1:0][REQ_COUNT_W-1:0] queue_count;
  logic           [    NUM_SLICES-1:0]                  read_valid;
  slc_req_t       [    NUM_SLICES-1:0]                  read_head;
  logic           [    NUM_SLICES-1:0]                  read_ready;
  logic           [    NUM_SLICES-1:0]                  read_taken;
  logic                                                 evict_in_valid;
  logic                                                 evict_in_ready;
  logic                                                 evict_valid;
  ingress_req_t                                         evict_head;
  logic           [ EVICT_COUNT_W-1:0]                  evict_count;
  logic           [    NUM_SLICES-1:0]                  evict_ready;
  logic                                                 evict_taken;
  logic           [    NUM_SLICES-1:0]                  pick_eviction;
  logic           [    NUM_SLICES-1:0]                  contended;
  logic           [    NUM_SLICES-1:0]                  prefer_read_q;
  logic           [    NUM_SLICES-1:0][OPEN_COUNT_W-1:0] open_q;
  logic           [    NUM_SLICES-1:0][OPEN_COUNT_W-1:0] open_d;
  logic           [    NUM_SLICES-1:0]                  open_full_q;
  logic                                                 rdata_done;
  logic                                                 rsp_done;

  logic           [    NUM_SLICES-1:0]                  writeback_taken;
  logic                                                 writeback_sent;
  logic           [UNSENT_COUNT_W-1:0]                  unsent_q;
  logic           [UNSENT_COUNT_W-1:0]                  unsent_d;
  logic                                                 record_ready;
  logic                                                 record_valid;
  logic                                                 record_done;
  slice_id_t                                            record_slice;
  logic           [RECORD_COUNT_W-1:0]                  record_count;

  logic                                                 wdata_snoop;
  logic                                                 wb_beat_accept;
  logic                                                 snoop_beat_accept;
  logic                                                 wb_beat_q;
  ingress_wdata_t                                       wb_beat;
  logic                                                 buffer_ready;
  logic                                                 buffer_valid;
  logic                                                 buffer_taken;
  ingress_wdata_t                                       buffer_head;
  logic           [BUFFER_COUNT_W-1:0]                  buffer_count;
  logic                                                 beat_of_unsent;
  logic           [BUFFER_COUNT_W-1:0]                  held_q;
  logic           [BUFFER_COUNT_W-1:0]                  held_d;
  logic           [BUFFER_COUNT_W-1:0]                  held_now;
  logic           [BUFFER_COUNT_W-1:0]                  held_of_sent;
  logic                                                 wb_eligible;

  ingress_wdata_t                                       snoop_beat;
  logic                                                 snoop_ready;
  logic                                                 snoop_valid;
  logic                                                 snoop_taken;
  ingress_wdata_t                                       snoop_head;
  logic           [ SNOOP_COUNT_W-1:0]                  snoop_count;
  snoop_tag_t                                           snoop_tag;
  logic                                                 snoop_eligible;
  logic                                                 pick_writeback;
  logic                                                 prefer_writeback_q;

  logic                                                 snprsp_accept;
  logic                                                 snprsp_valid_q;
  core_snprsp_t                                         snprsp_q;

  ingress_rdata_t                                       rdata_head;
  ingress_rsp_t                                         rsp_head;
  delivery_t                                            rdata_delivery_d;
  delivery_t                                            rsp_delivery_d;

  // request acceptance
  assign req_slice = slice_hash(core_req_i.line, slices_i);
  assign req_writeback = core_req_i.op == REQ_WRITEBACK;
  assign req_eviction = req_writeback || core_req_i.op == REQ_EVICT;

  // a WriteBack waits at the port while two others have not reached their slices
  assign req_allowed = init_done_i && !hold_i &&
      !(req_writeback && (unsent_q == UNSENT_COUNT_W'(WB_UNSENT_LIMIT) || !record_ready));
  assign core_req_ready_o = req_allowed && !open_full_q[req_slice] &&
      (req_eviction ? evict_in_ready : queue_in_ready[req_slice]);
  assign req_accept = core_req_valid_i && core_req_ready_o;

  assign req_entry = '{
          core: CORE,
          op: core_req_i.op,
          line: core_req_i.line,
          txn: core_req_i.txn,
          part: core_req_i.part,
          evict_credit: 1'b0
      };

  // read queues per slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_queue
    assign queue_in_valid[s] = core_req_valid_i && req_allowed && !open_full_q[s] &&
        !req_eviction && req_slice == slice_id_t'(s);

    sol_fifo #(
        .T           (slc_req_t),
        .DEPTH       (REQ_QUEUE_DEPTH),
        .FALL_THROUGH(REQ_QUEUE_BYPASS)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (queue_in_valid[s]),
        .in_ready_o (queue_in_ready[s]),
        .in_data_i  (req_entry),
        .out_valid_o(read_valid[s]),
        .out_ready_i(read_taken[s]),
        .out_data_o (read_head[s]),
        .count_o    (queue_count[s])
    );
  end

  // one eviction queue for every slice
  assign evict_in_valid = core_req_valid_i && req_allowed && !open_full_q[req_slice] &&
      req_eviction;

  sol_fifo #(
      .T           (ingress_req_t),
      .DEPTH       (EVICT_QUEUE_DEPTH),
      .FALL_THROUGH(REQ_QUEUE_BYPASS)
  ) u_evict_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (evict_in_valid),
      .in_ready_o (evict_in_ready),
      .in_data_i  ('{slice: req_slice, req: req_entry}),
      .out_valid_o(evict_valid),
      .out_ready_i(evict_taken),
      .out_data_o (evict_head),
      .count_o    (evict_count)
  );

  // Each slice sees one head of this port. Reads need a credit beyond the eviction
  // share, and an eviction any credit. When both heads may go to the same slice they
  // take turns, so that neither class can hold the other back.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_head
    assign read_ready[s] = read_valid[s] && read_open_i[s];
    assign evict_ready[s] = evict_valid && evict_head.slice == slice_id_t'(s) && credit_open_i[s];
    assign pick_eviction[s] = evict_ready[s] && (!read_ready[s] || !prefer_read_q[s]);
    assign req_valid_o[s] = read_ready[s] || evict_ready[s];
    assign req_o[s] = pick_eviction[s] ? evict_head.req : read_head[s];
    assign read_taken[s] = req_taken_i[s] && !pick_eviction[s];
    assign contended[s] = req_taken_i[s] && read_ready[s] && evict_ready[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prefer_read_q[s] <= 1'b0;
      end else if (contended[s]) begin
        prefer_read_q[s] <= pick_eviction[s];
      end
    end
  end

  assign evict_taken = |(req_taken_i & pick_eviction);

  // writeback in flight to its slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_writeback_taken
    assign writeback_taken[s] = req_taken_i[s] && req_o[s].op == REQ_WRITEBACK;
  end

  assign writeback_sent = |writeback_taken;

  assign unsent_d = unsent_q + UNSENT_COUNT_W'(req_accept && req_writeback) -
      UNSENT_COUNT_W'(writeback_sent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q <= '0;
    end else begin
      unsent_q <= unsent_d;
    end
  end

  // slices of the writebacks still owing data
  sol_fifo #(
      .T    (slice_id_t),
      .DEPTH(WB_RECORDS)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_accept && req_writeback),
      .in_ready_o (record_ready),
      .in_data_i  (req_slice),
      .out_valid_o(record_valid),
      .out_ready_i(record_done),
      .out_data_o (record_slice),
      .count_o    (record_count)
  );

  // write data acceptance
  assign wdata_snoop = core_wdata_i.kind == WDATA_SNOOP;
  assign core_wdata_ready_o = init_done_i &&
      (wdata_snoop ? snoop_ready : record_valid && buffer_ready);
  assign wb_beat_accept = core_wdata_valid_i && core_wdata_ready_o && !wdata_snoop;
  assign snoop_beat_accept = core_wdata_valid_i && core_wdata_ready_o && wdata_snoop;
  assign record_done = wb_beat_accept && wb_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_beat_q <= 1'b0;
    end else if (wb_beat_accept) begin
      wb_beat_q <= !wb_beat_q;
    end
  end

  // writeback data buffer
  assign wb_beat = '{
          slice: record_slice,
          wdata: '{
              core: CORE,
              kind: WDATA_WRITEBACK,
              tracker: '0,
              beat: core_wdata_i.beat,
              data: core_wdata_i.data
          }
      };

  sol_fifo #(
      .T    (ingress_wdata_t),
      .DEPTH(WB_BUFFER_DEPTH)
  ) u_wb_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wb_beat_accept),
      .in_ready_o (buffer_ready),
      .in_data_i  (wb_beat),
      .out_valid_o(buffer_valid),
      .out_ready_i(buffer_taken),
      .out_data_o (buffer_head),
      .count_o    (buffer_count)
  );

  // Beats of unsent writebacks sit at the tail of the buffer until their request is sent.
  // Writebacks are sent and fed in order, so a beat belongs to an unsent one when no more
  // writebacks owe data than are unsent, and the oldest unsent one holds the first BEATS
  // held beats. A send takes those off the count after this cycle's beat is added, so a
  // beat that arrives in its send cycle is released with it.
  assign beat_of_unsent = {{(BUFFER_COUNT_W - RECORD_COUNT_W) {1'b0}}, record_count} <=
      BUFFER_COUNT_W'(unsent_q);
  assign held_now = held_q + BUFFER_COUNT_W'(wb_beat_accept && beat_of_unsent);
  assign held_of_sent = held_now > BUFFER_COUNT_W'(BEATS) ? BUFFER_COUNT_W'(BEATS) : held_now;
  assign held_d = writeback_sent ? held_now - held_of_sent : held_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  assign wb_eligible = buffer_valid && buffer_count > held_q;

  // snoop data beats
  assign snoop_beat = '{
          slice: core_wdata_i.tag.slice,
          wdata: '{
              core: CORE,
              kind: WDATA_SNOOP,
              tracker: core_wdata_i.tag.tracker,
              beat: core_wdata_i.beat,
              data: core_wdata_i.data
          }
      };

  sol_fifo #(
      .T    (ingress_wdata_t),
      .DEPTH(SNOOP_BUFFER_DEPTH)
  ) u_snoop_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (snoop_beat_accept),
      .in_ready_o (snoop_ready),
      .in_data_i  (snoop_beat),
      .out_valid_o(snoop_valid),
      .out_ready_i(snoop_taken),
      .out_data_o (snoop_head),
      .count_o    (snoop_count)
  );

  // a snoop beat never passes its own response
  assign snoop_tag = '{slice: snoop_head.slice, tracker: snoop_head.wdata.tracker};
  assign snoop_eligible = snoop_valid && !(snprsp_valid_q && snprsp_q.tag == snoop_tag);

  // alternate between snoop data and writeback data when both wait
  assign pick_writeback = wb_eligible && (!snoop_eligible || prefer_writeback_q);
  assign wdata_valid_o = wb_eligible || snoop_eligible;
  assign wdata_o = pick_writeback ? buffer_head : snoop_head;
  assign buffer_taken = wdata_taken_i && pick_writeback;
  assign snoop_taken = wdata_taken_i && !pick_writeback;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_writeback_q <= 1'b0;
    end else if (wdata_taken_i) begin
      prefer_writeback_q <= !pick_writeback;
    end
  end

  // nothing left for any slice
  assign idle_o = !(|read_valid) && !evict_valid && !record_valid && !buffer_valid &&
      !snoop_valid && !snprsp_valid_q;

  // snoop response register
  assign core_snprsp_ready_o = init_done_i && (!snprsp_valid_q || snprsp_taken_i);
  assign snprsp_accept = core_snprsp_valid_i && core_snprsp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snprsp_valid_q <= 1'b0;
    end else if (snprsp_accept) begin
      snprsp_valid_q <= 1'b1;
    end else if (snprsp_taken_i) begin
      snprsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snprsp_accept) begin
      snprsp_q <= core_snprsp_i;
    end
  end

  assign snprsp_valid_o = snprsp_valid_q;
  assign snprsp_slice_o = snprsp_q.tag.slice;
  assign snprsp_o = '{
          core: CORE,
          tracker: snprsp_q.tag.tracker,
          held: snprsp_q.held,
          dirty: snprsp_q.dirty
      };

  // output queues
  sol_ingress_outq #(
      .T    (ingress_rdata_t),
      .DEPTH(RDATA_QUEUE_DEPTH),
      .SIZE (BEATS)
  ) u_rdata_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .room_o     (rdata_room_o),
      .reserve_i  (rdata_reserve_i),
      .cancel_i   (rdata_cancel_i),
      .push_i     (rdata_push_valid_i),
      .push_data_i(rdata_push_i),
      .out_valid_o(core_rdata_valid_o),
      .out_ready_i(core_rdata_ready_i),
      .out_data_o (rdata_head)
  );

  assign core_rdata_o = rdata_head.msg.beat;

  sol_ingress_outq #(
      .T    (ingress_rsp_t),
      .DEPTH(RSP_QUEUE_DEPTH),
      .SIZE (1)
  ) u_rsp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .room_o     (rsp_room_o),
      .reserve_i  (rsp_reserve_i),
      .cancel_i   (rsp_cancel_i),
      .push_i     (rsp_push_valid_i),
      .push_data_i(rsp_push_i),
      .out_valid_o(core_rsp_valid_o),
      .out_ready_i(core_rsp_ready_i),
      .out_data_o (rsp_head)
  );

  assign core_rsp_o = rsp_head.msg.rsp;

  sol_ingress_outq #(
      .T    (core_snp_t),
      .DEPTH(SNP_QUEUE_DEPTH),
      .SIZE (1)
  ) u_snp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .room_o     (snp_room_o),
      .reserve_i  (snp_reserve_i),
      .cancel_i   (snp_cancel_i),
      .push_i     (snp_push_valid_i),
      .push_data_i(snp_push_i),
      .out_valid_o(core_snp_valid_o),
      .out_ready_i(core_snp_ready_i),
      .out_data_o (core_snp_o)
  );

  // open requests per slice
  // A request stays open until the core takes its response, so a core that stops taking
  // responses holds at most PORT_OPEN_LIMIT trackers or acknowledgement credits of a slice.
  assign rdata_done = core_rdata_valid_o && core_rdata_ready_i && rdata_head.last;
  assign rsp_done = core_rsp_valid_o && core_rsp_ready_i;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      open_d[s] = open_q[s] + OPEN_COUNT_W'(req_accept && req_slice == slice_id_t'(s)) -
          OPEN_COUNT_W'(rdata_done && rdata_head.slice == slice_id_t'(s)) -
          OPEN_COUNT_W'(rsp_done && rsp_head.slice == slice_id_t'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      open_full_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        open_q[s]      <= open_d[s];
        open_full_q[s] <= open_d[s] >= OPEN_COUNT_W'(PORT_OPEN_LIMIT);
      end
    end
  end

  // delivery reports
  assign rdata_delivery_d = '{
          valid: rdata_done,
          slice: rdata_head.slice,
          tracker: rdata_head.msg.tracker
      };
  assign rsp_delivery_d = '{
          valid: rsp_done,
          slice: rsp_head.slice,
          tracker: rsp_head.msg.tracker
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_delivery_o <= '0;
      rsp_delivery_o   <= '0;
    end else begin
      rdata_delivery_o <= rdata_delivery_d;
      rsp_delivery_o   <= rsp_delivery_d;
    end
  end

  // core handshakes
  `SOL_ASSERT_KNOWN(req_valid_known, core_req_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(wdata_valid_known, core_wdata_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(snprsp_valid_known, core_snprsp_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(req_payload_known, core_req_valid_i ? core_req_i : '0, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(snprsp_payload_known, core_snprsp_valid_i ? core_snprsp_i : '0, clk_i, rst_ni)
  `SOL_ASSERT(req_valid_held, core_req_valid_i && !core_req_ready_o |=> core_req_valid_i, clk_i,
              rst_ni)
  `SOL_ASSERT(req_payload_held, core_req_valid_i && !core_req_ready_o |=> $stable(core_req_i),
              clk_i, rst_ni)
  `SOL_ASSERT(wdata_valid_held, core_wdata_valid_i && !core_wdata_ready_o |=> core_wdata_valid_i,
              clk_i, rst_ni)
  `SOL_ASSERT(wdata_payload_held, core_wdata_valid_i && !core_wdata_ready_o |=> $stable
                                  (core_wdata_i), clk_i, rst_ni)
  `SOL_ASSERT(snprsp_valid_held,
              core_snprsp_valid_i && !core_snprsp_ready_o |=> core_snprsp_valid_i, clk_i, rst_ni)
  `SOL_ASSERT(snprsp_payload_held, core_snprsp_valid_i && !core_snprsp_ready_o |=> $stable
                                   (core_snprsp_i), clk_i, rst_ni)
  `SOL_ASSERT(no_request_in_hold, hold_i |-> !core_req_ready_o, clk_i, rst_ni)
  `SOL_ASSERT(nothing_accepted_before_init,
              !init_done_i |-> !core_req_ready_o && !core_wdata_ready_o && !core_snprsp_ready_o,
              clk_i, rst_ni)

  // request queues and writeback rule
  `SOL_ASSERT(unsent_within_limit, unsent_q <= UNSENT_COUNT_W'(WB_UNSENT_LIMIT), clk_i, rst_ni)
  `SOL_ASSERT(unsent_writebacks_queued, EVICT_COUNT_W'(unsent_q) <= evict_count, clk_i, rst_ni)
  `SOL_ASSERT(one_eviction_head, $onehot0(evict_ready), clk_i, rst_ni)
  `SOL_ASSERT(read_only_in_share, (req_taken_i & ~pick_eviction & ~read_open_i) == '0, clk_i,
              rst_ni)
  `SOL_ASSERT(eviction_needs_credit, (req_taken_i & pick_eviction & ~credit_open_i) == '0, clk_i,
              rst_ni)
  `SOL_ASSERT(eviction_queue_consistent, evict_valid == (evict_count != '0) || REQ_QUEUE_BYPASS,
              clk_i, rst_ni)
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_queue_check
    `SOL_ASSERT(read_queue_consistent, read_valid[s] == (queue_count[s] != '0) || REQ_QUEUE_BYPASS,
                clk_i, rst_ni)
  end
  `SOL_ASSERT(one_writeback_sent, $onehot0(writeback_taken), clk_i, rst_ni)
  `SOL_ASSERT(sent_writeback_known, writeback_sent |-> unsent_q != '0, clk_i, rst_ni)
  `SOL_ASSERT(writeback_data_has_request,
              core_wdata_valid_i && !wdata_snoop && init_done_i |-> record_valid, clk_i, rst_ni)
  `SOL_ASSERT(writeback_beat_in_order, wb_beat_accept |-> core_wdata_i.beat == wb_beat_q, clk_i,
              rst_ni)
  `SOL_ASSERT(held_beats_in_buffer, held_q <= buffer_count, clk_i, rst_ni)
  `SOL_ASSERT(no_held_beats_when_all_sent, unsent_q == '0 |-> held_q == '0, clk_i, rst_ni)
  `SOL_ASSERT(held_beats_of_unsent, held_q <= BUFFER_COUNT_W'(BEATS) * BUFFER_COUNT_W'(unsent_q),
              clk_i, rst_ni)
  `SOL_ASSERT(held_beats_match_unsent,
              held_q == (beat_of_unsent ? BUFFER_COUNT_W'(BEATS) * BUFFER_COUNT_W'(unsent_q -
              UNSENT_COUNT_W'(record_count)) + BUFFER_COUNT_W'(wb_beat_q) : '0), clk_i, rst_ni)
  `SOL_ASSERT(writeback_data_has_a_place,
              core_wdata_valid_i && !wdata_snoop && record_valid && !buffer_ready |->
              buffer_count > held_q, clk_i, rst_ni)
  `SOL_ASSERT(snoop_buffer_consistent, snoop_valid == (snoop_count != '0), clk_i, rst_ni)
  `SOL_ASSERT(wdata_taken_when_offered, wdata_taken_i |-> wdata_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(snprsp_taken_when_offered, snprsp_taken_i |-> snprsp_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(req_taken_when_offered, (req_taken_i & ~req_valid_o) == '0, clk_i, rst_ni)

  // open request counts
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_open_check
    `SOL_ASSERT(open_within_limit, open_q[s] <= OPEN_COUNT_W'(PORT_OPEN_LIMIT), clk_i, rst_ni)
    `SOL_ASSERT(open_full_matches, open_full_q[s] == (open_q[s] >= OPEN_COUNT_W'(PORT_OPEN_LIMIT)),
                clk_i, rst_ni)
    `SOL_ASSERT(no_accept_when_full, req_accept && req_slice == slice_id_t'(s) |-> !open_full_q[s],
                clk_i, rst_ni)
    `SOL_ASSERT(response_was_open,
                (rdata_done && rdata_head.slice == slice_id_t'(s)) ||
                (rsp_done && rsp_head.slice == slice_id_t'(s)) |-> open_q[s] != '0, clk_i, rst_ni)
    `SOL_ASSERT(two_responses_were_open,
                rdata_done && rsp_done && rdata_head.slice == slice_id_t'(s) &&
                rsp_head.slice == slice_id_t'(s) |-> open_q[s] >= OPEN_COUNT_W'(2), clk_i, rst_ni)
  end

  // return channels
  `SOL_ASSERT(rdata_push_after_init, rdata_push_valid_i |-> init_done_i, clk_i, rst_ni)
  `SOL_ASSERT(rdata_beat_matches,
              rdata_push_valid_i |-> rdata_push_i.last == rdata_push_i.msg.beat.beat, clk_i, rst_ni)
  `SOL_ASSERT(
      rdata_beats_back_to_back,
      core_rdata_valid_o && core_rdata_ready_i && !rdata_head.last |=> core_rdata_valid_o && rdata_head.last,
      clk_i, rst_ni)
  `SOL_ASSERT(
      rdata_second_beat_same_txn,
      core_rdata_valid_o && core_rdata_ready_i && !rdata_head.last |=> core_rdata_o.txn == $past
      (core_rdata_o.txn), clk_i, rst_ni)

endmodule

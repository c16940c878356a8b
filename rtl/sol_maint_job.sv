`include "sol_assert.svh"

module sol_maint_job
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slice_id_t slice_i,

    // job at the full quiesce point
    input  logic         start_i,
    input  walk_job_e    job_i,
    input  maint_op_e    op_i,
    input  slice_count_e slices_i,
    input  logic         strict_i,
    input  logic         run_i,
    output logic         busy_o,
    output logic         err_o,

    // scan reads
    output logic    walk_valid_o,
    output tp_op_t  walk_o,
    input  logic    walk_grant_i,
    input  logic    walk_res_valid_i,
    // the scan reads the status, the found index, the line and its two flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  tp_res_t walk_res_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // internal requests, several in flight
    output logic         req_valid_o,
    output maint_req_t   req_o,
    input  logic         req_ready_i,
    input  maint_count_t done_i,
    input  logic         err_i
);

  localparam int unsigned CURSORS = 4;
  localparam int unsigned CURSOR_W = $clog2(CURSORS);
  localparam int unsigned PENDING_W = $clog2(CURSORS + 1);

  // A cursor offers a read only while the queued lines and the reads on their way stay below
  // QUEUE_DEPTH, so every result finds room. With twice as many places as cursors the queue
  // stops the scan only while every general tracker holds a request of the job.
  localparam int unsigned QUEUE_DEPTH = 2 * CURSORS;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FLIGHT_MAX = GENERAL_TRACKERS;

  typedef logic [CURSOR_W-1:0] cursor_t;

  // job
  logic                           busy_q;
  logic                           busy_d;
  walk_job_e                      kind_q;
  maint_op_e                      op_q;
  slice_count_e                   slices_q;
  logic                           strict_q;
  logic                           err_q;
  logic                           err_d;
  logic                           dir_pass_q;
  logic                           dir_pass_d;
  set_t                           next_row_q;
  set_t                           next_row_d;
  logic                           rows_left_q;
  logic                           rows_left_d;

  // cursors
  logic         [    CURSORS-1:0] active_q;
  logic         [    CURSORS-1:0] active_d;
  logic         [    CURSORS-1:0] reading_q;
  logic         [    CURSORS-1:0] reading_d;
  set_t         [    CURSORS-1:0] row_q;
  set_t         [    CURSORS-1:0] row_d;
  way_t         [    CURSORS-1:0] index_q;
  way_t         [    CURSORS-1:0] index_d;
  logic         [    CURSORS-1:0] ready;
  logic                           offer_q;
  logic                           offer_d;
  cursor_t                        offer_cursor_q;
  cursor_t                        offer_cursor_d;

  // cursors of the reads on their way, in grant order
  cursor_t      [    CURSORS-1:0] order_q;
  cursor_t                        order_head_q;
  cursor_t                        order_tail_q;
  logic         [  PENDING_W-1:0] pending_q;
  cursor_t                        res_cursor;

  // lines waiting for a tracker
  line_t        [QUEUE_DEPTH-1:0] queue_q;
  logic         [    QUEUE_W-1:0] queue_head_q;
  logic         [    QUEUE_W-1:0] queue_tail_q;
  logic         [     FILL_W-1:0] queue_fill_q;
  logic                           push;
  logic                           pop;
  maint_count_t                   flight_q;

  way_t                           found_index;
  logic                           row_end;
  logic                           last_row;
  logic                           acts;
  logic                           room;
  logic                           pass_over;
  logic                           row_taken;

  assign res_cursor = order_q[order_head_q];
  assign found_index = dir_pass_q ? walk_res_i.dir_way : walk_res_i.way;
  assign row_end = !walk_res_i.llc_hit || found_index == '1;
  assign last_row    = dir_pass_q ? next_row_q == set_t'(DIR_SETS - 1) : next_row_q == set_t'(LLC_SETS - 1);

  always_comb begin
    unique case (kind_q)
      JOB_FLUSH: acts = slice_hash(walk_res_i.vic_line, slices_q) != slice_i;
      JOB_ABSENT: acts = walk_res_i.absent;
      default: acts = 1'b1;
    endcase
    acts &= walk_res_i.llc_hit;
  end

  assign push = walk_res_valid_i && walk_res_i.status != RES_REPLAY && acts;
  assign pop  = req_valid_o && req_ready_i;
  assign room = 32'(queue_fill_q) + 32'(pending_q) + 32'(offer_q) < QUEUE_DEPTH;

  always_comb begin
    for (int c = 0; c < CURSORS; c++) begin
      ready[c] = active_q[c] && !reading_q[c] && !(offer_q && offer_cursor_q == cursor_t'(c));
    end
  end

  // The directory pass ends only after its last request has completed, so the tag pass sees
  // every line it served in its final state.
  assign pass_over = !rows_left_q && active_q == '0 && queue_fill_q == '0 && flight_q == '0;

  // cursors and passes
  always_comb begin
    busy_d         = busy_q;
    err_d          = err_q;
    dir_pass_d     = dir_pass_q;
    next_row_d     = next_row_q;
    rows_left_d    = rows_left_q;
    active_d       = active_q;
    reading_d      = reading_q;
    row_d          = row_q;
    index_d        = index_q;
    offer_d        = offer_q;
    offer_cursor_d = offer_cursor_q;
    row_taken      = 1'b0;

    // grant
    if (walk_grant_i) begin
      reading_d[offer_cursor_q] = 1'b1;
      offer_d = 1'b0;
    end

    // a result moves its cursor on, to the next row at the end of a row
    if (walk_res_valid_i) begin
      reading_d[res_cursor] = 1'b0;
      if (walk_res_i.status != RES_REPLAY) begin
        err_d = err_d || (strict_q && walk_res_i.poison_err);
        if (!row_end) begin
          index_d[res_cursor] = found_index + 1'b1;
        end else if (rows_left_q) begin
          row_d[res_cursor]   = next_row_q;
          index_d[res_cursor] = '0;
          next_row_d          = next_row_q + 1'b1;
          rows_left_d         = !last_row;
          row_taken           = 1'b1;
        end else begin
          active_d[res_cursor] = 1'b0;
        end
      end
    end

    // an idle cursor takes a row at the start of a pass
    if (run_i && rows_left_q && !row_taken) begin
      for (int c = CURSORS - 1; c >= 0; c--) begin
        if (!active_q[c] && !row_taken) begin
          active_d[c] = 1'b1;
          row_d[c]    = next_row_q;
          index_d[c]  = '0;
          next_row_d  = next_row_q + 1'b1;
          rows_left_d = !last_row;
          row_taken   = 1'b1;
        end
      end
    end

    // The offer is held until its grant and dropped for a cycle after it, as the tag pipeline
    // expects of the walker.
    if (!offer_q && room) begin
      for (int c = CURSORS - 1; c >= 0; c--) begin
        if (ready[c]) begin
          offer_d        = 1'b1;
          offer_cursor_d = cursor_t'(c);
        end
      end
    end

    err_d = err_d || (done_i != '0 && err_i);

    if (busy_q && pass_over) begin
      if (dir_pass_q && kind_q != JOB_ABSENT) begin
        dir_pass_d  = 1'b0;
        next_row_d  = '0;
        rows_left_d = 1'b1;
      end else begin
        busy_d = 1'b0;
      end
    end

    if (start_i) begin
      busy_d      = 1'b1;
      err_d       = 1'b0;
      dir_pass_d  = 1'b1;
      next_row_d  = '0;
      rows_left_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q         <= 1'b0;
      kind_q         <= JOB_NONE;
      op_q           <= MAINT_NONE;
      slices_q       <= SLICES_8;
      strict_q       <= 1'b0;
      err_q          <= 1'b0;
      dir_pass_q     <= 1'b0;
      next_row_q     <= '0;
      rows_left_q    <= 1'b0;
      active_q       <= '0;
      reading_q      <= '0;
      row_q          <= '0;
      index_q        <= '0;
      offer_q        <= 1'b0;
      offer_cursor_q <= '0;
    end else begin
      busy_q         <= busy_d;
      err_q          <= err_d;
      dir_pass_q     <= dir_pass_d;
      next_row_q     <= next_row_d;
      rows_left_q    <= rows_left_d;
      active_q       <= active_d;
      reading_q      <= reading_d;
      row_q          <= row_d;
      index_q        <= index_d;
      offer_q        <= offer_d;
      offer_cursor_q <= offer_cursor_d;
      if (start_i) begin
        kind_q   <= job_i;
        op_q     <= job_i == JOB_CACHE ? op_i : MAINT_CLEAN_INVALIDATE;
        slices_q <= slices_i;
        strict_q <= strict_i;
      end
    end
  end

  // grant order of the reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q      <= '0;
      order_head_q <= '0;
      order_tail_q <= '0;
      pending_q    <= '0;
    end else begin
      if (walk_grant_i) begin
        order_q[order_tail_q] <= offer_cursor_q;
        order_tail_q          <= order_tail_q + 1'b1;
      end
      if (walk_res_valid_i) begin
        order_head_q <= order_head_q + 1'b1;
      end
      pending_q <= pending_q + PENDING_W'(walk_grant_i) - PENDING_W'(walk_res_valid_i);
    end
  end

  // request queue and the count in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_fill_q <= '0;
      flight_q     <= '0;
    end else begin
      if (push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_fill_q <= queue_fill_q + FILL_W'(push) - FILL_W'(pop);
      flight_q     <= flight_q + maint_count_t'(pop) - done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[queue_tail_q] <= walk_res_i.vic_line;
    end
  end

  // scan read of the offered cursor
  always_comb begin
    walk_o         = '0;
    walk_o.op      = TP_WALK;
    walk_o.src     = SRC_TRACKER;
    walk_o.walk    = dir_pass_q ? WALK_DIR : WALK_TAGS;
    walk_o.set     = row_q[offer_cursor_q];
    walk_o.way     = index_q[offer_cursor_q];
    walk_o.dir_way = index_q[offer_cursor_q];
    walk_o.maint   = op_q;
    walk_o.line    = dir_pass_q ? line_t'(row_q[offer_cursor_q][DIR_SET_BITS-1:0]) : '0;
  end

  assign walk_valid_o   = offer_q;

  assign req_valid_o    = queue_fill_q != '0 && flight_q < maint_count_t'(FLIGHT_MAX);
  assign req_o.op       = op_q;
  assign req_o.evacuate = 1'b0;
  assign req_o.line     = queue_q[queue_head_q];

  assign busy_o         = busy_q;
  assign err_o          = err_q;

  `SOL_ASSERT(start_when_free, start_i |-> !busy_q, clk_i, rst_ni)
  `SOL_ASSERT(
      start_when_empty,
      start_i |-> active_q == '0 && pending_q == '0 && !offer_q && queue_fill_q == '0 && flight_q == '0,
      clk_i, rst_ni)
  `SOL_ASSERT(grant_when_offered, walk_grant_i |-> offer_q, clk_i, rst_ni)
  `SOL_ASSERT(result_when_pending, walk_res_valid_i |-> pending_q != '0 && reading_q[res_cursor],
              clk_i, rst_ni)
  `SOL_ASSERT(reads_bounded, 32'(pending_q) <= CURSORS, clk_i, rst_ni)
  `SOL_ASSERT(queue_has_room, push |-> 32'(queue_fill_q) < QUEUE_DEPTH || pop, clk_i, rst_ni)
  `SOL_ASSERT(queue_bounded, 32'(queue_fill_q) <= QUEUE_DEPTH, clk_i, rst_ni)
  `SOL_ASSERT(flight_bounded, 32'(flight_q) <= FLIGHT_MAX, clk_i, rst_ni)
  `SOL_ASSERT(done_in_flight, done_i <= flight_q, clk_i, rst_ni)
  `SOL_ASSERT(scan_only_in_job, offer_q || pending_q != '0 || active_q != '0 |-> busy_q, clk_i,
              rst_ni)
  `SOL_ASSERT(reading_cursor_active, (reading_q & ~active_q) == '0, clk_i, rst_ni)
  `SOL_ASSERT(
      reads_in_order,
      walk_res_valid_i && walk_res_i.status != RES_REPLAY && walk_res_i.llc_hit |-> found_index >= index_q[res_cursor],
      clk_i, rst_ni)
  `SOL_ASSERT(request_held, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o), clk_i,
              rst_ni)
  `SOL_ASSERT(offer_held, walk_valid_o && !walk_grant_i |=> walk_valid_o && $stable(walk_o), clk_i,
              rst_ni)
  `SOL_ASSERT(offer_dropped_after_grant, walk_grant_i |=> !walk_valid_o, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(busy_known, busy_q, clk_i, rst_ni)

  for (genvar c = 0; c < CURSORS; c++) begin : gen_cursor_check
    for (genvar other = c + 1; other < CURSORS; other++) begin : gen_pair
      `SOL_ASSERT(cursors_on_own_rows, active_q[c] && active_q[other] |-> row_q[c] != row_q[other],
                  clk_i, rst_ni)
    end
  end

endmodule

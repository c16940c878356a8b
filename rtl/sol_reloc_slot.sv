`include "sol_assert.svh"

module sol_reloc_slot
  import sol_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [RELOC_LIMIT_W-1:0] reloc_limit_i,

    // hand-over, filtered for this slot, whose slot field only assertions read
    input  logic        take_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  reloc_take_t take_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        free_o,

    // bitmap search
    output logic search_valid_o,
    output set_t search_home_o,
    output set_t search_source_o,
    input  logic search_grant_i,
    input  logic search_done_i,
    input  logic search_found_i,
    input  set_t search_set_i,

    // move operations and their results, filtered for this slot
    output logic op_valid_o,
    output tp_op_t op_o,
    input logic op_grant_i,
    input logic res_valid_i,
    // a slot reads the status, way, cancel and writeback entry of a result, and the beat of a response
    /* verilator lint_off UNUSEDSIGNAL */
    input tp_res_t res_i,

    // array beats, filtered for this slot
    input logic         beat_valid_i,
    input data_rd_rsp_t beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // array writes
    output logic     wr_valid_o,
    output data_wr_t wr_o,
    input  logic     wr_done_i,

    // writeback entry beats and release
    output logic            wb_valid_o,
    output logic            wb_release_o,
    output mem_wbdata_t     wbdata_o,
    output mem_wb_release_t wb_rel_o,
    input  logic            wb_grant_i,

    output loc_rec_t    loc_o,
    output mem_line_t   line_o,
    output logic        hold_o,
    output reloc_skip_t skip_o
);

  // A relocation holds the slice after this many failures past its search limit, one for
  // each tracker and each of the two slots. The count is sized for the largest limit.
  localparam int unsigned HOLD_MARGIN = TRACKERS + 2;
  localparam int unsigned FAIL_MAX = (1 << RELOC_LIMIT_W) - 1 + HOLD_MARGIN;
  localparam int unsigned FAIL_W = $clog2(FAIL_MAX + 1);

  typedef enum logic [3:0] {
    SLOT_FREE         = 4'd0,
    SLOT_BEATS        = 4'd1,
    SLOT_SEARCH       = 4'd2,
    SLOT_SEARCH_WAIT  = 4'd3,
    SLOT_PLACE        = 4'd4,
    SLOT_PLACE_WAIT   = 4'd5,
    SLOT_WRITE        = 4'd6,
    SLOT_POINTER      = 4'd7,
    SLOT_POINTER_WAIT = 4'd8,
    SLOT_WB_DATA      = 4'd9,
    SLOT_WB_RELEASE   = 4'd10,
    SLOT_CLEAR        = 4'd11,
    SLOT_CLEAR_WAIT   = 4'd12
  } slot_state_e;

  slot_state_e                     state_q;
  slot_state_e                     state_d;
  logic                            free_q;
  move_kind_e                      kind_q;
  line_t                           line_q;
  part_t                           part_q;
  logic                            dirty_q;
  logic                            drop_q;
  dir_way_t                        dir_way_q;
  set_t                            source_q;
  set_t                            target_set_q;
  way_t                            target_way_q;
  wb_id_t                          wb_entry_q;
  logic        [RELOC_LIMIT_W-1:0] limit_q;
  logic        [       FAIL_W-1:0] failures_q;
  logic                            hold_q;
  logic                            skip_valid_q;
  way_vec_t                        skip_ways_q;
  logic                            beat_q;
  logic        [        BEATS-1:0] have_q;
  beat_data_t  [        BEATS-1:0] data_q;
  poison_t     [        BEATS-1:0] poison_q;

  logic        [        BEATS-1:0] have_now;
  logic                            place_failed;
  logic                            place_done;
  logic                            place_placed;
  logic                            place_retry;
  logic        [       FAIL_W-1:0] hold_after;

  assign have_now = have_q | (beat_valid_i ? BEATS'(1) << beat_i.beat : '0);

  assign place_done = res_valid_i && res_i.status == RES_DONE;
  assign place_failed = res_valid_i && res_i.status != RES_DONE;
  assign place_placed = state_q == SLOT_PLACE_WAIT && place_done && res_i.way_valid;

  // a holding slot retries the set of a cancelled placement without the cancelled way
  assign place_retry = hold_q && res_i.cancel;

  // last failure before the hold
  assign hold_after = FAIL_W'(limit_q) + FAIL_W'(HOLD_MARGIN - 1);

  // next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SLOT_FREE: begin
        if (take_valid_i) begin
          state_d = SLOT_BEATS;
        end
      end
      SLOT_BEATS: begin
        if (&have_now) begin
          state_d = kind_q == MOVE_RETURN ? SLOT_PLACE : SLOT_SEARCH;
        end
      end
      SLOT_SEARCH: begin
        if (search_grant_i) begin
          state_d = SLOT_SEARCH_WAIT;
        end
      end
      SLOT_SEARCH_WAIT: begin
        if (search_done_i) begin
          state_d = search_found_i ? SLOT_PLACE : SLOT_SEARCH;
        end
      end
      SLOT_PLACE: begin
        if (op_grant_i) begin
          state_d = SLOT_PLACE_WAIT;
        end
      end
      SLOT_PLACE_WAIT: begin
        if (kind_q == MOVE_RELOCATE) begin
          if (place_done) begin
            state_d = SLOT_WRITE;
          end else if (place_failed) begin
            state_d = place_retry ? SLOT_PLACE : SLOT_SEARCH;
          end
        end else if (place_done) begin
          if (res_i.way_valid) begin
            state_d = SLOT_WRITE;
          end else begin
            state_d = dirty_q ? SLOT_WB_DATA : SLOT_FREE;
          end
        end else if (place_failed) begin
          state_d = SLOT_PLACE;
        end
      end
      SLOT_WRITE: begin
        if (wr_done_i && beat_q) begin
          state_d = kind_q == MOVE_RETURN ? SLOT_FREE : SLOT_POINTER;
        end
      end
      SLOT_POINTER: begin
        if (op_grant_i) begin
          state_d = SLOT_POINTER_WAIT;
        end
      end
      SLOT_POINTER_WAIT: begin
        if (res_valid_i) begin
          if (res_i.status != RES_DONE) begin
            state_d = SLOT_POINTER;
          end else begin
            state_d = res_i.stale ? SLOT_CLEAR : SLOT_FREE;
          end
        end
      end

      // the entry was lost, so the placed way is cleared and a dirty line goes to memory
      SLOT_CLEAR: begin
        if (op_grant_i) begin
          state_d = SLOT_CLEAR_WAIT;
        end
      end
      SLOT_CLEAR_WAIT: begin
        if (place_done) begin
          state_d = dirty_q ? SLOT_WB_DATA : SLOT_FREE;
        end else if (place_failed) begin
          state_d = SLOT_CLEAR;
        end
      end
      SLOT_WB_DATA: begin
        if (wb_grant_i && beat_q) begin
          state_d = SLOT_WB_RELEASE;
        end
      end
      SLOT_WB_RELEASE: begin
        if (wb_grant_i) begin
          state_d = SLOT_FREE;
        end
      end
      default: state_d = SLOT_FREE;
    endcase
  end

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SLOT_FREE;
      free_q       <= 1'b1;
      kind_q       <= MOVE_RELOCATE;
      line_q       <= '0;
      part_q       <= '0;
      dirty_q      <= 1'b0;
      drop_q       <= 1'b0;
      limit_q      <= '0;
      dir_way_q    <= '0;
      source_q     <= '0;
      target_set_q <= '0;
      target_way_q <= '0;
      wb_entry_q   <= '0;
      failures_q   <= '0;
      hold_q       <= 1'b0;
      skip_valid_q <= 1'b0;
      skip_ways_q  <= '0;
      beat_q       <= 1'b0;
      have_q       <= '0;
    end else begin
      state_q <= state_d;
      free_q  <= state_d == SLOT_FREE;

      // hand-over
      if (state_q == SLOT_FREE && take_valid_i) begin
        kind_q       <= take_i.kind;
        line_q       <= take_i.line;
        part_q       <= take_i.part;
        dirty_q      <= take_i.dirty;
        drop_q       <= take_i.drop;
        limit_q      <= reloc_limit_i == '0 ? RELOC_LIMIT_W'(1) : reloc_limit_i;
        dir_way_q    <= take_i.dir_way;
        source_q     <= take_i.source;
        target_set_q <= line_set(take_i.line);
        target_way_q <= '0;
        failures_q   <= '0;
        beat_q       <= 1'b0;
        have_q       <= '0;
      end

      if (state_q == SLOT_BEATS) begin
        have_q <= have_now;
      end

      if (state_q == SLOT_SEARCH_WAIT && search_done_i && search_found_i) begin
        target_set_q <= search_set_i;
      end

      // placement result
      if (state_q == SLOT_PLACE_WAIT) begin
        if (place_done && res_i.way_valid) begin
          target_way_q <= res_i.way;
          beat_q       <= 1'b0;
        end
        if (place_done && !res_i.way_valid) begin
          wb_entry_q <= res_i.vic_wb;
          beat_q     <= 1'b0;
        end
        if (place_failed && kind_q == MOVE_RELOCATE && !hold_q) begin
          failures_q <= failures_q + 1'b1;
          if (failures_q == hold_after) begin
            hold_q <= 1'b1;
          end
        end
        if (place_failed && place_retry) begin
          skip_valid_q <= 1'b1;
          skip_ways_q  <= skip_ways_q | way_vec_t'(1) << res_i.way;
        end else if (place_failed) begin
          skip_valid_q <= 1'b0;
          skip_ways_q  <= '0;
        end
        if (place_failed && kind_q == MOVE_RETURN) begin
          drop_q <= 1'b1;
        end
      end
      // hold and skipped ways end with the placement
      if (place_placed || state_d == SLOT_FREE) begin
        hold_q       <= 1'b0;
        skip_valid_q <= 1'b0;
        skip_ways_q  <= '0;
      end

      if (state_q == SLOT_CLEAR_WAIT && place_done) begin
        wb_entry_q <= res_i.vic_wb;
        beat_q     <= 1'b0;
      end

      // beats out, one at a time
      if (state_q == SLOT_WRITE && wr_done_i) begin
        beat_q <= !beat_q;
      end
      if (state_q == SLOT_WB_DATA && wb_grant_i) begin
        beat_q <= !beat_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SLOT_BEATS && beat_valid_i) begin
      data_q[beat_i.beat]   <= beat_i.data;
      poison_q[beat_i.beat] <= beat_i.poison;
    end
  end

  assign free_o = free_q;

  // bitmap search
  assign search_valid_o = state_q == SLOT_SEARCH;
  assign search_home_o = line_set(line_q);
  assign search_source_o = source_q;

  // operations
  assign op_valid_o = state_q inside {SLOT_PLACE, SLOT_POINTER, SLOT_CLEAR};

  always_comb begin
    op_o         = '0;
    op_o.op      = state_q == SLOT_POINTER ? TP_MOVE_POINTER : TP_MOVE_PLACE;
    op_o.src     = SRC_SLOT;
    op_o.line    = line_q;
    op_o.part    = part_q;
    op_o.tracker = trk_id_t'(INDEX);
    op_o.dirty   = dirty_q;
    op_o.set     = target_set_q;
    op_o.dir_way = dir_way_q;
    if (state_q == SLOT_POINTER) begin
      op_o.way       = target_way_q;
      op_o.way_valid = 1'b1;
    end else if (state_q == SLOT_CLEAR) begin
      op_o.way       = target_way_q;
      op_o.way_valid = 1'b1;
      op_o.place     = PLACE_DROP;
    end else if (kind_q == MOVE_RETURN) begin
      op_o.place = drop_q ? PLACE_DROP : PLACE_HOME;
    end else if (failures_q >= FAIL_W'(limit_q)) begin
      op_o.place = PLACE_ANY;
    end
  end

  // data writes to the placed way
  assign wr_valid_o = state_q == SLOT_WRITE;
  assign wr_o.set = target_set_q;
  assign wr_o.way = target_way_q;
  assign wr_o.beat = beat_q;
  assign wr_o.data = data_q[beat_q];
  assign wr_o.poison = poison_q[beat_q];

  // writeback entry of a return to memory
  assign wb_valid_o = state_q == SLOT_WB_DATA || state_q == SLOT_WB_RELEASE;
  assign wb_release_o = state_q == SLOT_WB_RELEASE;
  assign wbdata_o.entry = wb_entry_q;
  assign wbdata_o.beat = beat_q;
  assign wbdata_o.data = data_q[beat_q];
  assign wbdata_o.poison = poison_q[beat_q];
  assign wb_rel_o.entry = wb_entry_q;
  assign wb_rel_o.drop = 1'b0;

  // locks and line
  always_comb begin
    loc_o = '0;
    if (state_q == SLOT_WRITE) begin
      loc_o.llc_valid = 1'b1;
      loc_o.set       = target_set_q;
      loc_o.way       = target_way_q;
    end
    if (!free_q && kind_q == MOVE_RELOCATE) begin
      loc_o.dir_valid = 1'b1;
      loc_o.dir_set   = line_dir_set(line_q);
      loc_o.dir_way   = dir_way_q;
    end
  end

  assign line_o.valid = !free_q;
  assign line_o.line = free_q ? '0 : line_q;

  // hold and skipped ways
  assign hold_o = hold_q;
  assign skip_o.valid = skip_valid_q;
  assign skip_o.set = skip_valid_q ? target_set_q : '0;
  assign skip_o.ways = skip_ways_q;

  `SOL_ASSERT_KNOWN(take_valid_known, take_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(res_valid_known, res_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(beat_valid_known, beat_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(op_grant_known, op_grant_i, clk_i, rst_ni)
  `SOL_ASSERT(free_matches_state, free_q == (state_q == SLOT_FREE), clk_i, rst_ni)
  `SOL_ASSERT(take_into_free, take_valid_i |-> free_q, clk_i, rst_ni)
  `SOL_ASSERT(take_for_this, take_valid_i |-> take_i.slot == slot_id_t'(INDEX), clk_i, rst_ni)
  `SOL_ASSERT(grant_when_valid, op_grant_i |-> op_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(op_held, op_valid_o && !op_grant_i |=> op_valid_o && $stable(op_o), clk_i, rst_ni)
  `SOL_ASSERT(result_when_outstanding,
              res_valid_i |-> state_q inside {SLOT_PLACE_WAIT, SLOT_POINTER_WAIT, SLOT_CLEAR_WAIT},
              clk_i, rst_ni)
  `SOL_ASSERT(result_for_this,
              res_valid_i |-> res_i.src == SRC_SLOT && res_i.tracker == trk_id_t'(INDEX), clk_i,
              rst_ni)
  `SOL_ASSERT(no_dir_victim, res_valid_i |-> res_i.status != RES_DIR_VICTIM, clk_i, rst_ni)
  `SOL_ASSERT(
      relocation_placed_with_way,
      state_q == SLOT_PLACE_WAIT && kind_q == MOVE_RELOCATE && place_done |-> res_i.way_valid,
      clk_i, rst_ni)
  `SOL_ASSERT(clear_without_way, state_q == SLOT_CLEAR_WAIT && place_done |-> !res_i.way_valid,
              clk_i, rst_ni)
  `SOL_ASSERT(
      lost_only_on_relocation,
      state_q == SLOT_POINTER_WAIT && res_valid_i && res_i.stale |-> kind_q == MOVE_RELOCATE,
      clk_i, rst_ni)
  `SOL_ASSERT(drop_without_way,
              state_q == SLOT_PLACE_WAIT && drop_q && place_done |-> !res_i.way_valid, clk_i,
              rst_ni)
  `SOL_ASSERT(beat_expected, beat_valid_i |-> state_q == SLOT_BEATS && !have_q[beat_i.beat], clk_i,
              rst_ni)
  `SOL_ASSERT(search_done_expected, search_done_i |-> state_q == SLOT_SEARCH_WAIT, clk_i, rst_ni)
  `SOL_ASSERT(search_not_home,
              search_done_i && search_found_i |-> search_set_i != line_set(line_q), clk_i, rst_ni)
  `SOL_ASSERT(search_not_source, search_done_i && search_found_i |-> search_set_i != source_q,
              clk_i, rst_ni)
  `SOL_ASSERT(write_held, wr_valid_o && !wr_done_i |=> wr_valid_o && $stable(wr_o), clk_i, rst_ni)
  `SOL_ASSERT(write_done_when_valid, wr_done_i |-> wr_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(wb_grant_when_valid, wb_grant_i |-> wb_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(hold_on_relocation, hold_q |-> !free_q && kind_q == MOVE_RELOCATE, clk_i, rst_ni)
  `SOL_ASSERT(failures_within_hold, failures_q <= hold_after + 1'b1, clk_i, rst_ni)
  `SOL_ASSERT(hold_past_limit, hold_q |-> failures_q > FAIL_W'(limit_q), clk_i, rst_ni)
  `SOL_ASSERT(skip_only_while_hold, skip_valid_q |-> hold_q, clk_i, rst_ni)
  `SOL_ASSERT(skip_ways_only_valid, !skip_valid_q |-> skip_ways_q == '0, clk_i, rst_ni)
  `SOL_ASSERT(skip_on_target, skip_o.valid && op_valid_o |-> op_o.set == skip_o.set, clk_i, rst_ni)
  `SOL_ASSERT(skip_set_kept, skip_valid_q |=> !skip_valid_q || $stable(target_set_q), clk_i, rst_ni)
  `SOL_ASSERT(skip_while_placing, skip_valid_q |-> state_q inside {SLOT_PLACE, SLOT_PLACE_WAIT},
              clk_i, rst_ni)
  `SOL_ASSERT(cancel_not_skipped,
              state_q == SLOT_PLACE_WAIT && place_failed && place_retry |-> !skip_ways_q[res_i.way],
              clk_i, rst_ni)
  `SOL_ASSERT(locks_only_while_busy, free_q |-> !loc_o.llc_valid && !loc_o.dir_valid, clk_i, rst_ni)

  if (INDEX == RELOC_SLOTS - 1) begin : gen_last_slot
    `SOL_ASSERT(relocation_not_last_slot, !(take_valid_i && take_i.kind == MOVE_RELOCATE), clk_i,
                rst_ni)
  end

  `SOL_COVER(placed_any, op_valid_o && op_o.place == PLACE_ANY, clk_i, rst_ni)
  `SOL_COVER(returned_to_memory, wb_grant_i && wb_release_o, clk_i, rst_ni)
  `SOL_COVER(held, !hold_q ##1 hold_q, clk_i, rst_ni)
  `SOL_COVER(retried_after_cancel, state_q == SLOT_PLACE && skip_valid_q && op_grant_i, clk_i,
             rst_ni)
  `SOL_COVER(placed_while_held, hold_q && place_placed, clk_i, rst_ni)
  `SOL_COVER(lost_entry, state_q == SLOT_CLEAR && op_grant_i, clk_i, rst_ni)

endmodule

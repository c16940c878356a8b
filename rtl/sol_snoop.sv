`include "sol_assert.svh"

module sol_snoop
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input slice_id_t slice_id_i,
    // only the snoop timeout is read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // requests from the trackers
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  snp_op_e   req_op_i,
    input  line_t     req_line_i,
    input  trk_id_t   req_tracker_i,
    input  core_vec_t req_targets_i,

    // answers from the cores
    input logic        snprsp_valid_i,
    input slc_snprsp_t snprsp_i,
    input logic        wdata_valid_i,
    // the beats are only counted here, their data goes to the tracker unit
    /* verilator lint_off UNUSEDSIGNAL */
    input slc_wdata_t  wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // completion
    output logic      done_valid_o,
    output trk_id_t   done_tracker_o,
    output core_vec_t done_held_o,
    output logic      done_dirty_o,
    output logic      idle_o,

    // snoops to the cores
    output core_vec_t  snp_offer_o,
    input  slc_grant_t snp_grant_i,
    output logic       snp_valid_o,
    output core_snp_t  snp_o,

    output err_rec_t err_o
);

  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);

  typedef logic [SNOOP_TIMEOUT_W-1:0] timer_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  logic                        running_q;

  // one snoop record per tracker
  trk_vec_t                    active_q;
  trk_vec_t                    active_d;
  snp_op_e     [ TRACKERS-1:0] op_q;
  snp_op_e     [ TRACKERS-1:0] op_d;
  line_t       [ TRACKERS-1:0] line_q;
  line_t       [ TRACKERS-1:0] line_d;
  core_vec_t   [ TRACKERS-1:0] unsent_q;
  core_vec_t   [ TRACKERS-1:0] unsent_d;
  core_vec_t   [ TRACKERS-1:0] unanswered_q;
  core_vec_t   [ TRACKERS-1:0] unanswered_d;
  core_vec_t   [ TRACKERS-1:0] held_q;
  core_vec_t   [ TRACKERS-1:0] held_d;
  trk_vec_t                    dirty_q;
  trk_vec_t                    dirty_d;
  beat_count_t [ TRACKERS-1:0] beats_q;
  beat_count_t [ TRACKERS-1:0] beats_d;
  timer_t      [ TRACKERS-1:0] timer_q;
  timer_t      [ TRACKERS-1:0] timer_d;
  trk_vec_t                    reported_q;
  trk_vec_t                    reported_d;

  // timeout threshold and per-tracker compare, registered
  logic                        timeout_on_q;
  timer_t                      timeout_limit_q;
  trk_vec_t                    late_q;
  trk_vec_t                    claim;

  // per-core view of the unsent snoops
  trk_vec_t    [NUM_CORES-1:0] pending;
  trk_vec_t    [NUM_CORES-1:0] pick_vec;
  trk_id_t     [NUM_CORES-1:0] pick;
  core_vec_t                   pick_valid;
  logic                        send;
  trk_id_t                     send_index;

  // next snoop of every core, registered ahead of its grant
  core_vec_t                   stage_valid_q;
  core_vec_t                   stage_valid_d;
  trk_id_t     [NUM_CORES-1:0] stage_tracker_q;
  trk_id_t     [NUM_CORES-1:0] stage_tracker_d;
  snp_op_e     [NUM_CORES-1:0] stage_op_q;
  snp_op_e     [NUM_CORES-1:0] stage_op_d;
  line_t       [NUM_CORES-1:0] stage_line_q;
  line_t       [NUM_CORES-1:0] stage_line_d;
  trk_vec_t    [NUM_CORES-1:0] staged;
  logic                        refill;
  trk_id_t                     refill_index;
  logic                        request;

  trk_vec_t                    complete;
  trk_vec_t                    done_gnt;
  trk_id_t                     done_index;
  logic                        done_any;
  logic                        done_valid_q;
  trk_id_t                     done_tracker_q;
  core_vec_t                   done_held_q;
  logic                        done_dirty_q;

  trk_vec_t                    expired;
  trk_vec_t                    timeout_gnt;
  trk_id_t                     timeout_index;
  logic                        timeout_any;
  core_id_t                    timeout_core;
  err_rec_t                    err_q;
  err_rec_t                    err_d;

  logic                        answer_valid;
  logic                        beat_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // a tracker has at most one snoop in flight, so a record is always free for it
  assign req_ready_o = running_q;

  // offers
  // The snoop in a core's stage is left out of its pick, which is the snoop after it.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      staged[c] = stage_valid_q[c] ? trk_vec_t'(1) << stage_tracker_q[c] : '0;
      for (int t = 0; t < TRACKERS; t++) begin
        pending[c][t] = unsent_q[t][c] && !staged[c][t];
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    sol_rr_arb #(
        .N(TRACKERS)
    ) u_pick_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (pending[c]),
        .advance_i  (snp_grant_i.valid && snp_grant_i.core == core_id_t'(c)),
        .gnt_o      (pick_vec[c]),
        .gnt_idx_o  (pick[c]),
        .gnt_valid_o(pick_valid[c])
    );
  end

  always_comb begin
    snp_offer_o = stage_valid_q;
    if (snp_grant_i.valid) begin
      snp_offer_o[snp_grant_i.core] = 1'b0;
    end
  end

  assign send = snp_grant_i.valid && stage_valid_q[snp_grant_i.core];
  assign send_index = stage_tracker_q[snp_grant_i.core];

  assign snp_valid_o = send;
  always_comb begin
    snp_o             = '0;
    snp_o.op          = stage_op_q[snp_grant_i.core];
    snp_o.line        = stage_line_q[snp_grant_i.core];
    snp_o.tag.slice   = slice_id_i;
    snp_o.tag.tracker = send_index;
  end

  // stage loads
  // A stage is empty only while its core has no unsent snoop, so a pick is loaded only in the
  // grant cycle of its core, one core per cycle, and a single record mux serves every stage.
  // An empty stage takes a new request directly, so the request is offered in the next cycle.
  assign refill = send && pick_valid[snp_grant_i.core];
  assign refill_index = pick[snp_grant_i.core];
  assign request = req_valid_i && req_ready_o;

  always_comb begin
    stage_valid_d   = stage_valid_q;
    stage_tracker_d = stage_tracker_q;
    stage_op_d      = stage_op_q;
    stage_line_d    = stage_line_q;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (send && snp_grant_i.core == core_id_t'(c)) begin
        stage_valid_d[c] = 1'b0;
      end
      if (refill && snp_grant_i.core == core_id_t'(c)) begin
        stage_valid_d[c]   = 1'b1;
        stage_tracker_d[c] = refill_index;
        stage_op_d[c]      = op_q[refill_index];
        stage_line_d[c]    = line_q[refill_index];
      end else if (!stage_valid_d[c] && request && req_targets_i[c]) begin
        stage_valid_d[c]   = 1'b1;
        stage_tracker_d[c] = req_tracker_i;
        stage_op_d[c]      = req_op_i;
        stage_line_d[c]    = req_line_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= '0;
      stage_tracker_q <= '0;
      stage_op_q      <= '{default: SNP_INVALIDATE};
      stage_line_q    <= '0;
    end else begin
      stage_valid_q   <= stage_valid_d;
      stage_tracker_q <= stage_tracker_d;
      stage_op_q      <= stage_op_d;
      stage_line_q    <= stage_line_d;
    end
  end

  // collection
  assign answer_valid = snprsp_valid_i;
  assign beat_valid   = wdata_valid_i && wdata_i.kind == WDATA_SNOOP;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      complete[t] = active_q[t] && unanswered_q[t] == '0 &&
          beats_q[t] == (dirty_q[t] ? beat_count_t'(BEATS) : '0);
      expired[t] = active_q[t] && !reported_q[t] && unanswered_q[t] != '0 && late_q[t];
    end
  end

  // The compare runs one cycle ahead against the threshold less one, on a registered copy of
  // the configuration, so the timeout is still reported in the cycle the timer reaches it. A
  // request clears the flag, because the timer restarts from zero.
  assign claim = req_valid_i && req_ready_o ? trk_vec_t'(1) << req_tracker_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_on_q    <= 1'b0;
      timeout_limit_q <= '0;
      late_q          <= '0;
    end else begin
      timeout_on_q    <= cfg_i.snoop_timeout != '0;
      timeout_limit_q <= cfg_i.snoop_timeout - 1'b1;
      for (int t = 0; t < TRACKERS; t++) begin
        late_q[t] <= timeout_on_q && timer_q[t] >= timeout_limit_q && !claim[t];
      end
    end
  end

  sol_rr_arb #(
      .N(TRACKERS)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (complete),
      .advance_i  (1'b1),
      .gnt_o      (done_gnt),
      .gnt_idx_o  (done_index),
      .gnt_valid_o(done_any)
  );

  sol_rr_arb #(
      .N(TRACKERS)
  ) u_timeout_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (expired),
      .advance_i  (1'b1),
      .gnt_o      (timeout_gnt),
      .gnt_idx_o  (timeout_index),
      .gnt_valid_o(timeout_any)
  );

  always_comb begin
    active_d     = active_q;
    op_d         = op_q;
    line_d       = line_q;
    unsent_d     = unsent_q;
    unanswered_d = unanswered_q;
    held_d       = held_q;
    dirty_d      = dirty_q;
    beats_d      = beats_q;
    reported_d   = reported_q | timeout_gnt;
    timer_d      = timer_q;

    for (int t = 0; t < TRACKERS; t++) begin
      if (active_q[t] && unanswered_q[t] != '0 && timer_q[t] != '1) begin
        timer_d[t] = timer_q[t] + 1'b1;
      end
    end

    if (send) begin
      unsent_d[send_index][snp_grant_i.core] = 1'b0;
    end

    if (answer_valid) begin
      unanswered_d[snprsp_i.tracker][snprsp_i.core] = 1'b0;
      held_d[snprsp_i.tracker][snprsp_i.core] = snprsp_i.held;
      if (snprsp_i.dirty) begin
        dirty_d[snprsp_i.tracker] = 1'b1;
      end
    end

    if (beat_valid) begin
      beats_d[wdata_i.tracker] = beats_q[wdata_i.tracker] + 1'b1;
    end

    active_d = active_d & ~done_gnt;

    if (req_valid_i && req_ready_o) begin
      active_d[req_tracker_i]     = 1'b1;
      op_d[req_tracker_i]         = req_op_i;
      line_d[req_tracker_i]       = req_line_i;
      unsent_d[req_tracker_i]     = req_targets_i;
      unanswered_d[req_tracker_i] = req_targets_i;
      held_d[req_tracker_i]       = '0;
      dirty_d[req_tracker_i]      = 1'b0;
      beats_d[req_tracker_i]      = '0;
      timer_d[req_tracker_i]      = '0;
      reported_d[req_tracker_i]   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= '0;
      op_q         <= '{default: SNP_INVALIDATE};
      line_q       <= '0;
      unsent_q     <= '0;
      unanswered_q <= '0;
      held_q       <= '0;
      dirty_q      <= '0;
      beats_q      <= '0;
      timer_q      <= '0;
      reported_q   <= '0;
    end else begin
      active_q     <= active_d;
      op_q         <= op_d;
      line_q       <= line_d;
      unsent_q     <= unsent_d;
      unanswered_q <= unanswered_d;
      held_q       <= held_d;
      dirty_q      <= dirty_d;
      beats_q      <= beats_d;
      timer_q      <= timer_d;
      reported_q   <= reported_d;
    end
  end

  // completion, one tracker per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q   <= 1'b0;
      done_tracker_q <= '0;
      done_held_q    <= '0;
      done_dirty_q   <= 1'b0;
    end else begin
      done_valid_q   <= done_any;
      done_tracker_q <= done_index;
      done_held_q    <= held_q[done_index];
      done_dirty_q   <= dirty_q[done_index];
    end
  end

  assign done_valid_o = done_valid_q;
  assign idle_o = active_q == '0;
  assign done_tracker_o = done_tracker_q;
  assign done_held_o = done_held_q;
  assign done_dirty_o = done_dirty_q;

  // timeout, reported once per snoop with the lowest unanswered core
  always_comb begin
    timeout_core = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (unanswered_q[timeout_index][c]) begin
        timeout_core = core_id_t'(c);
      end
    end
  end

  always_comb begin
    err_d = '0;
    if (timeout_any) begin
      err_d.valid = 1'b1;
      err_d.kind  = ERR_SNOOP_TIMEOUT;
      err_d.line  = line_q[timeout_index];
      err_d.core  = timeout_core;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // assertions
  logic rsp_unanswered;
  logic rsp_unsent;

  assign rsp_unanswered = unanswered_q[snprsp_i.tracker][snprsp_i.core];
  assign rsp_unsent = unsent_q[snprsp_i.tracker][snprsp_i.core];


  `SOL_ASSERT(request_for_idle_tracker, req_valid_i |-> !active_q[req_tracker_i], clk_i, rst_ni)
  `SOL_ASSERT(request_has_targets, req_valid_i |-> req_targets_i != '0, clk_i, rst_ni)
  `SOL_ASSERT(grant_offered, snp_grant_i.valid |-> stage_valid_q[snp_grant_i.core], clk_i, rst_ni)
  `SOL_ASSERT(response_expected,
              answer_valid |-> active_q[snprsp_i.tracker] && rsp_unanswered && !rsp_unsent, clk_i,
              rst_ni)
  `SOL_ASSERT(one_dirty_answer, answer_valid && snprsp_i.dirty |-> !dirty_q[snprsp_i.tracker],
              clk_i, rst_ni)
  `SOL_ASSERT(
      data_expected,
      beat_valid |-> active_q[wdata_i.tracker] && beats_q[wdata_i.tracker] < beat_count_t'(BEATS),
      clk_i, rst_ni)
  `SOL_ASSERT(done_unique, $onehot0(done_gnt), clk_i, rst_ni)
  `SOL_ASSERT(pick_matches_vector, refill |-> pick_vec[snp_grant_i.core][refill_index], clk_i,
              rst_ni)
  `SOL_ASSERT_KNOWN(req_valid_known, req_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(snprsp_valid_known, snprsp_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(grant_known, snp_grant_i.valid, clk_i, rst_ni)

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_stage_check
    `SOL_ASSERT(stage_empty_only_when_idle, !stage_valid_q[c] |-> pending[c] == '0, clk_i, rst_ni)
    `SOL_ASSERT(
        stage_unsent,
        stage_valid_q[c] |-> active_q[stage_tracker_q[c]] && unsent_q[stage_tracker_q[c]][c], clk_i,
        rst_ni)
    `SOL_ASSERT(stage_matches_record,
                stage_valid_q[c] |-> stage_op_q[c] == op_q[stage_tracker_q[c]] &&
                stage_line_q[c] == line_q[stage_tracker_q[c]],
                clk_i, rst_ni)
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : gen_check
    `SOL_ASSERT(unsent_within_unanswered, (unsent_q[t] & ~unanswered_q[t]) == '0, clk_i, rst_ni)
    `SOL_ASSERT(idle_record_empty, !active_q[t] |-> unanswered_q[t] == '0, clk_i, rst_ni)
  end

endmodule

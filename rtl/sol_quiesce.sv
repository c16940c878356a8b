`include "sol_assert.svh"

module sol_quiesce
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // request from the register block
    input  logic          req_i,
    input  quiesce_jobs_t jobs_i,
    output logic          ready_o,
    output logic          err_o,

    // ingress and slices
    output logic                  hold_o,
    input  logic                  ingress_idle_i,
    input  logic [NUM_SLICES-1:0] slice_empty_i,
    input  logic [NUM_SLICES-1:0] internal_req_i,

    // walker jobs
    output logic         job_start_o,
    output walk_job_e    job_o,
    output maint_op_e    job_op_o,
    output slice_count_e job_slices_o,
    input  logic         job_busy_i,
    input  logic         job_err_i,

    // marked directory sets
    output logic job_cache_o,
    output logic marks_clear_o
);

  typedef enum logic [2:0] {
    QUIESCE_IDLE   = 3'd0,
    QUIESCE_DRAIN  = 3'd1,
    QUIESCE_START  = 3'd2,
    QUIESCE_WALK   = 3'd3,
    QUIESCE_SETTLE = 3'd4,
    QUIESCE_READY  = 3'd5
  } quiesce_state_e;

  quiesce_state_e state_q;
  quiesce_state_e state_d;
  logic           entered_q;
  logic           internal_q;
  logic           busy_seen_q;
  logic           job_end;
  logic           err_q;
  logic           drained;
  logic           settled;
  quiesce_jobs_t  jobs_q;
  quiesce_jobs_t  jobs_d;
  logic           jobs_left;
  walk_job_e      job;
  logic           cache_walk_q;

  // The idle and empty reports are registered, so the first cycle of a wait still shows a cycle
  // in which a core request could be accepted or an internal request taken. It is skipped. An
  // internal request that waits for its tracker is registered too, so that every report shows
  // the same cycle.
  assign drained = !entered_q && ingress_idle_i && (&slice_empty_i) && !internal_q;
  assign settled = !entered_q && (&slice_empty_i) && !internal_q;

  assign jobs_left = jobs_q.absent || jobs_q.flush || jobs_q.cache;

  always_comb begin
    if (jobs_q.absent) begin
      job = JOB_ABSENT;
    end else if (jobs_q.flush) begin
      job = JOB_FLUSH;
    end else if (jobs_q.cache) begin
      job = JOB_CACHE;
    end else begin
      job = JOB_NONE;
    end
  end

  // the job error is valid in the cycle in which job_busy_i falls
  assign job_end = state_q == QUIESCE_WALK && busy_seen_q && !job_busy_i;

  // sequence
  always_comb begin
    state_d = state_q;
    jobs_d  = jobs_q;
    unique case (state_q)
      QUIESCE_IDLE: begin
        if (req_i) begin
          state_d = QUIESCE_DRAIN;
          jobs_d  = jobs_i;
        end
      end
      QUIESCE_DRAIN: if (drained) state_d = jobs_left ? QUIESCE_START : QUIESCE_READY;
      QUIESCE_START: begin
        state_d = QUIESCE_WALK;
        unique case (job)
          JOB_ABSENT: jobs_d.absent = 1'b0;
          JOB_FLUSH: jobs_d.flush = 1'b0;
          default: jobs_d.cache = 1'b0;
        endcase
      end
      QUIESCE_WALK: if (job_end) state_d = jobs_left ? QUIESCE_START : QUIESCE_SETTLE;
      QUIESCE_SETTLE: if (settled) state_d = QUIESCE_READY;
      QUIESCE_READY: if (!req_i) state_d = QUIESCE_IDLE;
      default: state_d = QUIESCE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= QUIESCE_IDLE;
      entered_q   <= 1'b0;
      internal_q  <= 1'b0;
      busy_seen_q <= 1'b0;
      err_q       <= 1'b0;
      jobs_q      <= '0;
      cache_walk_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      entered_q   <= state_d != state_q;
      internal_q  <= |internal_req_i;
      busy_seen_q <= state_q == QUIESCE_WALK && (busy_seen_q || job_busy_i);
      jobs_q      <= jobs_d;
      if (state_q == QUIESCE_START) begin
        cache_walk_q <= job == JOB_CACHE && jobs_q.op inside {MAINT_INVALIDATE, MAINT_CLEAN_INVALIDATE};
      end else if (job_end) begin
        cache_walk_q <= 1'b0;
      end
      if (state_q == QUIESCE_IDLE) begin
        err_q <= 1'b0;
      end else if (job_end && job_err_i) begin
        err_q <= 1'b1;
      end
    end
  end

  assign hold_o       = state_q != QUIESCE_IDLE;
  assign ready_o      = state_q == QUIESCE_READY;
  assign err_o        = err_q;
  assign job_start_o  = state_q == QUIESCE_START;
  assign job_o        = job;
  assign job_op_o     = jobs_q.op;
  assign job_slices_o = jobs_q.slices;

  // A whole-cache invalidation that ends without error has reached every holder, so the marks
  // that were present at its start can go.
  assign job_cache_o   = cache_walk_q;
  assign marks_clear_o = job_end && cache_walk_q && !job_err_i;

  `SOL_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(inputs_known, {req_i, ingress_idle_i, slice_empty_i, internal_req_i, job_busy_i},
                    clk_i, rst_ni)
  `SOL_ASSERT(job_busy_after_start, job_start_o |=> job_busy_i, clk_i, rst_ni)
  `SOL_ASSERT(request_held, !(state_q inside {QUIESCE_IDLE, QUIESCE_READY}) |-> req_i, clk_i, rst_ni)
  `SOL_ASSERT(jobs_stable, req_i && state_q != QUIESCE_IDLE |-> $stable(jobs_i), clk_i, rst_ni)
  `SOL_ASSERT(start_names_job, job_start_o |-> job != JOB_NONE, clk_i, rst_ni)
  `SOL_ASSERT(cache_job_alone, jobs_i.cache |-> !jobs_i.absent && !jobs_i.flush, clk_i, rst_ni)
  `SOL_ASSERT(cache_job_has_op, req_i && jobs_i.cache |-> jobs_i.op != MAINT_NONE, clk_i, rst_ni)
  `SOL_ASSERT(release_after_request, $fell(hold_o) |-> $past(!req_i), clk_i, rst_ni)
  `SOL_ASSERT(cache_walk_in_walk, cache_walk_q |-> state_q == QUIESCE_WALK, clk_i, rst_ni)

endmodule

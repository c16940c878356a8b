`include "sol_assert.svh"

// The full quiesce sequencer reaches ready within a fixed number of cycles of the request when
// the cache drains at once and each walker job takes at most WALK_MAX cycles. The harness
// plays the walkers, and the ingress and slice reports are free except that they show a
// drained cache whenever no job runs.
module fv_quiesce
  import sol_pkg::*;
#(
    parameter int unsigned WALK_MAX = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  req_i,
    input quiesce_jobs_t         jobs_i,
    input logic                  ingress_idle_i,
    input logic [NUM_SLICES-1:0] slice_empty_i,
    input logic [NUM_SLICES-1:0] internal_req_i,
    input logic                  walk_stop_i,
    input logic                  job_err_i
);

  // a drain and a settle of two cycles each, and two jobs of a start, the walk and its end
  localparam int unsigned BOUND = 2 * (WALK_MAX + 2) + 5;
  localparam int unsigned WAIT_W = $clog2(BOUND + 2);
  localparam int unsigned COUNT_W = $clog2(WALK_MAX + 1);

  logic                 ready;
  logic                 err;
  logic                 hold;
  logic                 job_start;
  walk_job_e            job;
  maint_op_e            job_op;
  slice_count_e         job_slices;
  logic                 walk_q;
  logic [COUNT_W-1:0]   walk_count_q;
  quiesce_jobs_t        jobs_q;
  logic [ WAIT_W-1:0]   wait_q;
  logic                 request_legal;
  logic                 jobs_legal;
  logic                 reports_legal;
  logic                 legal;
  logic                 in_bound;
  logic                 job_cache;
  logic                 marks_clear;
  logic                 clear_in_walk;

  sol_quiesce u_quiesce (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req_i),
      .jobs_i        (jobs_i),
      .ready_o       (ready),
      .err_o         (err),
      .hold_o        (hold),
      .ingress_idle_i(ingress_idle_i),
      .slice_empty_i (slice_empty_i),
      .internal_req_i(internal_req_i),
      .job_start_o   (job_start),
      .job_o         (job),
      .job_op_o      (job_op),
      .job_slices_o  (job_slices),
      .job_busy_i    (walk_q),
      .job_err_i     (job_err_i),
      .job_cache_o   (job_cache),
      .marks_clear_o (marks_clear)
  );

  // walkers, busy from the cycle after a start for 1 to WALK_MAX cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= 1'b0;
      walk_count_q <= '0;
    end else if (job_start) begin
      walk_q       <= 1'b1;
      walk_count_q <= COUNT_W'(1);
    end else if (walk_q && (walk_stop_i || walk_count_q == COUNT_W'(WALK_MAX))) begin
      walk_q <= 1'b0;
    end else if (walk_q) begin
      walk_count_q <= walk_count_q + 1'b1;
    end
  end

  // cycles from the request until ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      jobs_q <= '0;
    end else begin
      jobs_q <= jobs_i;
      if (!req_i || ready) begin
        wait_q <= '0;
      end else if (wait_q != WAIT_W'(BOUND + 1)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // The register block holds the request and its jobs until ready, and a whole-cache job
  // comes alone with its operation.
  assign request_legal = !(hold && !ready) || req_i;
  assign jobs_legal = (!(req_i && hold) || jobs_i == jobs_q) &&
      (!jobs_i.cache || (!jobs_i.absent && !jobs_i.flush && jobs_i.op != MAINT_NONE));
  assign reports_legal = walk_q || (ingress_idle_i && (&slice_empty_i) && internal_req_i == '0);
  assign legal = request_legal && jobs_legal && reports_legal;

  assign in_bound = 32'(wait_q) <= BOUND;

  // the marks are cleared only at the end of a cache walk, while the ports are held
  assign clear_in_walk = !marks_clear || (job_cache && hold);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (legal);
    if (rst_ni) assert (in_bound);
    if (rst_ni) assert (clear_in_walk);
  end
`else
  `SOL_ASSERT(fv_quiesce_input_legal, legal, clk_i, rst_ni)
  `SOL_ASSERT(fv_quiesce_ready_in_bound, in_bound, clk_i, rst_ni)
  `SOL_ASSERT(fv_quiesce_clear_in_walk, clear_in_walk, clk_i, rst_ni)
`endif

endmodule

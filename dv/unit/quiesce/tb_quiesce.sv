module tb_quiesce;

  import sol_pkg::*;

  localparam int unsigned SEQUENCES = 400;
  localparam int unsigned CYCLE_LIMIT = 200000;
  localparam int unsigned PRINT_LIMIT = 40;

  typedef enum int {
    MODEL_IDLE,
    MODEL_DRAIN,
    MODEL_START,
    MODEL_WALK,
    MODEL_SETTLE,
    MODEL_READY
  } model_state_e;

  logic clk;
  logic rst_n;

  initial clk = 1'b1;
  always #5 clk = !clk;

  logic                  req;
  quiesce_jobs_t         jobs;
  logic                  ready;
  logic                  err;
  logic                  hold;
  logic                  ingress_idle;
  logic [NUM_SLICES-1:0] slice_empty;
  logic [NUM_SLICES-1:0] internal_req;
  logic                  job_start;
  walk_job_e             job;
  maint_op_e             job_op;
  slice_count_e          job_slices;
  logic                  job_busy;
  logic                  job_err;
  logic                  job_cache;
  logic                  marks_clear;
  logic                  clear_seen;

  sol_quiesce dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_i         (req),
      .jobs_i        (jobs),
      .ready_o       (ready),
      .err_o         (err),
      .hold_o        (hold),
      .ingress_idle_i(ingress_idle),
      .slice_empty_i (slice_empty),
      .internal_req_i(internal_req),
      .job_start_o   (job_start),
      .job_o         (job),
      .job_op_o      (job_op),
      .job_slices_o  (job_slices),
      .job_busy_i    (job_busy),
      .job_err_i     (job_err),
      .job_cache_o   (job_cache),
      .marks_clear_o (marks_clear)
  );

  // bookkeeping

  `include "tb_check.svh"

  // reference model of the sequencer

  model_state_e  model_state;
  bit            model_first;
  bit            model_internal;
  bit            model_busy_seen;
  bit            model_err;
  bit            model_absent;
  bit            model_flush;
  bit            model_cache;
  maint_op_e     model_op;
  slice_count_e  model_slices;
  bit            model_cache_walk;
  bit            model_clear;
  int unsigned   clears;

  function automatic walk_job_e model_job();
    if (model_absent) return JOB_ABSENT;
    if (model_flush) return JOB_FLUSH;
    if (model_cache) return JOB_CACHE;
    return JOB_NONE;
  endfunction

  function automatic bit model_jobs_left();
    return model_absent || model_flush || model_cache;
  endfunction

  task automatic model_reset();
    model_state     = MODEL_IDLE;
    model_first     = 1'b0;
    model_internal  = 1'b0;
    model_busy_seen = 1'b0;
    model_err       = 1'b0;
    model_absent    = 1'b0;
    model_flush     = 1'b0;
    model_cache     = 1'b0;
    model_op        = MAINT_NONE;
    model_slices    = SLICES_8;
    model_cache_walk = 1'b0;
    model_clear     = 1'b0;
  endtask

  // one clock edge with the inputs that the design samples at it
  task automatic model_step();
    model_state_e next;
    bit           quiet;
    bit           job_end;
    walk_job_e    started;

    started = model_job();
    next  = model_state;
    quiet = !model_first && (&slice_empty) && !model_internal;
    job_end = model_state == MODEL_WALK && model_busy_seen && !job_busy;
    unique case (model_state)
      MODEL_IDLE: begin
        if (req) begin
          next         = MODEL_DRAIN;
          model_absent = jobs.absent;
          model_flush  = jobs.flush;
          model_cache  = jobs.cache;
          model_op     = jobs.op;
          model_slices = jobs.slices;
        end
      end
      MODEL_DRAIN: if (quiet && ingress_idle) next = model_jobs_left() ? MODEL_START : MODEL_READY;
      MODEL_START: begin
        next = MODEL_WALK;
        if (model_absent) model_absent = 1'b0;
        else if (model_flush) model_flush = 1'b0;
        else model_cache = 1'b0;
      end
      MODEL_WALK: if (job_end) next = model_jobs_left() ? MODEL_START : MODEL_SETTLE;
      MODEL_SETTLE: if (quiet) next = MODEL_READY;
      default: if (!req) next = MODEL_IDLE;
    endcase

    if (model_state == MODEL_IDLE) begin
      model_err = 1'b0;
    end else if (job_end && job_err) begin
      model_err = 1'b1;
    end

    // the marks of the directories go after a whole-cache invalidation without error
    model_clear = job_end && model_cache_walk && !job_err;
    if (model_clear) clears++;
    if (model_state == MODEL_START) begin
      model_cache_walk = started == JOB_CACHE && model_op inside {MAINT_INVALIDATE, MAINT_CLEAN_INVALIDATE};
    end else if (job_end) begin
      model_cache_walk = 1'b0;
    end
    model_busy_seen = model_state == MODEL_WALK && (model_busy_seen || job_busy);
    model_internal  = |internal_req;
    model_first     = next != model_state;
    model_state     = next;
  endtask

  always @(posedge clk) clear_seen <= marks_clear;

  task automatic compare();
    check(job_cache == model_cache_walk, $sformatf("job_cache %0b, model %0b", job_cache, model_cache_walk));
    check(clear_seen == model_clear, $sformatf("marks clear %0b, model %0b", clear_seen, model_clear));
    check(hold == (model_state != MODEL_IDLE), $sformatf("hold %0b in model state %s", hold, model_state.name()));
    check(ready == (model_state == MODEL_READY), $sformatf("ready %0b in model state %s", ready, model_state.name()));
    check(err == model_err, $sformatf("err %0b, model %0b", err, model_err));
    check(job_start == (model_state == MODEL_START), $sformatf("job start %0b in model state %s", job_start, model_state.name()));
    if (model_state == MODEL_START) begin
      check(job == model_job(), $sformatf("job %s, model %s", job.name(), model_job().name()));
      check(job_slices == model_slices, "job slice count");
      if (job == JOB_CACHE) check(job_op == model_op, "job operation");
    end
  endtask

  // environment: register block, ingress, slices and walkers

  typedef enum int {
    ENV_GAP,
    ENV_REQUEST,
    ENV_RELEASE
  } env_state_e;

  env_state_e env_state;
  int         env_wait;
  int         traffic_left;
  int         walk_left;
  bit         walk_err;
  int         sequences;
  int         resets;
  int         job_count[4];
  bit         start_seen;
  walk_job_e  start_job;
  int         job_errors;
  int         started_absent;
  int         started_flush;
  int         started_cache;
  bit         want_absent;
  bit         want_flush;
  bit         want_cache;
  bit         sequence_err;
  bit         stop;

  function automatic quiesce_jobs_t random_jobs();
    quiesce_jobs_t pick;
    int            kind;
    pick = '0;
    kind = rand_range(0, 4);
    pick.absent = kind == 1 || kind == 3;
    pick.flush  = kind == 2 || kind == 3;
    pick.cache  = kind == 4;
    pick.op     = kind == 4 ? maint_op_e'(rand_range(1, 3)) : maint_op_e'(rand_range(0, 3));
    pick.slices = slice_count_e'(rand_range(0, 2));
    return pick;
  endfunction

  // the reports stay busy for a while after each phase starts, then settle
  task automatic drive_reports();
    if (traffic_left > 0 || !hold) begin
      ingress_idle = chance(40);
      slice_empty  = NUM_SLICES'($urandom) | NUM_SLICES'($urandom);
      internal_req = chance(30) ? NUM_SLICES'(1 << rand_range(0, NUM_SLICES - 1)) : '0;
      if (traffic_left > 0) traffic_left--;
    end else if (walk_left > 0 || job_busy) begin
      ingress_idle = 1'b1;
      slice_empty  = NUM_SLICES'($urandom) | NUM_SLICES'($urandom);
      internal_req = chance(40) ? NUM_SLICES'($urandom) : '0;
    end else begin
      ingress_idle = 1'b1;
      slice_empty  = chance(90) ? '1 : NUM_SLICES'($urandom);
      internal_req = chance(5) ? NUM_SLICES'(1) : '0;
    end
  endtask

  // the walkers rise in the cycle after a start and report the error as they fall
  task automatic drive_walkers();
    job_err = chance(50);
    if (start_seen) begin
      start_seen = 1'b0;
      walk_left  = rand_range(1, 24);
      walk_err   = chance(30);
      job_busy   = 1'b1;
      job_count[int'(start_job)]++;
      if (start_job == JOB_ABSENT) started_absent++;
      if (start_job == JOB_FLUSH) started_flush++;
      if (start_job == JOB_CACHE) started_cache++;
      check(!(start_job == JOB_FLUSH && want_absent && started_absent == 0), "JOB_FLUSH before JOB_ABSENT");
    end else if (walk_left > 1) begin
      walk_left--;
      job_busy = 1'b1;
    end else if (walk_left == 1) begin
      walk_left = 0;
      job_busy  = 1'b0;
      job_err   = walk_err;
      if (walk_err) begin
        job_errors++;
        sequence_err = 1'b1;
      end
      traffic_left = rand_range(0, 6);
    end else begin
      job_busy = 1'b0;
    end
    if (job_start) begin
      start_seen = 1'b1;
      start_job  = job;
    end
  endtask

  task automatic drive_request();
    unique case (env_state)
      ENV_GAP: begin
        if (env_wait > 0) begin
          env_wait--;
        end else if (sequences == SEQUENCES) begin
          stop = 1'b1;
        end else begin
          jobs           = random_jobs();
          want_absent    = jobs.absent;
          want_flush     = jobs.flush;
          want_cache     = jobs.cache;
          started_absent = 0;
          started_flush  = 0;
          started_cache  = 0;
          sequence_err   = 1'b0;
          req            = 1'b1;
          traffic_left   = rand_range(0, 30);
          env_state      = ENV_REQUEST;
          sequences++;
        end
      end
      ENV_REQUEST: begin
        if (ready) begin
          check(started_absent == int'(want_absent) && started_flush == int'(want_flush) &&
                started_cache == int'(want_cache), "each requested job started once");
          check(err == sequence_err, $sformatf("error at ready %0b, job errors %0b", err, sequence_err));
          env_wait  = rand_range(0, 5);
          env_state = ENV_RELEASE;
        end
      end
      default: begin
        if (env_wait > 0) begin
          env_wait--;
        end else begin
          req       = 1'b0;
          env_wait  = rand_range(0, 12);
          env_state = ENV_GAP;
          if (chance(50)) jobs = random_jobs();
          if (jobs.cache) jobs.op = MAINT_CLEAN;
        end
      end
    endcase
  endtask

  task automatic env_reset();
    req          = 1'b0;
    jobs         = '0;
    job_busy     = 1'b0;
    job_err      = 1'b0;
    start_seen   = 1'b0;
    walk_left    = 0;
    traffic_left = 0;
    env_state    = ENV_GAP;
    env_wait     = rand_range(0, 4);
    ingress_idle = 1'b0;
    slice_empty  = '0;
    internal_req = '0;
  endtask

  // a reset in mid-sequence returns the sequencer to idle and releases the hold
  task automatic pulse_reset();
    rst_n = 1'b0;
    env_reset();
    model_reset();
    #1;
    check(!hold && !ready && !err && !job_start, "outputs clear in reset");
    @(negedge clk);
    rst_n = 1'b1;
    resets++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    env_reset();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (!stop && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
      cycle++;
      compare();
      if (hold && chance(1) && resets < 20) begin
        pulse_reset();
        continue;
      end
      drive_walkers();
      drive_request();
      drive_reports();
      model_step();
    end

    check(cycle < CYCLE_LIMIT, "watchdog");
    check(resets > 0, "coverage: a reset during a quiesce");
    check(job_count[int'(JOB_ABSENT)] > 10 && job_count[int'(JOB_FLUSH)] > 10 &&
          job_count[int'(JOB_CACHE)] > 10,
          "coverage: every job kind");
    check(job_errors > 10, "coverage: job errors");
    check(clears > 5, "coverage: marks cleared after a whole-cache invalidation");
    $display("seed %0d: %0d sequences, %0d resets, %0d jobs absent, %0d flush, %0d cache, %0d job errors",
             seed, sequences, resets, job_count[int'(JOB_ABSENT)], job_count[int'(JOB_FLUSH)],
             job_count[int'(JOB_CACHE)],
             job_errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

`include "sol_assert.svh"

module sol_maint_walk
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slice_id_t slice_i,

    // command by set and way
    input  logic      cmd_valid_i,
    input  maint_op_e cmd_op_i,
    input  set_t      cmd_set_i,
    input  way_t      cmd_way_i,
    output logic      done_o,
    output logic      err_o,

    // retirement walk
    input  logic     retire_start_i,
    input  way_vec_t retired_i,
    input  logic [1:0] spend_i,
    output logic     busy_o,

    // job at the full quiesce point
    input  logic         job_start_i,
    input  walk_job_e    job_i,
    input  maint_op_e    job_op_i,
    input  slice_count_e job_slices_i,
    input  logic         job_strict_i,
    output logic         job_busy_o,
    output logic         job_err_o,

    // tag pipeline
    output logic    walk_valid_o,
    output tp_op_t  walk_o,
    output logic    walk_urgent_o,
    input  logic    walk_grant_i,
    input  logic    walk_res_valid_i,
    // the walker reads the status, the line and its two flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  tp_res_t walk_res_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // internal request, streamed while a job runs
    output logic         req_valid_o,
    output maint_req_t   req_o,
    input  logic         req_ready_i,
    input  logic         req_done_i,
    input  maint_count_t job_done_i,
    input  logic         req_err_i,
    output logic         stream_o
);

  localparam int unsigned URGENT_WAIT = 32;
  localparam int unsigned WAIT_W = $clog2(URGENT_WAIT + 1);

  // A walk earns one issue slot per cycle up to BUDGET_MAX and pays SLOT_COST for each slot it
  // causes, so over any window it holds at most a quarter of them plus one request's worth.
  localparam int BUDGET_MAX = 16;
  localparam int SLOT_COST = 4;
  localparam int unsigned BUDGET_W = 16;

  // what the walker serves at the moment
  typedef enum logic [1:0] {
    OWNER_CMD    = 2'd0,
    OWNER_RETIRE = 2'd1
  } owner_e;

  typedef enum logic [2:0] {
    WALK_IDLE    = 3'd0,
    WALK_READ    = 3'd1,
    WALK_RESULT  = 3'd2,
    WALK_REQUEST = 3'd3,
    WALK_WAIT    = 3'd4,
    WALK_FINISH  = 3'd5
  } walk_state_e;

  walk_state_e                       state_q;
  walk_state_e                       state_d;
  walk_mode_e                        mode_q;
  walk_mode_e                        mode_d;
  owner_e                            owner_q;
  owner_e                            owner_d;
  maint_op_e                         op_q;
  set_t                              set_q;
  way_t                              way_q;
  logic                              cmd_pend_q;
  logic                              cmd_pend_d;
  dir_set_t                          row_q;
  dir_set_t                          row_d;
  line_t                             line_q;
  line_t                             line_d;
  logic                              err_q;
  logic                              err_d;
  logic             [    WAIT_W-1:0] wait_q;

  logic                              retire_q;
  logic                              retire_d;
  way_vec_t                          mask_q;
  set_t                              walk_set_q;
  set_t                              walk_set_d;
  way_t                              walk_way_q;
  way_t                              walk_way_d;
  line_t                             last_line_q;
  line_t                             last_line_d;
  logic                              last_valid_q;
  logic                              last_valid_d;
  logic signed      [  BUDGET_W-1:0] budget_q;
  logic                              budget_ok;
  way_vec_t                          ways_after;
  logic                              more_ways;
  way_t                              next_way;
  way_t                              first_way;

  logic                              job_busy;
  logic                              job_run;
  logic                              job_walk_valid;
  tp_op_t                            job_walk;
  logic                              job_res_valid;
  logic                              job_req_valid;
  maint_req_t                        job_req;

  function automatic way_t lowest(way_vec_t vec);
    way_t way;
    way = '0;
    for (int w = LLC_WAYS - 1; w >= 0; w--) begin
      if (vec[w]) begin
        way = way_t'(w);
      end
    end
    return way;
  endfunction

  // next retired way of the set, else the first of the next set
  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      ways_after[w] = mask_q[w] && way_t'(w) > walk_way_q;
    end
  end

  assign more_ways = |ways_after;
  assign next_way  = lowest(ways_after);
  assign first_way = lowest(mask_q);
  assign budget_ok = budget_q >= 0;

  // sequence of a command and of the walk
  always_comb begin
    state_d      = state_q;
    mode_d       = mode_q;
    owner_d      = owner_q;
    cmd_pend_d   = cmd_pend_q || cmd_valid_i;
    row_d        = row_q;
    line_d       = line_q;
    err_d        = err_q;
    retire_d     = retire_q;
    walk_set_d   = walk_set_q;
    walk_way_d   = walk_way_q;
    last_line_d  = last_line_q;
    last_valid_d = last_valid_q;
    unique case (state_q)
      // a set/way command goes before the walk's next step
      WALK_IDLE: begin
        if (cmd_pend_d) begin
          state_d      = WALK_READ;
          mode_d       = WALK_ENTRY;
          owner_d      = OWNER_CMD;
          cmd_pend_d   = 1'b0;
          row_d        = '0;
          err_d        = 1'b0;
        end else if (job_busy) begin
          state_d = WALK_IDLE;
        end else if (retire_q && budget_ok) begin
          state_d = WALK_READ;
          mode_d  = WALK_ENTRY;
          owner_d = OWNER_RETIRE;
        end
      end

      WALK_READ: if (walk_grant_i) state_d = WALK_RESULT;

      WALK_RESULT: begin
        if (walk_res_valid_i) begin
          line_d = walk_res_i.vic_line;
          if (walk_res_i.status == RES_REPLAY) begin
            state_d = owner_q == OWNER_RETIRE ? WALK_IDLE : WALK_READ;
          end else if (owner_q == OWNER_RETIRE) begin
            // A line found again right after its evacuation cannot be reached by address, so
            // the walk leaves it rather than stop.
            if (walk_res_i.llc_hit && !(last_valid_q && walk_res_i.vic_line == last_line_q)) begin
              state_d = WALK_REQUEST;
            end else begin
              state_d      = WALK_IDLE;
              last_valid_d = 1'b0;
              if (more_ways) begin
                walk_way_d = next_way;
              end else if (walk_set_q == set_t'(LLC_SETS - 1)) begin
                retire_d = 1'b0;
              end else begin
                walk_set_d = walk_set_q + 1'b1;
                walk_way_d = first_way;
              end
            end
          end else begin
            unique case (mode_q)
              // A quarantined way is released only after every pointer to it is gone. Clean
              // cannot tell memory the line's value, so it ends with the error flag.
              WALK_ENTRY: begin
                if (walk_res_i.llc_hit) begin
                  state_d = WALK_REQUEST;
                end else if (walk_res_i.poison_err && op_q != MAINT_CLEAN) begin
                  state_d = WALK_READ;
                  mode_d  = WALK_POINTER;
                end else begin
                  state_d = WALK_FINISH;
                  err_d   = walk_res_i.poison_err;
                end
              end

              // the pointer's line is served by address, then the same row is read again
              WALK_POINTER: begin
                if (walk_res_i.llc_hit) begin
                  state_d = WALK_REQUEST;
                end else if (row_q == dir_set_t'(DIR_SETS - 1)) begin
                  state_d = WALK_READ;
                  mode_d  = WALK_RELEASE;
                end else begin
                  state_d = WALK_READ;
                  row_d   = row_q + 1'b1;
                end
              end

              // clean-and-invalidate of a quarantined way leaves memory as it was
              default: begin
                state_d = WALK_FINISH;
                err_d   = walk_res_i.poison_err || op_q == MAINT_CLEAN_INVALIDATE;
              end
            endcase
          end
        end
      end

      WALK_REQUEST: if (req_ready_i) state_d = WALK_WAIT;

      // the walk reads the same way again after each evacuation
      WALK_WAIT: begin
        if (req_done_i) begin
          if (owner_q == OWNER_RETIRE) begin
            state_d      = WALK_IDLE;
            last_line_d  = line_q;
            last_valid_d = 1'b1;
          end else begin
            err_d   = err_q || req_err_i;
            state_d = mode_q == WALK_ENTRY ? WALK_FINISH : WALK_READ;
          end
        end
      end

      default: state_d = WALK_IDLE;
    endcase

    // a commit that retires more ways starts the walk over
    if (retire_start_i) begin
      retire_d     = 1'b1;
      walk_set_d   = '0;
      walk_way_d   = lowest(retired_i);
      last_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= WALK_IDLE;
      mode_q       <= WALK_ENTRY;
      owner_q      <= OWNER_CMD;
      cmd_pend_q   <= 1'b0;
      op_q         <= MAINT_NONE;
      set_q        <= '0;
      way_q        <= '0;
      row_q        <= '0;
      line_q       <= '0;
      err_q        <= 1'b0;
      retire_q     <= 1'b0;
      mask_q       <= '0;
      walk_set_q   <= '0;
      walk_way_q   <= '0;
      last_line_q  <= '0;
      last_valid_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      mode_q       <= mode_d;
      owner_q      <= owner_d;
      cmd_pend_q   <= cmd_pend_d;
      row_q        <= row_d;
      line_q       <= line_d;
      err_q        <= err_d;
      retire_q     <= retire_d;
      walk_set_q   <= walk_set_d;
      walk_way_q   <= walk_way_d;
      last_line_q  <= last_line_d;
      last_valid_q <= last_valid_d;
      if (cmd_valid_i) begin
        op_q  <= cmd_op_i;
        set_q <= cmd_set_i;
        way_q <= cmd_way_i;
      end
      if (retire_start_i) begin
        mask_q <= retired_i;
      end
    end
  end

  // job with several requests in flight, once the step of a retirement walk has completed
  assign job_run       = job_busy && state_q == WALK_IDLE;
  assign job_res_valid = walk_res_valid_i && state_q != WALK_RESULT;

  sol_maint_job u_job (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_i         (slice_i),
      .start_i         (job_start_i),
      .job_i           (job_i),
      .op_i            (job_op_i),
      .slices_i        (job_slices_i),
      .strict_i        (job_strict_i),
      .run_i           (job_run),
      .busy_o          (job_busy),
      .err_o           (job_err_o),
      .walk_valid_o    (job_walk_valid),
      .walk_o          (job_walk),
      .walk_grant_i    (walk_grant_i && job_walk_valid),
      .walk_res_valid_i(job_res_valid),
      .walk_res_i      (walk_res_i),
      .req_valid_o     (job_req_valid),
      .req_o           (job_req),
      .req_ready_i     (req_ready_i && job_run),
      .done_i          (job_done_i),
      .err_i           (req_err_i)
  );

  // share of the walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= BUDGET_W'(BUDGET_MAX);
    end else if (!retire_q || job_busy) begin
      budget_q <= BUDGET_W'(BUDGET_MAX);
    end else begin
      budget_q <= (budget_q < $signed(BUDGET_W'(BUDGET_MAX)) ? budget_q + 1'b1 : budget_q) -
                  $signed(BUDGET_W'(SLOT_COST * 1)) * $signed({1'b0, spend_i});
    end
  end

  // A walker operation waits behind every tracker. After URGENT_WAIT cycles it masks them until
  // it is granted, because spacing rules can keep it from issuing in any single cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (state_q != WALK_READ || walk_grant_i) begin
      wait_q <= '0;
    end else if (wait_q != WAIT_W'(URGENT_WAIT)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Job reads go ahead of the trackers from the first cycle. No core operation runs during a job,
  // and the reads leave the trackers every other cycle at least.
  assign walk_urgent_o = wait_q == WAIT_W'(URGENT_WAIT) || job_walk_valid;

  // operation
  always_comb begin
    walk_o     = '0;
    walk_o.op  = TP_WALK;
    walk_o.src = SRC_TRACKER;
    unique case (owner_q)
      OWNER_RETIRE: begin
        walk_o.walk  = WALK_ENTRY;
        walk_o.set   = walk_set_q;
        walk_o.way   = walk_way_q;
        walk_o.maint = MAINT_CLEAN;
      end
      default: begin
        walk_o.walk  = mode_q;
        walk_o.set   = set_q;
        walk_o.way   = way_q;
        walk_o.maint = op_q;
        walk_o.line  = mode_q == WALK_POINTER ? line_t'(row_q) : '0;
      end
    endcase
    if (job_walk_valid) begin
      walk_o = job_walk;
    end
  end

  assign walk_valid_o = state_q == WALK_READ || job_walk_valid;

  always_comb begin
    req_o.op       = op_q;
    req_o.evacuate = 1'b0;
    req_o.line     = line_q;
    unique case (owner_q)
      OWNER_RETIRE: begin
        req_o.op       = MAINT_CLEAN_INVALIDATE;
        req_o.evacuate = 1'b1;
      end
      default: ;
    endcase
    if (job_run) begin
      req_o = job_req;
    end
  end

  assign req_valid_o = state_q == WALK_REQUEST || (job_run && job_req_valid);

  assign done_o = state_q == WALK_FINISH;
  assign err_o  = err_q;
  assign busy_o = retire_q;
  assign job_busy_o = job_busy;
  assign stream_o   = job_run;

  `SOL_ASSERT(command_not_pending, cmd_valid_i |-> !cmd_pend_q && !job_busy &&
              (state_q == WALK_IDLE || owner_q == OWNER_RETIRE), clk_i, rst_ni)
  `SOL_ASSERT(job_when_free, job_start_i |-> !job_busy && !cmd_pend_q && (state_q == WALK_IDLE ||
              owner_q == OWNER_RETIRE), clk_i, rst_ni)
  `SOL_ASSERT(job_known, job_start_i |-> job_i != JOB_NONE &&
              (job_i != JOB_CACHE || job_op_i != MAINT_NONE), clk_i, rst_ni)
  `SOL_ASSERT(command_known, cmd_valid_i |-> cmd_op_i != MAINT_NONE, clk_i, rst_ni)
  `SOL_ASSERT(grant_when_asked, walk_grant_i |-> walk_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(result_when_waiting, walk_res_valid_i |-> state_q == WALK_RESULT || job_busy, clk_i, rst_ni)
  `SOL_ASSERT(job_alone, job_busy |-> state_q == WALK_IDLE || owner_q == OWNER_RETIRE, clk_i, rst_ni)
  `SOL_ASSERT(job_reads_alone, job_walk_valid |-> state_q == WALK_IDLE, clk_i, rst_ni)
  `SOL_ASSERT(ready_when_asked, req_ready_i |-> req_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(done_when_waiting, req_done_i |-> state_q == WALK_WAIT, clk_i, rst_ni)
  `SOL_ASSERT(request_held, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o), clk_i,
              rst_ni)
  `SOL_ASSERT(walk_only_on_retired_ways, retire_q && state_q == WALK_READ && owner_q == OWNER_RETIRE |->
              mask_q[walk_way_q], clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_maint_walk
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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

    // internal request
    output logic       req_valid_o,
    output maint_req_t req_o,
    input  logic       req_ready_i,
    input  logic       req_done_i,
    input  logic       req_err_i
);

  localparam int unsigned URGENT_WAIT = 32;
  localparam int unsigned WAIT_W = $clog2(URGENT_WAIT + 1);

  // A walk earns one issue slot per cycle up to BUDGET_MAX and pays SLOT_COST for each slot it
  // causes, so over any window it holds at most a quarter of them plus one request's worth.
  localparam int BUDGET_MAX = 16;
  localparam int SLOT_COST = 4;
  localparam int unsigned BUDGET_W = 16;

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
  logic                              retire_job_q;
  logic                              retire_job_d;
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
    retire_job_d = retire_job_q;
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
          retire_job_d = 1'b0;
          cmd_pend_d   = 1'b0;
          row_d        = '0;
          err_d        = 1'b0;
        end else if (retire_q && budget_ok) begin
          state_d      = WALK_READ;
          mode_d       = WALK_ENTRY;
          retire_job_d = 1'b1;
        end
      end

      WALK_READ: if (walk_grant_i) state_d = WALK_RESULT;

      WALK_RESULT: begin
        if (walk_res_valid_i) begin
          line_d = walk_res_i.vic_line;
          if (walk_res_i.status == RES_REPLAY) begin
            state_d = retire_job_q ? WALK_IDLE : WALK_READ;
          end else if (retire_job_q) begin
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
          if (retire_job_q) begin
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
      retire_job_q <= 1'b0;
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
      retire_job_q <= retire_job_d;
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

  // share of the walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q <= BUDGET_W'(BUDGET_MAX);
    end else if (!retire_q) begin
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

  assign walk_urgent_o = wait_q == WAIT_W'(URGENT_WAIT);

  // operation
  always_comb begin
    walk_o       = '0;
    walk_o.op    = TP_WALK;
    walk_o.src   = SRC_TRACKER;
    walk_o.walk  = mode_q;
    walk_o.set   = retire_job_q ? walk_set_q : set_q;
    walk_o.way   = retire_job_q ? walk_way_q : way_q;
    walk_o.maint = retire_job_q ? MAINT_CLEAN : op_q;
    walk_o.line  = mode_q == WALK_POINTER ? line_t'(row_q) : '0;
  end

  assign walk_valid_o = state_q == WALK_READ;

  assign req_valid_o    = state_q == WALK_REQUEST;
  assign req_o.op       = retire_job_q ? MAINT_CLEAN_INVALIDATE : op_q;
  assign req_o.evacuate = retire_job_q;
  assign req_o.line     = line_q;

  assign done_o = state_q == WALK_FINISH;
  assign err_o  = err_q;
  assign busy_o = retire_q;

  `SOL_ASSERT(command_not_pending, cmd_valid_i |-> !cmd_pend_q &&
              (state_q == WALK_IDLE || retire_job_q), clk_i, rst_ni)
  `SOL_ASSERT(command_known, cmd_valid_i |-> cmd_op_i != MAINT_NONE, clk_i, rst_ni)
  `SOL_ASSERT(grant_when_asked, walk_grant_i |-> walk_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(result_when_waiting, walk_res_valid_i |-> state_q == WALK_RESULT, clk_i, rst_ni)
  `SOL_ASSERT(ready_when_asked, req_ready_i |-> req_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(done_when_waiting, req_done_i |-> state_q == WALK_WAIT, clk_i, rst_ni)
  `SOL_ASSERT(request_held, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o), clk_i,
              rst_ni)
  `SOL_ASSERT(walk_only_on_retired_ways, retire_q && state_q == WALK_READ && retire_job_q |->
              mask_q[walk_way_q], clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)

endmodule

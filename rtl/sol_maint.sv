`include "sol_assert.svh"

module sol_maint
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input slice_count_e slices_i,

    // command from the register block
    input  logic          cmd_valid_i,
    input  maint_req_t    cmd_i,
    input  logic          cmd_by_way_i,
    input  maint_target_t cmd_target_i,
    output logic          done_o,
    output logic          err_o,

    // retirement walk
    input  logic     retire_start_i,
    input  way_vec_t retired_i,
    output logic     retire_busy_o,

    // walker job at the full quiesce point
    input  logic         job_start_i,
    input  walk_job_e    job_i,
    input  maint_op_e    job_op_i,
    input  slice_count_e job_slices_i,
    output logic         job_busy_o,
    output logic         job_err_o,
    output logic         [NUM_SLICES-1:0] lend_o,

    // internal requests to the slices
    output logic       [NUM_SLICES-1:0] req_valid_o,
    output maint_req_t [NUM_SLICES-1:0] req_o,
    input  logic       [NUM_SLICES-1:0] req_ready_i,
    input  logic         [NUM_SLICES-1:0] done_i,
    input  maint_count_t [NUM_SLICES-1:0] count_i,
    input  logic         [NUM_SLICES-1:0] err_i,

    // walker operations in the tag pipelines
    output logic    [NUM_SLICES-1:0] walk_valid_o,
    output tp_op_t  [NUM_SLICES-1:0] walk_o,
    output logic    [NUM_SLICES-1:0] walk_urgent_o,
    input  logic    [NUM_SLICES-1:0] walk_grant_i,
    input  logic    [NUM_SLICES-1:0] walk_res_valid_i,
    input  tp_res_t [NUM_SLICES-1:0] walk_res_i,
    input  logic    [NUM_SLICES-1:0][1:0] walk_spend_i
);

  typedef enum logic [1:0] {
    MAINT_IDLE = 2'd0,
    MAINT_SEND = 2'd1,
    MAINT_WAIT = 2'd2,
    MAINT_WAY  = 2'd3
  } maint_state_e;

  // owner of a slice's internal-request port
  typedef enum logic [1:0] {
    PORT_FREE   = 2'd0,
    PORT_OFFER  = 2'd1,
    PORT_FLIGHT = 2'd2
  } port_state_e;

  maint_state_e                  state_q;
  maint_state_e                  state_d;
  maint_req_t                    req_q;
  slice_id_t                     slice_q;

  port_state_e  [NUM_SLICES-1:0] port_q;
  logic         [NUM_SLICES-1:0] port_walker_q;
  logic         [NUM_SLICES-1:0] ctrl_req;
  logic         [NUM_SLICES-1:0] ctrl_ready;
  logic         [NUM_SLICES-1:0] ctrl_done;

  logic         [NUM_SLICES-1:0] walker_cmd;
  logic         [NUM_SLICES-1:0] walker_done;
  logic         [NUM_SLICES-1:0] walker_err;
  logic         [NUM_SLICES-1:0] walker_req;
  maint_req_t   [NUM_SLICES-1:0] walker_req_line;
  logic         [NUM_SLICES-1:0] walker_ready;
  logic         [NUM_SLICES-1:0] walker_req_done;
  maint_count_t [NUM_SLICES-1:0] walker_job_done;
  logic         [NUM_SLICES-1:0] walker_stream;
  logic         [NUM_SLICES-1:0] streaming;
  logic         [NUM_SLICES-1:0] walker_busy;
  logic         [NUM_SLICES-1:0] slice_active;
  logic         [NUM_SLICES-1:0] slice_kept;
  logic                          slices_grow;
  logic         [NUM_SLICES-1:0] job_strict;
  logic         [NUM_SLICES-1:0] walker_job_busy;
  logic         [NUM_SLICES-1:0] walker_job_err;

  // one command at a time, by address to the home slice or by set and way to a walker
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MAINT_IDLE: if (cmd_valid_i) state_d = cmd_by_way_i ? MAINT_WAY : MAINT_SEND;
      MAINT_SEND: if (ctrl_ready[slice_q]) state_d = MAINT_WAIT;
      MAINT_WAIT: if (ctrl_done[slice_q]) state_d = MAINT_IDLE;
      MAINT_WAY: if (walker_done[slice_q]) state_d = MAINT_IDLE;
      default: state_d = MAINT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MAINT_IDLE;
      req_q   <= '0;
      slice_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == MAINT_IDLE && cmd_valid_i) begin
        req_q   <= cmd_i;
        slice_q <= cmd_by_way_i ? cmd_target_i.slice : slice_hash(cmd_i.line, slices_i);
      end
    end
  end

  always_comb begin
    ctrl_req = '0;
    ctrl_req[slice_q] = state_q == MAINT_SEND;
    walker_cmd = '0;
    walker_cmd[cmd_target_i.slice] = state_q == MAINT_IDLE && cmd_valid_i && cmd_by_way_i;
  end

  assign retire_busy_o = retire_start_i || |walker_busy;

  // A job runs on the slices active under the count before any change, because the hash
  // changes only after the job. A flush that moves no line of a slice reports nothing there.
  function automatic logic [NUM_SLICES-1:0] slices_of(slice_count_e count);
    int unsigned active;
    unique case (count)
      SLICES_4: active = 4;
      SLICES_2: active = 2;
      default:  active = NUM_SLICES;
    endcase
    return NUM_SLICES'((1 << active) - 1);
  endfunction

  assign slice_active = slices_of(slices_i);
  assign slices_grow  = |(slices_of(job_slices_i) & ~slice_active);
  assign slice_kept   = slices_grow ? '0 : slices_of(job_slices_i);

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      job_strict[s] = job_i != JOB_FLUSH || !slice_kept[s];
    end
  end

  assign job_busy_o = |walker_job_busy;
  assign lend_o     = walker_job_busy;
  assign job_err_o  = |(walker_job_err & slice_active);

  assign done_o = (state_q == MAINT_WAIT && ctrl_done[slice_q]) ||
                  (state_q == MAINT_WAY && walker_done[slice_q]);
  assign err_o  = state_q == MAINT_WAY ? walker_err[slice_q] : err_i[slice_q];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice

    // The port is handed to one side and held until its request completes, so the request on
    // it stays stable while it waits for the tracker. A job streams its requests on the free
    // port and takes its completions as a count.
    assign streaming[s] = port_q[s] == PORT_FREE && walker_stream[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_q[s]        <= PORT_FREE;
        port_walker_q[s] <= 1'b0;
      end else begin
        unique case (port_q[s])
          PORT_FREE: begin
            if ((walker_req[s] && !walker_stream[s]) || ctrl_req[s]) begin
              port_q[s]        <= PORT_OFFER;
              port_walker_q[s] <= walker_req[s];
            end
          end
          PORT_OFFER: if (req_ready_i[s]) port_q[s] <= PORT_FLIGHT;
          PORT_FLIGHT: if (done_i[s]) port_q[s] <= PORT_FREE;
          default: port_q[s] <= PORT_FREE;
        endcase
      end
    end

    assign req_valid_o[s]     = port_q[s] == PORT_OFFER || (streaming[s] && walker_req[s]);
    assign req_o[s]           = port_walker_q[s] || streaming[s] ? walker_req_line[s] : req_q;
    assign ctrl_ready[s]      = req_ready_i[s] && port_q[s] == PORT_OFFER && !port_walker_q[s];
    assign walker_ready[s]    = req_ready_i[s] && (port_walker_q[s] || streaming[s]);
    assign ctrl_done[s]       = done_i[s] && port_q[s] == PORT_FLIGHT && !port_walker_q[s];
    assign walker_req_done[s] = done_i[s] && port_q[s] == PORT_FLIGHT && port_walker_q[s];
    assign walker_job_done[s] = port_q[s] == PORT_FREE ? count_i[s] : '0;

    sol_maint_walk u_walk (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .slice_i         (slice_id_t'(s)),
        .cmd_valid_i     (walker_cmd[s]),
        .cmd_op_i        (cmd_i.op),
        .cmd_set_i       (cmd_target_i.set),
        .cmd_way_i       (cmd_target_i.way),
        .done_o          (walker_done[s]),
        .err_o           (walker_err[s]),
        .retire_start_i  (retire_start_i),
        .retired_i       (retired_i),
        .spend_i         (walk_spend_i[s]),
        .busy_o          (walker_busy[s]),
        .job_start_i     (job_start_i && slice_active[s]),
        .job_i           (job_i),
        .job_op_i        (job_op_i),
        .job_slices_i    (job_slices_i),
        .job_strict_i    (job_strict[s]),
        .job_busy_o      (walker_job_busy[s]),
        .job_err_o       (walker_job_err[s]),
        .walk_valid_o    (walk_valid_o[s]),
        .walk_o          (walk_o[s]),
        .walk_urgent_o   (walk_urgent_o[s]),
        .walk_grant_i    (walk_grant_i[s]),
        .walk_res_valid_i(walk_res_valid_i[s]),
        .walk_res_i      (walk_res_i[s]),
        .req_valid_o     (walker_req[s]),
        .req_o           (walker_req_line[s]),
        .req_ready_i     (walker_ready[s]),
        .req_done_i      (walker_req_done[s]),
        .job_done_i      (walker_job_done[s]),
        .req_err_i       (err_i[s]),
        .stream_o        (walker_stream[s])
    );

    `SOL_ASSERT(done_only_in_flight, done_i[s] |-> port_q[s] == PORT_FLIGHT || streaming[s], clk_i, rst_ni)
    `SOL_ASSERT(count_with_done, done_i[s] == (count_i[s] != '0), clk_i, rst_ni)
    `SOL_ASSERT(one_done_outside_job, done_i[s] && !walker_job_busy[s] |-> count_i[s] == 1, clk_i, rst_ni)
    `SOL_ASSERT(stream_on_free_port, walker_stream[s] |-> port_q[s] == PORT_FREE, clk_i, rst_ni)
    `SOL_ASSERT(request_held, req_valid_o[s] && !req_ready_i[s] |=> req_valid_o[s] && $stable(req_o[s]),
                clk_i, rst_ni)
  end

  `SOL_ASSERT(command_when_idle, cmd_valid_i |-> state_q == MAINT_IDLE, clk_i, rst_ni)
  `SOL_ASSERT(no_command_in_job, cmd_valid_i |-> !job_busy_o, clk_i, rst_ni)
  `SOL_ASSERT(job_when_idle, job_start_i |-> state_q == MAINT_IDLE && !job_busy_o, clk_i, rst_ni)
  `SOL_ASSERT(command_known, cmd_valid_i |-> cmd_i.op != MAINT_NONE, clk_i, rst_ni)
  `SOL_ASSERT(ready_when_sent, (req_ready_i & ~req_valid_o) == '0, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)

endmodule

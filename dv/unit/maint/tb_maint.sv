// the models index with int and read a few fields of whole operations and results
/* verilator lint_off UNUSEDSIGNAL */
module tb_maint;

  import sol_pkg::*;

  localparam int unsigned COMMANDS = 600;
  localparam int unsigned RETIRE_WALKS = 3;
  localparam int unsigned JOBS = 12;
  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam int unsigned PRINT_LIMIT = 40;
  localparam int unsigned RESULT_DELAY = 6;
  localparam int unsigned DONE_SLACK = 4;
  localparam int unsigned POINTERS = 2;

  typedef enum int {
    CMD_NONE,
    CMD_ADDRESS,
    CMD_SET_WAY
  } cmd_kind_e;

  // where a set/way command stands in its walker
  typedef enum int {
    STEP_ENTRY,
    STEP_POINTER,
    STEP_RELEASE,
    STEP_REQUEST,
    STEP_WAIT,
    STEP_FINISH
  } step_e;

  logic clk;
  logic rst_n;

  initial clk = 1'b1;
  always #5 clk = !clk;

  slice_count_e                          slices;
  logic                                  cmd_valid;
  maint_req_t                            cmd;
  logic                                  cmd_by_way;
  maint_target_t                         cmd_target;
  logic                                  done;
  logic                                  err;
  logic                                  retire_start;
  way_vec_t                              retired;
  logic                                  retire_busy;
  logic                                  job_start;
  walk_job_e                             job;
  maint_op_e                             job_op;
  slice_count_e                          job_slices;
  logic                                  job_busy;
  logic                                  job_err;
  logic         [NUM_SLICES-1:0]         req_valid;
  maint_req_t   [NUM_SLICES-1:0]         req;
  logic         [NUM_SLICES-1:0]         req_ready;
  logic         [NUM_SLICES-1:0]         slice_done;
  maint_count_t [NUM_SLICES-1:0]         slice_count;
  logic         [NUM_SLICES-1:0]         slice_lend;
  logic         [NUM_SLICES-1:0]         slice_err;
  logic         [NUM_SLICES-1:0]         walk_valid;
  tp_op_t       [NUM_SLICES-1:0]         walk;
  logic         [NUM_SLICES-1:0]         walk_urgent;
  logic         [NUM_SLICES-1:0]         walk_grant;
  logic         [NUM_SLICES-1:0]         walk_res_valid;
  tp_res_t      [NUM_SLICES-1:0]         walk_res;
  logic         [NUM_SLICES-1:0][   1:0] walk_spend;

  sol_maint dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slices_i        (slices),
      .cmd_valid_i     (cmd_valid),
      .cmd_i           (cmd),
      .cmd_by_way_i    (cmd_by_way),
      .cmd_target_i    (cmd_target),
      .done_o          (done),
      .err_o           (err),
      .retire_start_i  (retire_start),
      .retired_i       (retired),
      .retire_busy_o   (retire_busy),
      .job_start_i     (job_start),
      .job_i           (job),
      .job_op_i        (job_op),
      .job_slices_i    (job_slices),
      .job_busy_o      (job_busy),
      .job_err_o       (job_err),
      .lend_o          (slice_lend),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_ready_i     (req_ready),
      .done_i          (slice_done),
      .count_i         (slice_count),
      .err_i           (slice_err),
      .walk_valid_o    (walk_valid),
      .walk_o          (walk),
      .walk_urgent_o   (walk_urgent),
      .walk_grant_i    (walk_grant),
      .walk_res_valid_i(walk_res_valid),
      .walk_res_i      (walk_res),
      .walk_spend_i    (walk_spend)
  );

  // bookkeeping

  `include "tb_check.svh"

  function automatic line_t random_line();
    return line_t'({$urandom, $urandom});
  endfunction

  // address mapping of the interface specification
  function automatic int home_slice(line_t line, slice_count_e count);
    logic [2:0] hash;
    hash = '0;
    for (int field = 0; field < 14; field++) hash ^= line[3*field+:3];
    if (count == SLICES_4) hash[2] = 1'b0;
    if (count == SLICES_2) hash[2:1] = 2'b00;
    return int'(hash);
  endfunction

  // tag and directory contents of every slice

  bit    tag_valid  [NUM_SLICES][LLC_SETS][LLC_WAYS];
  bit    tag_quar   [NUM_SLICES][LLC_SETS][LLC_WAYS];
  bit    tag_refuse [NUM_SLICES][LLC_SETS][LLC_WAYS];
  line_t tag_line   [NUM_SLICES][LLC_SETS][LLC_WAYS];
  bit    ptr_valid  [NUM_SLICES][DIR_SETS][POINTERS];
  int    ptr_set    [NUM_SLICES][DIR_SETS][POINTERS];
  int    ptr_way    [NUM_SLICES][DIR_SETS][POINTERS];
  line_t ptr_line   [NUM_SLICES][DIR_SETS][POINTERS];
  bit    tag_reloc  [NUM_SLICES][LLC_SETS][LLC_WAYS];
  bit    tag_priv   [NUM_SLICES][LLC_SETS][LLC_WAYS];
  bit    dir_valid  [NUM_SLICES][DIR_SETS][DIR_WAYS];
  bit    dir_quar   [NUM_SLICES][DIR_SETS][DIR_WAYS];
  bit    dir_absent [NUM_SLICES][DIR_SETS][DIR_WAYS];
  line_t dir_line   [NUM_SLICES][DIR_SETS][DIR_WAYS];

  task automatic fill_slice(int s);
    for (int set = 0; set < LLC_SETS; set++) begin
      for (int way = 0; way < LLC_WAYS; way++) begin
        tag_valid[s][set][way]  = chance(60);
        tag_quar[s][set][way]   = chance(6);
        tag_refuse[s][set][way] = chance(30);
        tag_line[s][set][way]   = random_line();
        tag_line[s][set][way][LLC_SET_BITS-1:0] = LLC_SET_BITS'(set);
        tag_reloc[s][set][way]  = chance(10);
        tag_priv[s][set][way]   = chance(40);
      end
    end
    for (int row = 0; row < DIR_SETS; row++) begin
      for (int e = 0; e < DIR_WAYS; e++) begin
        dir_valid[s][row][e]  = chance(50);
        dir_quar[s][row][e]   = chance(3);
        dir_absent[s][row][e] = chance(30);
        dir_line[s][row][e]   = random_line();
        dir_line[s][row][e][DIR_SET_BITS-1:0] = DIR_SET_BITS'(row);
      end
    end
    for (int row = 0; row < DIR_SETS; row++) begin
      for (int k = 0; k < POINTERS; k++) ptr_valid[s][row][k] = 1'b0;
    end

    // relocated lines that point at quarantined ways
    for (int n = 0; n < 6; n++) begin
      int set = rand_range(0, LLC_SETS - 1);
      int way = rand_range(0, LLC_WAYS - 1);
      int row = rand_range(0, DIR_SETS - 1);
      int k = rand_range(0, POINTERS - 1);
      if (tag_quar[s][set][way]) begin
        ptr_valid[s][row][k] = 1'b1;
        ptr_set[s][row][k]   = set;
        ptr_way[s][row][k]   = way;
        ptr_line[s][row][k]  = random_line();
      end
    end
  endtask

  // a completed request removes its line unless it only cleans
  task automatic apply_request(int s, maint_req_t done_req);
    if (done_req.op == MAINT_CLEAN) return;
    for (int row = 0; row < DIR_SETS; row++) begin
      for (int e = 0; e < DIR_WAYS; e++) begin
        if (dir_valid[s][row][e] && !dir_quar[s][row][e] && dir_line[s][row][e] == done_req.line)
          dir_valid[s][row][e] = 1'b0;
      end
    end
    for (int set = 0; set < LLC_SETS; set++) begin
      for (int way = 0; way < LLC_WAYS; way++) begin
        if (tag_valid[s][set][way] && !tag_quar[s][set][way] && tag_line[s][set][way] == done_req.line)
          tag_valid[s][set][way] = 1'b0;
      end
    end
    for (int row = 0; row < DIR_SETS; row++) begin
      for (int k = 0; k < POINTERS; k++) begin
        if (ptr_valid[s][row][k] && ptr_line[s][row][k] == done_req.line) begin
          ptr_valid[s][row][k] = 1'b0;
          tag_quar[s][ptr_set[s][row][k]][ptr_way[s][row][k]] = 1'b0;
          tag_valid[s][ptr_set[s][row][k]][ptr_way[s][row][k]] = 1'b0;
        end
      end
    end
  endtask

  // tag pipeline model: a walker operation is answered RESULT_DELAY cycles after its grant

  int      result_wait [NUM_SLICES][$];
  tp_res_t result_value[NUM_SLICES][$];

  function automatic tp_res_t walk_result(int s, tp_op_t op, bit replay);
    tp_res_t result;
    int      set;
    int      way;
    int      row;
    result = '0;
    set = int'(op.set);
    way = int'(op.way);
    row = int'(op.line[DIR_SET_BITS-1:0]);
    if (replay) begin
      result.status = RES_REPLAY;
      return result;
    end
    unique case (op.walk)
      WALK_ENTRY: begin
        result.llc_hit    = tag_valid[s][set][way] && !tag_quar[s][set][way];
        result.vic_line   = tag_line[s][set][way];
        result.poison_err = tag_quar[s][set][way];
      end
      WALK_DIR: begin
        for (int e = DIR_WAYS - 1; e >= 0; e--) begin
          result.poison_err |= dir_valid[s][row][e] && dir_quar[s][row][e];
          if (e >= int'(op.dir_way) && dir_valid[s][row][e] && !dir_quar[s][row][e]) begin
            result.llc_hit  = 1'b1;
            result.dir_way  = dir_way_t'(e);
            result.vic_line = dir_line[s][row][e];
            result.absent   = dir_absent[s][row][e];
          end
        end
      end
      WALK_TAGS: begin
        for (int w = LLC_WAYS - 1; w >= 0; w--) begin
          result.poison_err |= tag_quar[s][set][w];
          if (w >= way && tag_valid[s][set][w] && !tag_quar[s][set][w] && !tag_reloc[s][set][w] &&
              !tag_priv[s][set][w]) begin
            result.llc_hit  = 1'b1;
            result.way      = way_t'(w);
            result.vic_line = tag_line[s][set][w];
          end
        end
      end
      WALK_POINTER: begin
        for (int k = POINTERS - 1; k >= 0; k--) begin
          if (ptr_valid[s][row][k] && ptr_set[s][row][k] == set && ptr_way[s][row][k] == way) begin
            result.llc_hit  = 1'b1;
            result.vic_line = ptr_line[s][row][k];
          end
        end
      end
      default: begin
        result.poison_err = tag_quar[s][set][way] && tag_refuse[s][set][way];
        if (!result.poison_err) begin
          tag_quar[s][set][way]  = 1'b0;
          tag_valid[s][set][way] = 1'b0;
        end
      end
    endcase
    return result;
  endfunction

  // internal-request port model of each slice, several requests in flight during a job

  maint_req_t port_req  [NUM_SLICES][$];
  int         port_wait [NUM_SLICES][$];
  bit         port_fault[NUM_SLICES][$];
  maint_req_t ended_req  [NUM_SLICES][$];
  bit         ended_fault[NUM_SLICES][$];

  // expected command

  cmd_kind_e  cmd_kind;
  int         cmd_slice;
  maint_op_e  cmd_op;
  line_t      cmd_line;
  int         cmd_set;
  int         cmd_way;
  step_e      step;
  step_e      step_after_request;
  int         step_row;
  line_t      expect_line;
  bit         expect_err;
  int         finish_wait;
  int         gap;
  int         commands;
  int         resets;
  int         count_kind[3];
  int         count_pointer;
  int         count_release;
  int         count_refused;
  int         count_replay;

  // retirement walk

  bit         retire_on;
  way_vec_t   retire_mask;
  int         retire_walks;
  int         retire_reads;
  int         retire_moves;
  bit         retire_last_valid[NUM_SLICES];
  line_t      retire_last_line[NUM_SLICES];
  line_t      retire_line[NUM_SLICES];
  bit         stop;

  // walker jobs

  bit         job_on;
  walk_job_e  job_kind;
  maint_op_e  job_operation;
  int         job_old_count;
  int         job_new_count;
  bit         job_strict[NUM_SLICES];
  bit         job_expect_err;
  int         job_lines[line_t];
  int         jobs_run;
  int         job_requests;
  int         job_flagged;
  bit         job_tag_pass[NUM_SLICES];
  int         job_most_reads;
  int         job_most_requests;
  bit         job_slow;

  task automatic start_command();
    cmd_kind   = chance(50) ? CMD_ADDRESS : CMD_SET_WAY;
    cmd_op     = maint_op_e'(rand_range(1, 3));
    slices     = slice_count_e'(rand_range(0, 2));
    cmd_valid  = 1'b1;
    cmd.op     = cmd_op;
    cmd.evacuate = 1'b0;
    cmd_by_way = cmd_kind == CMD_SET_WAY;
    cmd_target = '0;
    if (cmd_kind == CMD_ADDRESS) begin
      cmd_line   = random_line();
      cmd.line   = cmd_line;
      cmd_slice  = home_slice(cmd_line, slices);
      cmd_target = maint_target_t'($urandom);
      step       = STEP_REQUEST;
      expect_line = cmd_line;
    end else begin
      cmd_slice  = rand_range(0, NUM_SLICES - 1);
      cmd_set    = rand_range(0, LLC_SETS - 1);
      cmd_way    = rand_range(0, LLC_WAYS - 1);
      if (chance(30)) begin
        tag_quar[cmd_slice][cmd_set][cmd_way] = 1'b1;
        if (chance(60)) begin
          int row = rand_range(0, DIR_SETS - 1);
          ptr_valid[cmd_slice][row][0] = 1'b1;
          ptr_set[cmd_slice][row][0]   = cmd_set;
          ptr_way[cmd_slice][row][0]   = cmd_way;
          ptr_line[cmd_slice][row][0]  = random_line();
        end
      end
      cmd.line   = random_line();
      cmd_target.slice = slice_id_t'(cmd_slice);
      cmd_target.set   = set_t'(cmd_set);
      cmd_target.way   = way_t'(cmd_way);
      step       = STEP_ENTRY;
    end
    expect_err = 1'b0;
    count_kind[int'(cmd_kind)]++;
    commands++;
  endtask

  function automatic int active_count(slice_count_e count);
    return count == SLICES_2 ? 2 : count == SLICES_4 ? 4 : NUM_SLICES;
  endfunction

  function automatic bit job_acts(int s, line_t line, bit absent);
    unique case (job_kind)
      JOB_CACHE: return 1'b1;
      JOB_ABSENT: return absent;
      default: return home_slice(line, slice_count_e'(job_new_count == 8 ? 0 : job_new_count == 4 ? 1 : 2)) != s;
    endcase
  endfunction

  // every line the job must act on, and the flags its rows raise, from the model before it starts
  task automatic start_job();
    bit flagged;
    job_on        = 1'b1;
    job_kind      = walk_job_e'(rand_range(1, 3));
    job_operation = job_kind == JOB_CACHE ? maint_op_e'(rand_range(1, 3)) : MAINT_CLEAN_INVALIDATE;
    slices        = slice_count_e'(rand_range(0, 2));
    job_slices    = slice_count_e'(rand_range(0, 2));
    job_old_count = active_count(slices);
    job_new_count = active_count(job_slices);
    job_start     = 1'b1;
    job           = job_kind;
    job_op        = job_kind == JOB_CACHE ? job_operation : maint_op_e'(rand_range(0, 3));
    job_expect_err = 1'b0;
    job_lines.delete();
    for (int s = 0; s < job_old_count; s++) begin
      job_strict[s] = job_kind != JOB_FLUSH || !(s < job_new_count && job_new_count <= job_old_count);
      flagged = 1'b0;
      for (int row = 0; row < DIR_SETS; row++) begin
        for (int e = 0; e < DIR_WAYS; e++) begin
          flagged |= dir_valid[s][row][e] && dir_quar[s][row][e];
          if (dir_valid[s][row][e] && !dir_quar[s][row][e] &&
              job_acts(s, dir_line[s][row][e], dir_absent[s][row][e]))
            job_lines[dir_line[s][row][e]] = s;
        end
      end
      if (job_kind != JOB_ABSENT) begin
        for (int set = 0; set < LLC_SETS; set++) begin
          for (int way = 0; way < LLC_WAYS; way++) begin
            flagged |= tag_quar[s][set][way];
            if (tag_valid[s][set][way] && !tag_quar[s][set][way] && !tag_reloc[s][set][way] &&
                !tag_priv[s][set][way] && job_acts(s, tag_line[s][set][way], 1'b0))
              job_lines[tag_line[s][set][way]] = s;
          end
        end
      end
      if (flagged) job_flagged++;
      job_expect_err |= flagged && job_strict[s];
    end
    for (int s = 0; s < NUM_SLICES; s++) job_tag_pass[s] = 1'b0;
    job_slow = jobs_run % 3 == 1;
    jobs_run++;
  endtask

  function automatic bit walk_expected(int s, tp_op_t op);
    bit ok;
    if (job_on) begin
      return s < job_old_count && op.maint == job_operation && op.walk inside {WALK_DIR, WALK_TAGS};
    end
    if (retire_on) begin
      ok = op.walk == WALK_ENTRY && op.maint == MAINT_CLEAN && retire_mask[op.way];
      return ok;
    end
    if (cmd_kind != CMD_SET_WAY || s != cmd_slice) return 1'b0;
    ok = op.op == TP_WALK && int'(op.set) == cmd_set && int'(op.way) == cmd_way && op.maint == cmd_op;
    unique case (step)
      STEP_ENTRY: ok &= op.walk == WALK_ENTRY;
      STEP_POINTER: ok &= op.walk == WALK_POINTER && int'(op.line) == step_row;
      STEP_RELEASE: ok &= op.walk == WALK_RELEASE;
      default: ok = 1'b0;
    endcase
    return ok;
  endfunction

  // the tag pass of a slice starts only once every request of its directory pass has completed
  function automatic bit tag_pass_in_order(int s, tp_op_t op);
    if (op.walk == WALK_DIR) return !job_tag_pass[s];
    if (!job_tag_pass[s]) begin
      job_tag_pass[s] = 1'b1;
      return port_req[s].size() == 0 && result_wait[s].size() == 0;
    end
    return 1'b1;
  endfunction

  // the result the walker takes at this edge moves the command on
  task automatic take_result(int s, tp_res_t result);
    if (result.status == RES_REPLAY || job_on) return;
    if (retire_on) begin
      retire_reads++;
      if (result.llc_hit && !(retire_last_valid[s] && retire_last_line[s] == result.vic_line)) begin
        retire_line[s] = result.vic_line;
      end else begin
        retire_last_valid[s] = 1'b0;
      end
      return;
    end
    unique case (step)
      STEP_ENTRY: begin
        if (result.llc_hit) begin
          step = STEP_REQUEST;
          step_after_request = STEP_FINISH;
          expect_line = result.vic_line;
        end else if (result.poison_err && cmd_op != MAINT_CLEAN) begin
          step = STEP_POINTER;
          step_row = 0;
        end else begin
          step = STEP_FINISH;
          expect_err = result.poison_err;
          finish_wait = 0;
        end
      end
      STEP_POINTER: begin
        count_pointer++;
        if (result.llc_hit) begin
          step = STEP_REQUEST;
          step_after_request = STEP_POINTER;
          expect_line = result.vic_line;
        end else if (step_row == DIR_SETS - 1) begin
          step = STEP_RELEASE;
        end else begin
          step_row++;
        end
      end
      default: begin
        count_release++;
        if (result.poison_err) count_refused++;
        step = STEP_FINISH;
        expect_err = result.poison_err || cmd_op == MAINT_CLEAN_INVALIDATE;
        finish_wait = 0;
      end
    endcase
  endtask

  function automatic bit request_expected(int s, maint_req_t offered);
    if (job_on) begin
      return offered.op == job_operation && !offered.evacuate && job_lines.exists(offered.line) &&
          job_lines[offered.line] == s;
    end
    if (retire_on) begin
      return offered.op == MAINT_CLEAN_INVALIDATE && offered.evacuate && offered.line == retire_line[s];
    end
    return cmd_kind != CMD_NONE && step == STEP_REQUEST && s == cmd_slice && offered.op == cmd_op &&
        !offered.evacuate && offered.line == expect_line;
  endfunction

  task automatic request_done(int s, maint_req_t done_req, bit fault);
    apply_request(s, done_req);
    if (job_on) begin
      job_expect_err |= fault;
      return;
    end
    if (retire_on) begin
      retire_moves++;
      retire_last_valid[s] = 1'b1;
      retire_last_line[s]  = done_req.line;
      return;
    end
    if (cmd_kind == CMD_ADDRESS) begin
      step = STEP_FINISH;
      expect_err = fault;
      finish_wait = 0;
    end else if (step_after_request == STEP_FINISH) begin
      step = STEP_FINISH;
      expect_err = fault;
      finish_wait = 0;
    end else begin
      step = STEP_POINTER;
    end
  endtask

  task automatic env_reset();
    cmd_valid    = 1'b0;
    cmd          = '0;
    cmd_by_way   = 1'b0;
    cmd_target   = '0;
    retire_start = 1'b0;
    retired      = '0;
    job_start    = 1'b0;
    job_on       = 1'b0;
    job          = JOB_NONE;
    job_op       = MAINT_NONE;
    job_slices   = SLICES_8;
    req_ready    = '0;
    slice_done   = '0;
    slice_count  = '0;
    slice_err    = '0;
    walk_grant   = '0;
    walk_res_valid = '0;
    walk_res     = '0;
    walk_spend   = '0;
    cmd_kind     = CMD_NONE;
    retire_on    = 1'b0;
    gap          = rand_range(1, 4);
    for (int s = 0; s < NUM_SLICES; s++) begin
      result_wait[s].delete();
      result_value[s].delete();
      port_req[s].delete();
      port_wait[s].delete();
      port_fault[s].delete();
      retire_last_valid[s] = 1'b0;
    end
  endtask

  // one cycle: inputs from the state-driven outputs, then every output of the cycle is checked
  task automatic cycle_step();
    bit start_retire;

    cmd_valid    = 1'b0;
    retire_start = 1'b0;
    job_start    = 1'b0;
    walk_res_valid = '0;
    slice_done   = '0;
    slice_count  = '0;
    slice_err    = '0;
    walk_spend   = '0;
    start_retire = 1'b0;

    if (cmd_kind == CMD_NONE && !retire_on && !job_on) begin
      if (gap > 0) begin
        gap--;
      end else if (commands == COMMANDS && retire_walks == RETIRE_WALKS && jobs_run == JOBS) begin
        stop = 1'b1;
      end else if (commands * JOBS >= (jobs_run + 1) * COMMANDS) begin
        start_job();
      end else if (commands * RETIRE_WALKS >= (retire_walks + 1) * COMMANDS) begin
        start_retire = 1'b1;
      end else begin
        start_command();
      end
    end

    if (start_retire) begin
      retire_on    = 1'b1;
      retire_mask  = LLC_WAYS'($urandom) & LLC_WAYS'($urandom);
      if (retire_mask == '0) retire_mask[rand_range(0, LLC_WAYS - 1)] = 1'b1;
      retire_start = 1'b1;
      retired      = retire_mask;
      retire_walks++;
      for (int s = 0; s < NUM_SLICES; s++) retire_last_valid[s] = 1'b0;
    end

    for (int s = 0; s < NUM_SLICES; s++) begin
      walk_grant[s] = walk_valid[s] && chance(walk_urgent[s] ? 100 : 40);
      walk_spend[s] = 2'(walk_grant[s]);
      foreach (result_wait[s][k]) result_wait[s][k]--;
      if (result_wait[s].size() > 0 && result_wait[s][0] == 0) begin
        walk_res_valid[s] = 1'b1;
        walk_res[s]       = result_value[s].pop_front();
        void'(result_wait[s].pop_front());
      end

      req_ready[s] = req_valid[s] && chance(50);
      ended_req[s].delete();
      ended_fault[s].delete();
      for (int k = port_req[s].size() - 1; k >= 0; k--) begin
        if (port_wait[s][k] > 0) begin
          port_wait[s][k]--;
        end else begin
          ended_req[s].push_front(port_req[s][k]);
          ended_fault[s].push_front(port_fault[s][k]);
          slice_err[s] |= port_fault[s][k];
          port_req[s].delete(k);
          port_wait[s].delete(k);
          port_fault[s].delete(k);
        end
      end
      slice_done[s]  = ended_req[s].size() > 0;
      slice_count[s] = maint_count_t'(ended_req[s].size());
    end

    #1;

    // checks of the cycle, then the model takes the edge
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (walk_grant[s]) begin
        tp_res_t result;
        check(walk_expected(s, walk[s]), $sformatf("slice %0d walk op mode %s set %0d way %0d row %0d op %s unexpected",
                                                   s, walk[s].walk.name(), walk[s].set, walk[s].way,
                                                   walk[s].line[DIR_SET_BITS-1:0], walk[s].maint.name()));
        check(!job_on || tag_pass_in_order(s, walk[s]), $sformatf("slice %0d %s read before the directory pass has completed",
                                                                   s, walk[s].walk.name()));
        result = walk_result(s, walk[s], chance(10));
        result_wait[s].push_back(RESULT_DELAY);
        result_value[s].push_back(result);
        if (result.status == RES_REPLAY) count_replay++;
        if (job_on && result_wait[s].size() > job_most_reads) job_most_reads = result_wait[s].size();
      end
      if (walk_res_valid[s]) take_result(s, walk_res[s]);

      if (req_ready[s]) begin
        check(request_expected(s, req[s]), $sformatf("slice %0d request %s line %h evacuate %0b unexpected",
                                                     s, req[s].op.name(), req[s].line, req[s].evacuate));
        check(job_on || port_req[s].size() == 0, "request while the port is in flight");
        check(port_req[s].size() < GENERAL_TRACKERS, "more job requests in flight than general trackers");
        check(slice_lend[s] == (job_on && s < job_old_count), "trackers lent outside a job");
        port_req[s].push_back(req[s]);
        port_wait[s].push_back(!job_on ? rand_range(0, 12) : job_slow ? rand_range(100, 400) : rand_range(0, 60));
        port_fault[s].push_back(req[s].op != MAINT_INVALIDATE && chance(job_on ? 3 : 25));
        if (job_on && port_req[s].size() > job_most_requests) job_most_requests = port_req[s].size();
        if (!retire_on && !job_on) step = STEP_WAIT;
        if (job_on && job_lines.exists(req[s].line)) begin
          job_lines.delete(req[s].line);
          job_requests++;
        end
      end
      foreach (ended_req[s][k]) request_done(s, ended_req[s][k], ended_fault[s][k]);
    end

    if (cmd_kind != CMD_NONE) begin
      if (done) begin
        check(step == STEP_FINISH, $sformatf("done in step %s", step.name()));
        check(err == expect_err, $sformatf("error flag %0b, expected %0b", err, expect_err));
        cmd_kind = CMD_NONE;
        gap      = rand_range(1, 6);
      end else if (step == STEP_FINISH) begin
        finish_wait++;
        check(finish_wait <= DONE_SLACK, "done late");
        if (finish_wait > DONE_SLACK) begin
          cmd_kind = CMD_NONE;
          gap = 8;
        end
      end
    end else begin
      check(!done, "done without a command");
    end

    if (job_on) begin
      check(!done, "done during a job");
      if (!job_start && !job_busy) begin
        check(job_lines.num() == 0, $sformatf("%0d lines not served by the job", job_lines.num()));
        check(job_err == job_expect_err, $sformatf("job error %0b, expected %0b", job_err, job_expect_err));
        job_on = 1'b0;
        gap = rand_range(1, 6);
        for (int s = 0; s < NUM_SLICES; s++) fill_slice(s);
      end
    end

    if (retire_on) begin
      check(!done, "done during a retirement walk");
      if (!retire_busy) begin
        bit left = 1'b0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int set = 0; set < LLC_SETS; set++) begin
            for (int way = 0; way < LLC_WAYS; way++) begin
              left |= retire_mask[way] && tag_valid[s][set][way] && !tag_quar[s][set][way];
            end
          end
        end
        check(!left, "retired ways still hold lines after the walk");
        retire_on = 1'b0;
        gap = rand_range(1, 6);
        for (int s = 0; s < NUM_SLICES; s++) fill_slice(s);
      end
    end
  endtask

  task automatic pulse_reset();
    rst_n = 1'b0;
    env_reset();
    @(negedge clk);
    rst_n = 1'b1;
    resets++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    slices = SLICES_8;
    env_reset();
    for (int s = 0; s < NUM_SLICES; s++) fill_slice(s);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (!stop && cycle < CYCLE_LIMIT) begin
      @(negedge clk);
      cycle++;
      if (cmd_kind != CMD_NONE && chance(1) && resets < 12 && !retire_on) begin
        pulse_reset();
        continue;
      end
      cycle_step();
    end

    check(cycle < CYCLE_LIMIT, "watchdog");
    check(count_kind[int'(CMD_ADDRESS)] > 100 && count_kind[int'(CMD_SET_WAY)] > 100, "coverage: both command kinds");
    check(count_pointer > 20 && count_release > 10 && count_refused > 2, "coverage: quarantined ways");
    check(count_replay > 10 && resets > 3, "coverage: replays and resets");
    check(retire_moves > 50, "coverage: evacuations");
    check(jobs_run == JOBS && job_requests > 200 && job_flagged > 0, "coverage: walker jobs");
    check(job_most_reads > 1 && job_most_requests == GENERAL_TRACKERS, "coverage: job reads and requests in flight together");
    $display("seed %0d: %0d commands (%0d by address, %0d by set and way), %0d pointer reads, %0d releases (%0d refused), %0d replays, %0d resets, %0d retirement walks with %0d reads and %0d evacuations",
             seed, commands, count_kind[int'(CMD_ADDRESS)], count_kind[int'(CMD_SET_WAY)], count_pointer,
             count_release, count_refused, count_replay, resets, retire_walks, retire_reads, retire_moves);
    $display("seed %0d: %0d walker jobs with %0d requests, %0d slices with flagged rows, at most %0d reads and %0d requests in flight in a slice",
             seed, jobs_run, job_requests, job_flagged, job_most_reads, job_most_requests);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

package sol_tb_pkg;
  import sol_pkg::*;

  localparam int unsigned LINE_BITS = BEATS * BEAT_W;
  localparam int unsigned LINE_WORDS = BEATS * WORDS;
  localparam int unsigned TAG_ROWS = LLC_SETS / BANKS;
  localparam int unsigned DIR_ROWS = DIR_SETS / BANKS;
  localparam int unsigned DATA_ROWS = TAG_ROWS * LLC_WAYS * BEATS;
  localparam int unsigned CORE_LINES = 32;
  localparam int unsigned MAX_TXN = 1 << TXN_W;

  localparam int unsigned BD_W = TAG_ROW_W > DIR_ROW_W ? (TAG_ROW_W > DATA_ROW_W ? TAG_ROW_W : DATA_ROW_W) :
                                 (DIR_ROW_W > DATA_ROW_W ? DIR_ROW_W : DATA_ROW_W);

  typedef enum int {
    ARRAY_TAG,
    ARRAY_DIR,
    ARRAY_DATA
  } array_e;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_WORDS-1:0] line_poison_t;

  typedef enum logic [1:0] {
    MESI_I,
    MESI_S,
    MESI_E,
    MESI_M
  } mesi_e;

  // run bookkeeping
  int unsigned seed = 1;
  longint unsigned cycle;
  longint unsigned first_ready[NUM_CORES];
  longint unsigned checks_passed;
  longint unsigned checks_failed;
  int unsigned fail_print_limit = 60;
  bit verbose;
  bit trace_on;
  line_t trace_line;

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void fail(string msg);
    checks_failed++;
    if (checks_failed <= 64'(fail_print_limit)) $display("FAIL cycle %0d: %s", cycle, msg);
    if (checks_failed == 64'(fail_print_limit)) $display("FAIL further failures are counted, not printed");
  endfunction

  function automatic void check(bit cond, string msg);
    if (cond) pass();
    else fail(msg);
  endfunction

  function automatic void note(string msg);
    $display("cycle %0d: %s", cycle, msg);
  endfunction

  // memory contents after reset, derived from the address
  function automatic logic [WORD_W-1:0] init_word(line_t line, int unsigned word);
    return {4'hA, 4'(word), 14'h0, line};
  endfunction

  function automatic line_data_t init_line(line_t line);
    line_data_t data;
    for (int unsigned k = 0; k < LINE_WORDS; k++) data[k*WORD_W+:WORD_W] = init_word(line, k);
    return data;
  endfunction

  // a store writes a word that names the core and its store count
  function automatic logic [WORD_W-1:0] store_word(int unsigned core, longint unsigned count);
    return {8'h5C, 8'(core), 48'(count)};
  endfunction

  function automatic string hex_line(line_t line);
    return $sformatf("line 0x%011h (pa 0x%012h)", line, {line, 6'b0});
  endfunction

  // line address helpers for directed cases
  // active slice count as the testbench last saw it committed
  slice_count_e active_slices = SLICES_8;

  function automatic int unsigned active_slice_count();
    case (active_slices)
      SLICES_4: return 4;
      SLICES_2: return 2;
      default: return NUM_SLICES;
    endcase
  endfunction

  function automatic line_t make_line(int unsigned slice, int unsigned set, int unsigned index,
                                      int unsigned region = 1);
    int unsigned found;
    line_t line;
    found = 0;
    for (int unsigned upper = 0; upper < 1 << 20; upper++) begin
      line = '0;
      line[LLC_SET_BITS-1:0] = set_t'(set);
      line[LINE_W-1:LLC_SET_BITS] = (LLC_TAG_W'(region) << 20) | LLC_TAG_W'(upper);
      if (slice_hash(line, active_slices) == slice_id_t'(slice)) begin
        if (found == index) return line;
        found++;
      end
    end
    return '0;
  endfunction

  function automatic int unsigned home_slice(line_t line);
    return int'(slice_hash(line, active_slices));
  endfunction

  // memory image shared by all AXI ports
  class sol_mem_image;
    line_data_t data[line_t];
    line_poison_t poison[line_t];
    int unsigned writes_pending[line_t];

    function line_data_t read_data(line_t line);
      if (data.exists(line)) return data[line];
      return init_line(line);
    endfunction

    function line_poison_t read_poison(line_t line);
      if (poison.exists(line)) return poison[line];
      return '0;
    endfunction

    function void write(line_t line, line_data_t value, line_poison_t bad);
      data[line] = value;
      poison[line] = bad;
    endfunction

    function void reset();
      data.delete();
      poison.delete();
      writes_pending.delete();
    endfunction
  endclass

  // memory model settings
  class sol_mem_ctl;
    int unsigned rd_lat_min = 20;
    int unsigned rd_lat_max = 60;
    int unsigned wr_lat_min = 20;
    int unsigned wr_lat_max = 60;
    int unsigned ready_pct = 80;
    int unsigned valid_pct = 80;
    int unsigned err_rate_permille;
    int unsigned wr_lat_line[line_t];
    logic [1:0] rd_err[line_t];
    logic [1:0] wr_err[line_t];
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned slice_reads[NUM_SLICES];
    longint unsigned slice_writes[NUM_SLICES];
    longint unsigned slice_write_responses[NUM_SLICES];
    int unsigned line_reads[line_t];
    longint unsigned read_errors;
    longint unsigned write_errors;
    line_t write_error_lines[$];
    int unsigned outstanding;

    function void fixed_latency(int unsigned cycles);
      rd_lat_min = cycles;
      rd_lat_max = cycles;
      wr_lat_min = cycles;
      wr_lat_max = cycles;
    endfunction

    function int unsigned write_latency(line_t line);
      if (wr_lat_line.exists(line)) return wr_lat_line[line];
      if (wr_lat_max <= wr_lat_min) return wr_lat_min;
      return $urandom_range(wr_lat_max, wr_lat_min);
    endfunction

    // worst address-to-last-beat time, queueing behind 48 reads with stall runs of 3 included
    function int unsigned worst_time();
      int unsigned lat;
      lat = rd_lat_max > wr_lat_max ? rd_lat_max : wr_lat_max;
      foreach (wr_lat_line[line]) if (wr_lat_line[line] > lat) lat = wr_lat_line[line];
      return lat + 4 * 2 * TRACKERS + 8;
    endfunction
  endclass

  typedef enum int {
    CMD_LOAD,
    CMD_STORE,
    CMD_READ_SHARED,
    CMD_READ_UNIQUE,
    CMD_UPGRADE,
    CMD_EVICT,
    CMD_FLUSH,
    CMD_WAIT
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e kind;
    line_t     line;
    bit        store_after;
    int        cycles;
  } core_cmd_t;

  // per-core traffic and backpressure settings, commands and statistics
  class sol_core_ctl;
    int unsigned core;

    bit random_on;
    int unsigned issue_pct = 50;
    int unsigned w_load = 50;
    int unsigned w_store = 30;
    int unsigned w_evict = 20;
    int unsigned max_outstanding = 8;
    line_t footprint[$];
    bit stream_on;
    line_t stream_next;
    int unsigned stream_step = 1;
    bit stream_dirty;
    bit stream_writeback_at_grant;

    int unsigned req_valid_pct = 100;
    int unsigned wdata_valid_pct = 100;
    int unsigned rsp_ready_pct = 100;
    int unsigned rdata_ready_pct = 100;
    int unsigned snp_ready_pct = 100;
    int unsigned stall_low;
    int unsigned stall_high;
    bit rsp_hold;
    int unsigned rsp_hold_limit;
    int unsigned snp_delay_min;
    int unsigned snp_delay_max;

    bit allow_unheld_snoop;
    bit req_gate;
    part_t part;

    // kept lines and their release cycles
    int unsigned keep_pct;
    int unsigned keep_max = 8;
    int unsigned keep_min_cycles = 1000;
    int unsigned keep_max_cycles = 4000;
    longint unsigned keep_until[line_t];

    core_cmd_t cmd_q[$];

    int unsigned outstanding;
    bit busy;
    longint unsigned requests;
    longint unsigned lines_received;
    longint unsigned read_latency_sum;
    longint unsigned hits_local;
    longint unsigned stores;
    longint unsigned snoops;
    longint unsigned errors_seen;
    longint unsigned poison_seen;
    longint unsigned first_beat_latency_max;
    longint unsigned last_first_beat_latency;
    longint unsigned max_hold;
    longint unsigned req_ready_first_cycle;

    function new(int unsigned index);
      core = index;
    endfunction

    function void push(cmd_kind_e kind, line_t line, bit store_after = 1'b0);
      core_cmd_t cmd;
      cmd.kind = kind;
      cmd.line = line;
      cmd.store_after = store_after;
      cmd.cycles = 0;
      cmd_q.push_back(cmd);
    endfunction

    function void push_wait(int cycles);
      core_cmd_t cmd;
      cmd.kind = CMD_WAIT;
      cmd.line = '0;
      cmd.store_after = 1'b0;
      cmd.cycles = cycles;
      cmd_q.push_back(cmd);
    endfunction

    function bit idle();
      return !busy && cmd_q.size() == 0;
    endfunction

    // worst snoop answer and response acceptance times for the completion bound
    function int unsigned worst_snoop();
      return snp_delay_max + stall_low + 4 * (MAX_TXN + 8) + 64;
    endfunction

    function int unsigned worst_accept();
      return stall_low + rsp_hold_limit + 32;
    endfunction
  endclass

  typedef sol_core_ctl core_ctl_array_t[NUM_CORES];

  function automatic core_ctl_array_t make_core_ctls();
    core_ctl_array_t ctls;
    for (int unsigned c = 0; c < NUM_CORES; c++) ctls[c] = new(c);
    return ctls;
  endfunction

  sol_mem_image mem_image = new();
  sol_mem_ctl mem_ctl = new();
  sol_core_ctl core_ctl[NUM_CORES] = make_core_ctls();

  // S, the worst snoop time of any core
  function automatic longint unsigned worst_snoop_time();
    longint unsigned worst_s;
    worst_s = 0;
    for (int c = 0; c < NUM_CORES; c++)
      if (64'(core_ctl[c].worst_snoop()) > worst_s) worst_s = 64'(core_ctl[c].worst_snoop());
    return worst_s;
  endfunction

  // completion bound of the interface specification
  function automatic longint unsigned completion_bound();
    longint unsigned worst_r;
    worst_r = 0;
    for (int c = 0; c < NUM_CORES; c++)
      if (64'(core_ctl[c].worst_accept()) > worst_r) worst_r = 64'(core_ctl[c].worst_accept());
    return 32 * (2 * 64'(mem_ctl.worst_time()) + worst_snoop_time() + worst_r + 128);
  endfunction

  // T = 2M + S + 128, the bound of one internal request
  function automatic longint unsigned request_bound();
    return 2 * 64'(mem_ctl.worst_time()) + worst_snoop_time() + 128;
  endfunction

  // set/way command, from the write of MAINT_CMD to DONE
  function automatic longint unsigned set_way_bound(bit way_release, int unsigned pointers = 0,
                                                    int unsigned tagless = 0);
    longint unsigned bound;
    bound = 2 * completion_bound() + 40;
    if (!way_release) return bound;

    // pointer walk of every directory row of the slice
    bound += 33 * 64'(DIR_SETS);
    bound += 64'(pointers) * (request_bound() + 33);
    bound += 64'(tagless) * (33 + request_bound());
    return bound;
  endfunction

  // 2B + 2M + J + 64, with J the duration of one walker job at one request in flight per slice
  function automatic longint unsigned full_quiesce_bound();
    longint unsigned rows;
    longint unsigned job;
    rows = 64'(LLC_SETS + DIR_SETS);
    job = 33 * 17 * rows + 16 * rows * request_bound();
    return 2 * completion_bound() + 2 * 64'(mem_ctl.worst_time()) + job + 64;
  endfunction

  // A window gives the transactions that meet it a longer bound. It closes at the status read
  // that shows its end, and a transaction sent up to that read has met it.
  class sol_window;
    bit open;
    bit seen;
    longint unsigned end_cycle;

    function void start();
      open = 1'b1;
    endfunction

    function void finish();
      if (!open) return;
      open = 1'b0;
      seen = 1'b1;
      end_cycle = cycle;
    endfunction

    function bit met(longint unsigned sent);
      return open || (seen && end_cycle >= sent);
    endfunction
  endclass

  // from the write that starts a full quiesce to the status read that shows its end
  sol_window full_quiesce = new();

  // from the write of COMMIT to the status read that shows RETIRE_BUSY clear
  sol_window retire_walk = new();

  // from the write of COMMIT to the status read that shows COMMIT_BUSY clear
  sol_window commit = new();

  // move-on term of a read, 47P or S by policy
  longint unsigned move_on_term;

  // longest transaction
  longint unsigned longest_took;
  longint unsigned longest_bound;
  string longest_what;

  // P, one job of a relocating slot, and P + 9L when it meets a retirement walk
  function automatic longint unsigned slot_job(int unsigned reloc_limit, bit walk = 1'b0);
    longint unsigned job;
    job = 30 + 9 * (64'(reloc_limit == 0 ? 1 : reloc_limit) + 64'(TRACKERS) + 2);
    return walk ? job + 9 * 64'(LLC_SETS) : job;
  endfunction

  // P_max = P + B + 2M + 9 (2T + 3), the stated bound of one job of a relocating slot, and 9L
  // more for each commit of RETIRE that the job meets
  function automatic longint unsigned slot_job_max(int unsigned reloc_limit, int unsigned retire_commits = 0);
    longint unsigned job;
    job = slot_job(reloc_limit) + completion_bound() + 2 * 64'(mem_ctl.worst_time()) + 9 * (2 * 64'(TRACKERS) + 3);
    return job + 9 * 64'(LLC_SETS) * 64'(retire_commits);
  endfunction

  // The bound of a transaction sent at start, B + T while a retirement walk runs. The terms of
  // a retirement walk, a commit and a move-on add up when a transaction meets several.
  function automatic longint unsigned transaction_bound(longint unsigned start, bit read = 1'b1);
    longint unsigned bound;
    if (full_quiesce.met(start)) return full_quiesce_bound();
    bound = completion_bound();
    if (retire_walk.met(start)) bound += request_bound();
    if (commit.met(start)) bound += 64;
    if (read) bound += move_on_term;
    return bound;
  endfunction

endpackage

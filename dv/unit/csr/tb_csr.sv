module tb_csr;
  import sol_pkg::*;

  // register header, exported by sol_llc_regs_dpi.c
  import "DPI-C" function longint sol_hdr_const(input string name);
  import "DPI-C" function int sol_hdr_const_count();
  import "DPI-C" function string sol_hdr_const_name(input int index);
  import "DPI-C" function longint sol_hdr_part_mask_offset(input int partition);
  import "DPI-C" function longint sol_hdr_active_part_mask_offset(input int partition);
  import "DPI-C" function longint sol_hdr_counter_offset(
    input int slice,
    input int counter
  );
  import "DPI-C" function int sol_hdr_reg_count();
  import "DPI-C" function string sol_hdr_reg_name(input int index);
  import "DPI-C" function longint sol_hdr_reg_offset(input int index);
  import "DPI-C" function longint sol_hdr_reg_reset(input int index);
  import "DPI-C" function longint sol_hdr_reg_read_mask(input int index);
  import "DPI-C" function longint sol_hdr_reg_write_mask(input int index);
  import "DPI-C" function int sol_hdr_reg_access(input int index);
  import "DPI-C" function void sol_tb_exit(input int code);

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_WO = 2;
  localparam int ACCESS_W1C = 3;
  localparam int COUNTERS = 6;
  localparam int ADDR_SPACE = 4096;
  localparam int MAX_WAITS = 16;
  localparam int EVENT_W = $bits(slc_event_t);

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  logic                                           clk;
  logic                                           rst_n;
  logic                                           psel;
  logic                                           penable;
  logic                                           pwrite;
  addr_t                                          paddr;
  data_t                                          pwdata;
  logic       [APB_DATA_W/8-1:0]                  pstrb;
  logic       [             2:0]                  pprot;
  logic                                           pready;
  data_t                                          prdata;
  logic                                           pslverr;
  cfg_t                                           cfg;
  logic                                           quiesce;
  logic       [  NUM_SLICES-1:0]                  slice_idle;
  logic       [  NUM_SLICES-1:0]                  slice_init_done;
  slc_event_t [  NUM_SLICES-1:0]                  slice_event;
  err_rec_t   [  NUM_SLICES-1:0][ERR_SOURCES-1:0] slice_err;
  logic                                           irq;
  logic                                           maint_cmd_valid;
  maint_req_t                                     maint_cmd;
  logic                                           maint_by_way;
  logic                                           retire_start;
  maint_target_t                                  maint_target;
  logic                                           maint_done;
  logic                                           maint_err;
  logic                                           full_req;
  quiesce_jobs_t                                  full_jobs;
  logic                                           full_ready;
  logic                                           full_err;
  logic       [  NUM_SLICES-1:0]                  slice_marked;
  logic       [  NUM_SLICES-1:0]                  slice_relocating;

  sol_csr u_csr (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .apb_psel_i         (psel),
      .apb_penable_i      (penable),
      .apb_pwrite_i       (pwrite),
      .apb_paddr_i        (paddr),
      .apb_pwdata_i       (pwdata),
      .apb_pstrb_i        (pstrb),
      .apb_pprot_i        (pprot),
      .apb_pready_o       (pready),
      .apb_prdata_o       (prdata),
      .apb_pslverr_o      (pslverr),
      .cfg_o              (cfg),
      .quiesce_o          (quiesce),
      .slice_idle_i       (slice_idle),
      .full_req_o         (full_req),
      .full_jobs_o        (full_jobs),
      .full_ready_i       (full_ready),
      .full_err_i         (full_err),
      .slice_marked_i     (slice_marked),
      .slice_relocating_i (slice_relocating),
      .slice_init_done_i  (slice_init_done),
      .maint_cmd_valid_o  (maint_cmd_valid),
      .maint_cmd_o        (maint_cmd),
      .maint_by_way_o     (maint_by_way),
      .maint_target_o     (maint_target),
      .maint_done_i       (maint_done),
      .maint_err_i        (maint_err),
      .retire_start_o     (retire_start),
      .retire_busy_i      (1'b0),
      .slice_event_i      (slice_event),
      .slice_err_i        (slice_err),
      .irq_o              (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // header lookups
  function automatic data_t hdr(string name);
    longint value;
    value = sol_hdr_const(name);
    if (value < 0) begin
      failed++;
      $display("FAIL: the header has no %s", name);
      return '0;
    end
    return data_t'(value);
  endfunction

  function automatic int shift_of(data_t mask);
    for (int bit_index = 0; bit_index < APB_DATA_W; bit_index++) begin
      if (mask[bit_index]) return bit_index;
    end
    return 0;
  endfunction

  function automatic data_t field(string prefix, data_t value);
    data_t mask;
    mask = hdr({prefix, "_MASK"});
    check(shift_of(mask) == int'(hdr({prefix, "_SHIFT"})), {prefix, " shift matches its mask"});
    return (value << shift_of(mask)) & mask;
  endfunction

  function automatic data_t get_field(string prefix, data_t value);
    data_t mask;
    mask = hdr({prefix, "_MASK"});
    return (value & mask) >> shift_of(mask);
  endfunction

  // apb master
  task automatic apb_access(input bit write, input addr_t addr, input data_t wdata,
                            input logic [APB_DATA_W/8-1:0] strb, output data_t rdata,
                            output logic err, output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : '0;
    pstrb = write ? strb : '0;
    pprot = 3'($urandom_range(0, 7));
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready && waits < MAX_WAITS) begin
      @(negedge clk);
      waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input addr_t addr, input data_t data, input string what);
    data_t rdata;
    logic  err;
    int    waits;
    apb_access(1'b1, addr, data, '1, rdata, err, waits);
    check(!err && waits == 0 && rdata == '0, $sformatf(
          "write %s (0x%03h) completes at once without error", what, addr));
  endtask

  task automatic reg_read(input addr_t addr, output data_t data, input string what);
    logic err;
    int   waits;
    apb_access(1'b0, addr, '0, '0, data, err, waits);
    check(!err && waits == 0, $sformatf(
          "read %s (0x%03h) completes at once without error", what, addr));
  endtask

  task automatic expect_read(input addr_t addr, input data_t expected, input string what);
    data_t data;
    reg_read(addr, data, what);
    check(data == expected, $sformatf(
          "%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic expect_error(input bit write, input addr_t addr, input data_t data,
                              input logic [APB_DATA_W/8-1:0] strb, input string what);
    data_t rdata;
    logic  err;
    int    waits;
    apb_access(write, addr, data, strb, rdata, err, waits);
    check(err && waits == 0 && rdata == '0, $sformatf(
          "%s at 0x%03h completes with PSLVERR (err %0b, waits %0d, rdata 0x%08h)",
          what,
          addr,
          err,
          waits,
          rdata
          ));
  endtask

  task automatic idle_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // frequently used offsets
  addr_t a_status;
  addr_t a_cfg;
  addr_t a_retire;
  addr_t a_reloc_limit;
  addr_t a_snoop_timeout;
  addr_t a_commit;
  addr_t a_active_cfg;
  addr_t a_active_retire;
  addr_t a_irq_status;
  addr_t a_irq_enable;
  addr_t a_err_status;
  addr_t a_err_count;
  addr_t a_err_info;
  addr_t a_err_set;
  addr_t a_err_addr_lo;
  addr_t a_err_addr_hi;
  addr_t a_counter_ctrl;

  function automatic addr_t a_part(int partition);
    return addr_t'(sol_hdr_part_mask_offset(partition));
  endfunction

  function automatic addr_t a_active_part(int partition);
    return addr_t'(sol_hdr_active_part_mask_offset(partition));
  endfunction

  function automatic addr_t a_counter(int slice, int counter);
    return addr_t'(sol_hdr_counter_offset(slice, counter));
  endfunction

  // expected reset value, with the set-bits field of the build actually compiled
  function automatic data_t reset_value(int index);
    data_t value;
    value = data_t'(sol_hdr_reg_reset(index));
    if (addr_t'(sol_hdr_reg_offset(index)) == addr_t'(hdr("SOL_LLC_PARAMS_OFFSET"))) begin
      value = (value & ~hdr("SOL_LLC_PARAMS_SET_BITS_MASK")) |
          field("SOL_LLC_PARAMS_SET_BITS", LLC_SET_BITS);
    end
    return value;
  endfunction

  function automatic int reg_index(addr_t addr);
    for (int index = 0; index < sol_hdr_reg_count(); index++) begin
      if (addr_t'(sol_hdr_reg_offset(index)) == addr) return index;
    end
    return -1;
  endfunction

  // commit monitor
  // sampled at the rising edge, so every value belongs to the cycle that edge ends. The active
  // fields of cfg_o may change only in the cycle after a load, and a load happens in the first
  // cycle from the second quiesce cycle on in which every slice is idle.
  function automatic cfg_t active_of(cfg_t value);
    cfg_t active;
    active = value;
    active.reloc_limit = '0;
    active.snoop_timeout = '0;
    return active;
  endfunction

  // maintenance commands handed to the controller
  int         maint_cmds;
  /* verilator lint_off UNUSEDSIGNAL */
  maint_req_t maint_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic maint_last_by_way;
  maint_target_t maint_last_target;

  // walk starts after commits that add retired ways
  int retire_starts;

  initial begin
    maint_cmds = 0;
    retire_starts = 0;
    forever begin
      @(posedge clk);
      if (rst_n && retire_start) begin
        retire_starts++;
      end
      if (rst_n && maint_cmd_valid) begin
        maint_cmds++;
        maint_last = maint_cmd;
        maint_last_by_way = maint_by_way;
        maint_last_target = maint_target;
      end
    end
  end

  cfg_t active_prev;
  logic quiesce_prev;
  logic idle_prev;
  int   quiesce_run;
  int   monitor_errors;
  int   loads_seen;
  int   commits_seen;

  initial begin
    monitor_errors = 0;
    loads_seen = 0;
    commits_seen = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        active_prev  = active_of(cfg);
        quiesce_prev = 1'b0;
        idle_prev    = 1'b0;
        quiesce_run  = 0;
        continue;
      end
      if (active_of(cfg) != active_prev) begin
        loads_seen++;
        if (!(quiesce_prev && idle_prev && quiesce_run >= 2 && !quiesce)) begin
          monitor_errors++;
          $display("FAIL at %0t: active configuration changed outside a load", $time);
        end
      end
      if (quiesce_prev && !quiesce) begin
        commits_seen++;
        if (!(idle_prev && quiesce_run >= 2)) begin
          monitor_errors++;
          $display("FAIL at %0t: quiesce fell before the slices were idle", $time);
        end
      end
      if (quiesce_prev && idle_prev && quiesce_run >= 2 && quiesce) begin
        monitor_errors++;
        $display("FAIL at %0t: commit not loaded although every slice was idle", $time);
      end
      active_prev  = active_of(cfg);
      quiesce_prev = quiesce;
      idle_prev    = &slice_idle;
      quiesce_run  = quiesce ? quiesce_run + 1 : 0;
    end
  end

  // full quiesce unit
  // In automatic mode the model reports the cache quiesced a few cycles after the request, and it
  // withdraws the report in the cycle after the request falls, as the unit leaves its ready state.
  logic full_auto;
  int   full_delay;
  int   full_run;
  int   full_reqs;
  logic full_req_prev;
  quiesce_jobs_t full_last;

  initial begin
    full_ready = 1'b0;
    full_err = 1'b0;
    full_auto = 1'b1;
    full_delay = 5;
    full_run = 0;
    full_reqs = 0;
    full_req_prev = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        full_ready <= 1'b0;
        full_run = 0;
        full_req_prev = 1'b0;
        continue;
      end
      if (full_req && !full_req_prev) begin
        full_reqs++;
        full_last = full_jobs;
      end
      if (full_req_prev && full_req && full_jobs != full_last) begin
        monitor_errors++;
        $display("FAIL at %0t: the jobs changed under a full quiesce request", $time);
      end
      if (full_req && !full_ready && quiesce && (full_jobs.absent || full_jobs.flush)) begin
        monitor_errors++;
        $display("FAIL at %0t: pipeline quiesce raised before the full quiesce", $time);
      end
      full_run = full_req ? full_run + 1 : 0;
      if (!full_req) begin
        full_ready <= 1'b0;
      end else if (full_auto && full_run >= full_delay) begin
        full_ready <= 1'b1;
      end
      full_req_prev = full_req;
    end
  end

  // error and counter model
  logic     [2:0] corrected_index;
  logic           exp_log_valid;
  logic           exp_overflow;
  data_t          exp_count;
  err_rec_t       exp_record;
  int             exp_slice;
  int             exp_source;
  data_t          exp_irq_status;
  data_t          exp_counter     [NUM_SLICES][COUNTERS];

  function automatic void model_reset();
    exp_log_valid = 1'b0;
    exp_overflow = 1'b0;
    exp_count = '0;
    exp_record = '0;
    exp_slice = 0;
    exp_source = 0;
    exp_irq_status = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < COUNTERS; c++) exp_counter[s][c] = '0;
    end
  endfunction

  function automatic data_t irq_of_kind(err_kind_e kind);
    unique case (kind)
      ERR_DATA_CE, ERR_TAG_CE, ERR_DIR_CE: return hdr("SOL_LLC_IRQ_CORRECTABLE_MASK");
      ERR_DATA_UE, ERR_TAG_UE, ERR_DIR_UE, ERR_AXI_READ:
      return hdr("SOL_LLC_IRQ_UNCORRECTABLE_MASK");
      ERR_AXI_WRITE: return hdr("SOL_LLC_IRQ_AXI_WRITE_MASK");
      ERR_SNOOP_TIMEOUT: return hdr("SOL_LLC_IRQ_SNOOP_TIMEOUT_MASK");
      default: return '0;
    endcase
  endfunction

  function automatic bit is_corrected(err_kind_e kind);
    return kind == ERR_DATA_CE || kind == ERR_TAG_CE || kind == ERR_DIR_CE;
  endfunction

  function automatic void model_cycle(err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] records,
                                      slc_event_t [NUM_SLICES-1:0] events);
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int src = 0; src < ERR_SOURCES; src++) begin
        if (records[s][src].valid) begin
          if (!exp_log_valid) begin
            exp_log_valid = 1'b1;
            exp_record = records[s][src];
            exp_slice = s;
            exp_source = src;
          end else begin
            exp_overflow = 1'b1;
          end
          if (exp_count != '1) exp_count++;
          exp_irq_status |= irq_of_kind(records[s][src].kind);
          if (is_corrected(records[s][src].kind)) exp_counter[s][corrected_index]++;
        end
      end
      if (events[s].hit) exp_counter[s][0]++;
      if (events[s].miss) exp_counter[s][1]++;
      if (events[s].relocation) exp_counter[s][2]++;
      if (events[s].incl_victim) exp_counter[s][3]++;
      if (events[s].dir_victim) exp_counter[s][4]++;
    end
  endfunction

  function automatic void model_clear_log();
    exp_log_valid = 1'b0;
    exp_overflow = 1'b0;
    exp_count = '0;
    exp_record = '0;
    exp_slice = 0;
    exp_source = 0;
  endfunction

  function automatic err_rec_t random_record();
    err_rec_t record;
    record.valid = 1'b1;
    record.kind = err_kind_e'($urandom_range(int'(ERR_DATA_CE), int'(ERR_SNOOP_TIMEOUT)));
    record.set = set_t'($urandom());
    record.way = way_t'($urandom());
    record.line = line_t'({$urandom(), $urandom()});
    record.core = core_id_t'($urandom());
    record.syndrome = SYNDROME_W'($urandom());
    return record;
  endfunction

  // drives one cycle of records and events, taken at the next rising edge
  task automatic drive_cycle(input err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] records,
                             input slc_event_t [NUM_SLICES-1:0] events);
    @(negedge clk);
    slice_err   = records;
    slice_event = events;
    model_cycle(records, events);
    @(negedge clk);
    slice_err   = '0;
    slice_event = '0;
  endtask

  task automatic check_log(input string what);
    data_t info;
    logic [PA_W-1:0] address;
    info = field("SOL_LLC_ERR_INFO_KIND", data_t'(exp_record.kind)) |
        field("SOL_LLC_ERR_INFO_SLICE", data_t'(exp_slice)) |
        field("SOL_LLC_ERR_INFO_SOURCE", data_t'(exp_source)) |
        field("SOL_LLC_ERR_INFO_WAY", data_t'(exp_record.way)) |
        field("SOL_LLC_ERR_INFO_CORE", data_t'(exp_record.core)) |
        field("SOL_LLC_ERR_INFO_SYNDROME", data_t'(exp_record.syndrome));
    address = {exp_record.line, LINE_OFFSET_W'(0)};
    check(exp_record.valid == exp_log_valid, {what, ": model record consistent"});
    expect_read(a_err_status, field("SOL_LLC_ERR_STATUS_VALID", data_t'(exp_log_valid)) | field(
                "SOL_LLC_ERR_STATUS_OVERFLOW", data_t'(exp_overflow)), {what, ": ERR_STATUS"});
    expect_read(a_err_count, exp_count, {what, ": ERR_COUNT"});
    expect_read(a_err_info, info, {what, ": ERR_INFO"});
    expect_read(a_err_set, field("SOL_LLC_ERR_SET_INDEX", data_t'(exp_record.set)), {
                what, ": ERR_SET"});
    expect_read(a_err_addr_lo, address[31:0], {what, ": ERR_ADDR_LO"});
    expect_read(a_err_addr_hi, data_t'(address[PA_W-1:32]), {what, ": ERR_ADDR_HI"});
  endtask

  task automatic check_counters(input string what);
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < COUNTERS; c++) begin
        expect_read(a_counter(s, c), exp_counter[s][c], $sformatf(
                    "%s: COUNTER[%0d][%0d]", what, s, c));
      end
    end
  endtask

  // reset
  // asserts reset between edges and returns at a falling edge with reset still asserted
  task automatic apply_reset(input int cycles);
    #2;
    rst_n = 1'b0;
    #1;
    check(!pready && prdata == '0 && !pslverr, "apb outputs quiet as soon as reset is asserted");
    check(!quiesce && !irq, "quiesce and irq low in reset");
    repeat (cycles) begin
      @(negedge clk);
      check(!pready && prdata == '0 && !pslverr, "apb outputs quiet in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    slice_err = '0;
    slice_event = '0;
    model_reset();
  endtask

  task automatic check_all_reset(input string what);
    for (int index = 0; index < sol_hdr_reg_count(); index++) begin
      if (sol_hdr_reg_access(index) != ACCESS_WO) begin
        expect_read(addr_t'(sol_hdr_reg_offset(index)), reset_value(index), $sformatf(
                    "%s: %s reset value", what, sol_hdr_reg_name(index)));
      end
    end
  endtask

  function automatic cfg_t reset_cfg();
    cfg_t value;
    value = '0;
    value.incl = incl_policy_e'(get_field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_RESET")));
    value.repl = repl_policy_e'(get_field("SOL_LLC_CFG_REPL", hdr("SOL_LLC_CFG_RESET")));
    value.slices = slice_count_e'(get_field("SOL_LLC_CFG_SLICES", hdr("SOL_LLC_CFG_RESET")));
    value.retired = '0;
    value.part_mask = '1;
    value.reloc_limit = RELOC_LIMIT_W'(hdr("SOL_LLC_RELOC_LIMIT_RESET"));
    value.snoop_timeout = SNOOP_TIMEOUT_W'(hdr("SOL_LLC_SNOOP_TIMEOUT_RESET"));
    return value;
  endfunction

  // tests

  task automatic test_header_fields();
    int fields = 0;
    for (int index = 0; index < sol_hdr_const_count(); index++) begin
      string name;
      string prefix;
      data_t mask;
      data_t low;
      name = sol_hdr_const_name(index);
      if (name.len() <= 5 || name.substr(name.len() - 5, name.len() - 1) != "_MASK") continue;
      prefix = name.substr(0, name.len() - 6);
      if (sol_hdr_const({prefix, "_SHIFT"}) < 0) continue;
      fields++;
      mask = hdr(name);
      low  = mask & -mask;
      check(mask != '0 && ((mask + low) & mask) == '0, {name, " is one contiguous field"});
      check(shift_of(mask) == int'(hdr({prefix, "_SHIFT"})), {prefix, "_SHIFT matches its mask"});
    end
    check(fields >= 33, $sformatf("header fields found (%0d)", fields));
  endtask

  task automatic test_reset_values();
    check_all_reset("after reset");
    check(cfg == reset_cfg(), "cfg_o holds the reset configuration");
    check(!quiesce && !irq, "quiesce and irq low after reset");
  endtask

  task automatic test_access_types();
    data_t pattern;
    data_t old_value;
    for (int index = 0; index < sol_hdr_reg_count(); index++) begin
      addr_t addr;
      string name;
      data_t write_mask;
      addr = addr_t'(sol_hdr_reg_offset(index));
      name = sol_hdr_reg_name(index);
      write_mask = data_t'(sol_hdr_reg_write_mask(index));
      pattern = $urandom();
      unique case (sol_hdr_reg_access(
          index
      ))
        ACCESS_RO: begin
          reg_read(addr, old_value, name);
          expect_error(1'b1, addr, pattern, '1, {"write to read-only ", name});
          expect_read(addr, old_value, {name, " unchanged by the refused write"});
        end
        ACCESS_RW: begin
          reg_write(addr, pattern, name);
          expect_read(addr, pattern & write_mask, {name, " holds the written fields"});
          reg_write(addr, ~pattern, name);
          expect_read(addr, ~pattern & write_mask, {name, " holds the inverted fields"});
          reg_write(addr, reset_value(index), name);
          expect_read(addr, reset_value(index), {name, " restored"});
        end
        ACCESS_WO: begin
          expect_read(addr, '0, {"write-only ", name, " reads 0"});
          if (name == "MAINT_CMD") begin
            expect_error(1'b1, addr, '0, '1, "MAINT_CMD without an operation");
          end else begin
            reg_write(addr, '0, name);
          end
          idle_cycles(3);
          check(!quiesce, {"writing 0 to ", name, " starts nothing"});
        end
        ACCESS_W1C: begin
          reg_write(addr, '1, name);
          expect_read(addr, reset_value(index), {name, " stays clear when written with ones"});
        end
        default: check(1'b0, {"unknown access type for ", name});
      endcase

      // partial strobes
      reg_read(addr, old_value, name);
      expect_error(1'b1, addr, sol_hdr_reg_access(index) == ACCESS_WO ? write_mask : ~old_value,
                   4'($urandom_range(0, 14)), {"partial write to ", name});
      if (sol_hdr_reg_access(index) != ACCESS_WO) begin
        expect_read(addr, old_value, {name, " unchanged by the partial write"});
      end
      idle_cycles(3);
      check(!quiesce, {"partial write to ", name, " starts nothing"});
    end
    check(cfg == reset_cfg(), "cfg_o unchanged by the access-type sweep");
    check(!irq, "no interrupt from the access-type sweep");
    check(maint_cmds == 0, "no maintenance command from the access-type sweep");
  endtask

  task automatic test_undefined();
    addr_t maint_base;
    int    maint_size;
    int    undefined = 0;

    // every word address outside the map
    for (int addr = 0; addr < ADDR_SPACE; addr += 4) begin
      if (reg_index(addr_t'(addr)) < 0) begin
        undefined++;
        expect_error(1'b0, addr_t'(addr), '0, '0, "read of an undefined address");
        expect_error(1'b1, addr_t'(addr), $urandom(), '1, "write to an undefined address");
      end
    end
    check(undefined == ADDR_SPACE / 4 - sol_hdr_reg_count(), "undefined address count");

    // misaligned addresses next to every register
    for (int index = 0; index < sol_hdr_reg_count(); index++) begin
      for (int offset = 1; offset < 4; offset++) begin
        addr_t addr;
        addr = addr_t'(sol_hdr_reg_offset(index)) + addr_t'(offset);
        expect_error(1'b0, addr, '0, '0, "read of a misaligned address");
        expect_error(1'b1, addr, $urandom(), '1, "write to a misaligned address");
      end
    end

    // the maintenance window past MAINT_STATUS is reserved
    maint_base = addr_t'(hdr("SOL_LLC_MAINT_TARGET_OFFSET"));
    maint_size = int'(hdr("SOL_LLC_MAINT_STATUS_OFFSET")) - int'(maint_base);
    check(maint_size == 4, "MAINT_TARGET lies just below MAINT_STATUS");
    for (int addr = 'h214; addr < 'h220; addr += 4) begin
      begin
        expect_error(1'b0, addr_t'(addr), '0, '0, "read of a reserved maintenance register");
        expect_error(1'b1, addr_t'(addr), '1, '1, "write to a reserved maintenance register");
      end
    end
    check(maint_cmds == 0, "no maintenance command from the undefined sweep");

    check_all_reset("after the undefined-address sweep");
    check(cfg == reset_cfg() && !quiesce && !irq, "outputs unchanged by the sweep");
  endtask

  // commands by address, refusals, status and interrupt
  task automatic test_maint();
    addr_t      a_cmd;
    addr_t      a_lo;
    addr_t      a_hi;
    addr_t      a_st;
    data_t      busy;
    data_t      done;
    data_t      error;
    data_t      irq_bit;
    data_t      op_clean;
    data_t      op_clean_inv;
    data_t      scope_shift;
    logic [47:0] pa;
    int         cmds_before;
    addr_t      a_target;
    data_t      target;

    a_cmd = addr_t'(hdr("SOL_LLC_MAINT_CMD_OFFSET"));
    a_lo = addr_t'(hdr("SOL_LLC_MAINT_ADDR_LO_OFFSET"));
    a_hi = addr_t'(hdr("SOL_LLC_MAINT_ADDR_HI_OFFSET"));
    a_st = addr_t'(hdr("SOL_LLC_MAINT_STATUS_OFFSET"));
    busy = hdr("SOL_LLC_MAINT_STATUS_BUSY_MASK");
    done = hdr("SOL_LLC_MAINT_STATUS_DONE_MASK");
    error = hdr("SOL_LLC_MAINT_STATUS_ERROR_MASK");
    irq_bit = hdr("SOL_LLC_IRQ_MAINT_DONE_MASK");
    op_clean = hdr("SOL_LLC_MAINT_CMD_OP_CLEAN") << hdr("SOL_LLC_MAINT_CMD_OP_SHIFT");
    op_clean_inv = hdr("SOL_LLC_MAINT_CMD_OP_CLEAN_INVALIDATE") << hdr(
        "SOL_LLC_MAINT_CMD_OP_SHIFT");
    scope_shift = hdr("SOL_LLC_MAINT_CMD_SCOPE_SHIFT");

    // address and a clean by address
    pa = 48'({$urandom(), $urandom()});
    pa[5:0] = '0;
    reg_write(a_lo, pa[31:0] | 32'h15, "MAINT_ADDR_LO");
    reg_write(a_hi, 32'(pa[47:32]) | 32'hABCD_0000, "MAINT_ADDR_HI");
    expect_read(a_lo, pa[31:0], "MAINT_ADDR_LO drops the offset bits");
    expect_read(a_hi, 32'(pa[47:32]), "MAINT_ADDR_HI keeps 16 bits");
    cmds_before = maint_cmds;
    reg_write(a_cmd, op_clean, "MAINT_CMD clean");
    idle_cycles(1);
    check(maint_cmds == cmds_before + 1, "clean handed to the controller once");
    check(maint_last.op == MAINT_CLEAN && maint_last.line == pa[47:6],
          "clean carries its operation and line");
    expect_read(a_st, busy, "MAINT_STATUS busy");

    // refusals while busy
    expect_error(1'b1, a_cmd, op_clean, '1, "MAINT_CMD while busy");
    for (int scope = 2; scope < 4; scope++) begin
      expect_error(1'b1, a_cmd, op_clean | data_t'(scope) << scope_shift, '1,
                   $sformatf("MAINT_CMD of scope %0d while busy", scope));
    end
    reg_write(a_lo, '0, "MAINT_ADDR_LO while busy");
    check(maint_cmds == cmds_before + 1, "refused commands start nothing");

    // completion with an error
    @(negedge clk);
    maint_done = 1'b1;
    maint_err  = 1'b1;
    @(negedge clk);
    maint_done = 1'b0;
    maint_err  = 1'b0;
    expect_read(a_st, done | error, "MAINT_STATUS done with error");
    expect_read(a_irq_status, irq_bit, "IRQ_STATUS.MAINT_DONE set");
    reg_write(a_irq_status, irq_bit, "IRQ_STATUS clear");
    expect_read(a_irq_status, '0, "IRQ_STATUS.MAINT_DONE cleared");

    // the next command clears DONE and ERROR and takes the address of its own write
    reg_write(a_cmd, op_clean_inv, "MAINT_CMD clean-and-invalidate");
    idle_cycles(1);
    check(maint_cmds == cmds_before + 2 && maint_last.op == MAINT_CLEAN_INVALIDATE &&
          maint_last.line == {pa[47:32], 26'(0)}, "clean-and-invalidate with the new address");
    expect_read(a_st, busy, "MAINT_STATUS busy again");
    @(negedge clk);
    maint_done = 1'b1;
    @(negedge clk);
    maint_done = 1'b0;
    expect_read(a_st, done, "MAINT_STATUS done without error");
    reg_write(a_irq_status, irq_bit, "IRQ_STATUS clear");
    reg_write(a_hi, '0, "MAINT_ADDR_HI restored");

    // a command by set and way takes the target of its own write
    a_target = addr_t'(hdr("SOL_LLC_MAINT_TARGET_OFFSET"));
    target = (32'h123 << hdr("SOL_LLC_MAINT_TARGET_SET_SHIFT")) |
             (32'h5 << hdr("SOL_LLC_MAINT_TARGET_WAY_SHIFT")) |
             (32'h6 << hdr("SOL_LLC_MAINT_TARGET_SLICE_SHIFT"));
    reg_write(a_target, target | 32'hF8F0_F000, "MAINT_TARGET");
    expect_read(a_target, target, "MAINT_TARGET keeps its fields");
    reg_write(a_cmd, op_clean | hdr("SOL_LLC_MAINT_CMD_SCOPE_SET_WAY") << scope_shift,
              "MAINT_CMD clean by set and way");
    idle_cycles(1);
    check(maint_cmds == cmds_before + 3 && maint_last_by_way && maint_last.op == MAINT_CLEAN &&
          maint_last_target.slice == 3'h6 && maint_last_target.set == 12'h123 &&
          maint_last_target.way == 4'h5, "set/way command carries its target");
    reg_write(a_target, '0, "MAINT_TARGET changed while busy");
    @(negedge clk);
    maint_done = 1'b1;
    @(negedge clk);
    maint_done = 1'b0;
    expect_read(a_st, done, "set/way command done");
    reg_write(a_irq_status, irq_bit, "IRQ_STATUS clear");
  endtask

  task automatic test_back_to_back();
    data_t rdata;
    logic  err;
    int    waits;

    // a write followed at once by a read of the same register
    apb_access(1'b1, a_part(7), 32'h0000_5A5A, '1, rdata, err, waits);
    check(!err && waits == 0, "back-to-back write");
    apb_access(1'b0, a_part(7), '0, '0, rdata, err, waits);
    check(!err && waits == 0 && rdata == 32'h0000_5A5A, "back-to-back read sees the write");
    apb_access(1'b1, a_part(7), hdr("SOL_LLC_PART_MASK_RESET"), '1, rdata, err, waits);
    apb_access(1'b0, a_part(7), '0, '0, rdata, err, waits);
    check(rdata == hdr("SOL_LLC_PART_MASK_RESET"), "partition mask restored");
  endtask

  task automatic test_immediate();
    reg_write(a_reloc_limit, 32'hFFFF_FFFB, "RELOC_LIMIT");
    @(negedge clk);
    check(cfg.reloc_limit == RELOC_LIMIT_W'(32'hB), "relocation limit reaches cfg_o at once");
    reg_write(a_snoop_timeout, 32'h12AB_CDEF, "SNOOP_TIMEOUT");
    @(negedge clk);
    check(cfg.snoop_timeout == SNOOP_TIMEOUT_W'(32'hAB_CDEF),
          "snoop timeout reaches cfg_o at once");
    reg_write(a_snoop_timeout, '0, "SNOOP_TIMEOUT");
    @(negedge clk);
    check(cfg.snoop_timeout == '0, "snoop timeout 0 reaches cfg_o");
    check(!quiesce, "immediate registers need no commit");
    expect_read(a_active_cfg, hdr("SOL_LLC_CFG_RESET"), "ACTIVE_CFG untouched");
    reg_write(a_reloc_limit, hdr("SOL_LLC_RELOC_LIMIT_RESET"), "RELOC_LIMIT");
    reg_write(a_snoop_timeout, hdr("SOL_LLC_SNOOP_TIMEOUT_RESET"), "SNOOP_TIMEOUT");
    @(negedge clk);
    check(cfg == reset_cfg(), "immediate registers restored");
  endtask

  task automatic wait_commit_end(output int cycles);
    cycles = 0;
    while (quiesce && cycles < 64) begin
      @(negedge clk);
      cycles++;
    end
    check(!quiesce, "commit ends");
  endtask

  // most retired ways a commit may leave while a relocation can run
  localparam int RETIRE_LIMIT = LLC_WAYS -
      (DIR_WAYS * DIR_SETS + TRACKERS + 3 + LLC_SETS - 3) / (LLC_SETS - 2);

  function automatic data_t high_ways(int count);
    return data_t'(((1 << count) - 1) << (LLC_WAYS - count));
  endfunction

  function automatic data_t low_ways(int count);
    return data_t'((1 << count) - 1);
  endfunction

  task automatic commit_outcome(input bit refuse, input cfg_t cfg_before, input string incl,
                                input way_vec_t retire, input string what);
    data_t status;
    status = field("SOL_LLC_STATUS_INIT_DONE", 1);
    if (refuse) status |= field("SOL_LLC_STATUS_COMMIT_REFUSED", 1);
    expect_read(a_status, status, {what, ": STATUS"});
    if (refuse) begin
      check(cfg == cfg_before, {what, ": refused and nothing loaded"});
    end else begin
      check(cfg.incl == incl_policy_e'(hdr({"SOL_LLC_CFG_INCL_", incl})) &&
            cfg.retired == retire, {what, ": accepted and loaded"});
    end
    expect_read(a_irq_status, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), {what, ": commit done"});
    reg_write(a_irq_status, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), "IRQ_STATUS clear");
  endtask

  task automatic commit_case(input string incl, input data_t retire,
                             input logic [NUM_SLICES-1:0] relocating, input bit refuse,
                             input string what);
    cfg_t cfg_before;
    int   cycles;
    reg_write(a_cfg, field("SOL_LLC_CFG_INCL", hdr({"SOL_LLC_CFG_INCL_", incl})), "CFG");
    reg_write(a_retire, retire, "RETIRE");
    cfg_before = cfg;
    slice_relocating = relocating;
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    @(negedge clk);
    wait_commit_end(cycles);
    check(cycles <= 2, $sformatf("%s: quiesce lasts two cycles (took %0d)", what, cycles));
    slice_relocating = '0;
    commit_outcome(refuse, cfg_before, incl, way_vec_t'(retire), what);
  endtask

  // slice reports count only in the load cycle, the first idle cycle of the quiesce
  task automatic commit_relocating_at_load(input logic [NUM_SLICES-1:0] earlier,
                                           input logic [NUM_SLICES-1:0] at_load,
                                           input data_t retire, input bit refuse,
                                           input string what);
    cfg_t cfg_before;
    int   cycles;
    reg_write(a_cfg, field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_CLASSIC")), "CFG");
    reg_write(a_retire, retire, "RETIRE");
    cfg_before = cfg;
    slice_idle = 8'hF7;
    slice_relocating = earlier;
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    idle_cycles(6);
    check(quiesce && cfg == cfg_before, {what, ": waiting for the busy slice"});
    slice_idle = '1;
    slice_relocating = at_load;
    @(negedge clk);
    slice_relocating = earlier;
    wait_commit_end(cycles);
    check(cycles == 0, {what, ": load in the first idle cycle"});
    slice_relocating = '0;
    commit_outcome(refuse, cfg_before, "CLASSIC", way_vec_t'(retire), what);
  endtask

  task automatic test_commit();
    data_t cfg_value;
    data_t commit_done;
    int    cycles;
    int    loads_before;
    int    full_before;

    commit_done = hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK");
    slice_idle = '1;

    // shadows stay out of cfg_o until the commit
    cfg_value = field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_CLASSIC")) |
        field("SOL_LLC_CFG_REPL", hdr("SOL_LLC_CFG_REPL_PLRU")) |
        field("SOL_LLC_CFG_SLICES", hdr("SOL_LLC_CFG_SLICES_8"));
    reg_write(a_cfg, cfg_value, "CFG");
    reg_write(a_retire, 32'h0000_0003, "RETIRE");
    reg_write(a_part(3), 32'h0000_00F0, "PART_MASK[3]");
    reg_write(a_part(15), 32'h0000_0F0F, "PART_MASK[15]");
    idle_cycles(2);
    check(cfg == reset_cfg(), "shadow writes leave cfg_o alone");
    expect_read(a_active_cfg, hdr("SOL_LLC_CFG_RESET"), "ACTIVE_CFG cmds_before commit");
    expect_read(a_active_retire, '0, "ACTIVE_RETIRE cmds_before commit");
    expect_read(a_active_part(3), hdr("SOL_LLC_PART_MASK_RESET"), "ACTIVE_PART_MASK[3] cmds_before");
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS cmds_before commit");

    // commit waits for the busy slice
    loads_before = loads_seen;
    @(negedge clk);
    slice_idle = 8'hDF;
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    @(negedge clk);
    check(quiesce, "quiesce rises after the commit write");
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1) | field(
                "SOL_LLC_STATUS_COMMIT_BUSY", 1), "STATUS busy");
    idle_cycles(12);
    check(quiesce && cfg == reset_cfg(), "commit holds while a slice is busy");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT while busy");
    reg_write(a_part(4), 32'h0000_1234, "PART_MASK[4] while busy");
    idle_cycles(4);
    check(quiesce && cfg == reset_cfg(), "still waiting");

    // slices idle, the load follows
    slice_idle = '1;
    wait_commit_end(cycles);
    check(cycles <= 2, $sformatf("load within two cycles of idle (took %0d)", cycles));
    check(cfg.repl == REPL_PLRU && cfg.incl == POLICY_CLASSIC && cfg.slices == SLICES_8,
          "cfg_o carries the new policies");
    check(cfg.retired == 16'h0003, "cfg_o carries the retired ways");
    check(cfg.part_mask[3] == 16'h00F0 && cfg.part_mask[15] == 16'h0F0F,
          "cfg_o carries the partition masks");
    check(cfg.part_mask[4] == 16'h1234, "a shadow written during the commit is loaded");
    check(cfg.part_mask[0] == 16'hFFFF, "other partition masks unchanged");
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS after commit");
    expect_read(a_active_cfg, cfg_value, "ACTIVE_CFG after commit");
    expect_read(a_active_retire, 32'h0000_0003, "ACTIVE_RETIRE after commit");
    expect_read(a_active_part(3), 32'h0000_00F0, "ACTIVE_PART_MASK[3] after commit");
    expect_read(a_active_part(4), 32'h0000_1234, "ACTIVE_PART_MASK[4] after commit");
    expect_read(a_active_part(15), 32'h0000_0F0F, "ACTIVE_PART_MASK[15] after commit");
    expect_read(a_irq_status, commit_done, "commit done raised");
    idle_cycles(4);
    check(!quiesce, "the write during busy started no second commit");
    check(loads_seen == loads_before + 1, "exactly one load");
    check(retire_starts == 1, "one walk start after the commit that retired ways");
    reg_write(a_irq_status, commit_done, "IRQ_STATUS clear");
    expect_read(a_irq_status, '0, "commit done cleared");

    // idle throughout: quiesce lasts exactly two cycles
    reg_write(a_retire, 32'h0000_8000, "RETIRE");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    cycles = 0;
    @(negedge clk);
    while (quiesce && cycles < 8) begin
      cycles++;
      @(negedge clk);
    end
    check(cycles == 2, $sformatf("quiesce lasts two cycles when idle (saw %0d)", cycles));
    check(cfg.retired == 16'h8000, "second commit loaded");
    idle_cycles(1);
    check(retire_starts == 2, "a commit that adds a retired way starts the walk again");
    reg_write(a_irq_status, commit_done, "IRQ_STATUS clear");

    // refused commits: reserved encodings, K + 1 retired ways in the relocating policy, a
    // partition left without a way, and a partition mask of zero
    $display("retired way limit K = %0d", RETIRE_LIMIT);
    for (int refusal = 2; refusal < 7; refusal++) begin
      data_t bad;
      data_t bad_retire;
      data_t active_before;
      cfg_t  cfg_before;
      bad = field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_CLASSIC"));
      bad_retire = 32'h0000_F000;
      unique case (refusal)
        2: bad = field("SOL_LLC_CFG_INCL", 3);
        3: begin
          bad = field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_RELOCATING"));
          bad_retire = high_ways(RETIRE_LIMIT + 1);
        end
        4: bad_retire = 32'h0000_00F0;
        5: reg_write(a_part(9), '0, "PART_MASK[9] zero");
        default: bad = field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_CLASSIC")) |
            field("SOL_LLC_CFG_SLICES", 3);
      endcase
      reg_read(a_active_cfg, active_before, "ACTIVE_CFG");
      cfg_before = cfg;
      reg_write(a_cfg, bad, "CFG");
      reg_write(a_retire, bad_retire, "RETIRE");
      loads_before = loads_seen;
      full_before = full_reqs;
      reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
      @(negedge clk);
      check(quiesce, "a refused commit still quiesces");
      wait_commit_end(cycles);
      check(cfg == cfg_before && loads_seen == loads_before, $sformatf(
            "refused commit %0d loads nothing", refusal));
      expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1) | field(
                  "SOL_LLC_STATUS_COMMIT_REFUSED", 1), "STATUS refused");
      expect_read(a_active_cfg, active_before, "ACTIVE_CFG unchanged by a refusal");
      expect_read(a_active_retire, 32'h0000_8000, "ACTIVE_RETIRE unchanged by a refusal");
      expect_read(a_irq_status, commit_done, "commit done raised by a refusal");
      check(full_reqs == full_before, "a refused commit asks for no full quiesce");
      reg_write(a_irq_status, commit_done, "IRQ_STATUS clear");
      reg_write(a_part(9), hdr("SOL_LLC_PART_MASK_RESET"), "PART_MASK[9]");
    end

    // one-way masks are accepted in the relocating policy, although every way is then the
    // only way of some partition
    reg_write(a_cfg, field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_RELOCATING")), "CFG");
    reg_write(a_retire, '0, "RETIRE");
    for (int p = 0; p < NUM_PARTS; p++) reg_write(a_part(p), data_t'(1) << p, "PART_MASK");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    @(negedge clk);
    wait_commit_end(cycles);
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS after the one-way masks");
    begin
      bit one_way;
      one_way = cfg.incl == POLICY_RELOCATING && cfg.retired == '0;
      for (int p = 0; p < NUM_PARTS; p++) one_way &= cfg.part_mask[p] == way_vec_t'(1 << p);
      check(one_way, "one-way masks accepted in the relocating policy");
    end
    reg_write(a_irq_status, commit_done, "IRQ_STATUS clear");
    for (int p = 0; p < NUM_PARTS; p++)
      reg_write(a_part(p), hdr("SOL_LLC_PART_MASK_RESET"), "PART_MASK");

    // limit K on both sides, for either policy and for the slices' reports
    commit_case("RELOCATING", high_ways(RETIRE_LIMIT), '0, 1'b0,
                "K retired ways with the shadow relocating");
    check(cfg.part_mask == '1, "partition masks restored");
    commit_case("RELOCATING", low_ways(RETIRE_LIMIT), 8'h10, 1'b0,
                "K retired ways with the shadow relocating and a slice relocating");
    commit_case("CLASSIC", high_ways(RETIRE_LIMIT + 1), '0, 1'b1,
                "K + 1 retired ways with the active policy relocating");
    commit_case("CLASSIC", high_ways(RETIRE_LIMIT), '0, 1'b0,
                "K retired ways leaving the relocating policy");
    commit_case("CLASSIC", high_ways(RETIRE_LIMIT + 1), 8'h04, 1'b1,
                "K + 1 retired ways in the classic policy with one slice relocating");
    commit_case("CLASSIC", high_ways(RETIRE_LIMIT + 1), '1, 1'b1,
                "K + 1 retired ways in the classic policy with every slice relocating");
    commit_case("CLASSIC", high_ways(RETIRE_LIMIT + 1), '0, 1'b0,
                "K + 1 retired ways in the classic policy with no slice relocating");
    commit_relocating_at_load(8'h00, 8'h80, low_ways(RETIRE_LIMIT + 1), 1'b1,
                              "a slice relocating in the load cycle alone");
    commit_relocating_at_load(8'h41, 8'h00, low_ways(RETIRE_LIMIT + 1), 1'b0,
                              "slices relocating up to the cycle before the load");
    commit_case("RELOCATING", low_ways(RETIRE_LIMIT), 8'h02, 1'b0,
                "K retired ways entering the relocating policy with a slice relocating");
    commit_case("RELOCATING", high_ways(RETIRE_LIMIT + 1), '0, 1'b1,
                "K + 1 retired ways with both policies relocating");

    // the relocating policy is accepted and clears the refusal
    reg_write(a_cfg, field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_RELOCATING")), "CFG");
    reg_write(a_retire, 32'h0000_8000, "RETIRE");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    @(negedge clk);
    wait_commit_end(cycles);
    check(cfg.incl == POLICY_RELOCATING, "cfg_o carries the relocating policy");
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS after the relocating commit");
    expect_read(a_active_cfg, field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_RELOCATING")),
                "ACTIVE_CFG relocating");
    reg_write(a_irq_status, commit_done, "IRQ_STATUS clear");

    // an accepted commit restores the defaults
    reg_write(a_cfg, hdr("SOL_LLC_CFG_RESET"), "CFG");
    reg_write(a_retire, '0, "RETIRE");
    for (int p = 0; p < NUM_PARTS; p++)
      reg_write(a_part(p), hdr("SOL_LLC_PART_MASK_RESET"), "PART");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    @(negedge clk);
    wait_commit_end(cycles);
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS refusal cleared");
    check(cfg == reset_cfg(), "defaults committed again");
    reg_write(a_irq_status, commit_done, "IRQ_STATUS clear");

    // the non-inclusive policy is accepted without a full quiesce
    reg_write(a_cfg, field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_NON_INCLUSIVE")), "CFG");
    full_before = full_reqs;
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    @(negedge clk);
    wait_commit_end(cycles);
    check(cfg.incl == POLICY_NON_INCLUSIVE, "cfg_o carries the non-inclusive policy");
    check(full_reqs == full_before, "entering the non-inclusive policy needs no full quiesce");
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS after the non-inclusive commit");
    reg_write(a_irq_status, commit_done, "IRQ_STATUS clear");
    reg_write(a_cfg, field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_NON_INCLUSIVE")) |
              field("SOL_LLC_CFG_REPL", 1), "CFG");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    @(negedge clk);
    wait_commit_end(cycles);
    check(cfg.incl == POLICY_NON_INCLUSIVE && cfg.repl == REPL_PLRU,
          "replacement change within the non-inclusive policy accepted");
    reg_write(a_irq_status, commit_done, "IRQ_STATUS clear");
    expect_read(a_irq_status, '0, "IRQ_STATUS clear after the commit tests");
  endtask

  task automatic test_init_done();
    slice_init_done = 8'h7F;
    expect_read(a_status, '0, "STATUS with one slice initializing");
    slice_init_done = '1;
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS with every slice ready");
  endtask

  task automatic wait_full_commit();
    int waited;
    int cycles;
    waited = 0;
    while (!quiesce && waited < 64) begin
      @(negedge clk);
      waited++;
    end
    check(quiesce, "pipeline quiesce follows the full quiesce");
    wait_commit_end(cycles);
    check(cycles <= 2, $sformatf("load within two cycles of the pipeline quiesce (took %0d)", cycles));
  endtask

  function automatic data_t cfg_field(string incl, string slices);
    return field("SOL_LLC_CFG_INCL", hdr({"SOL_LLC_CFG_INCL_", incl})) |
        field("SOL_LLC_CFG_SLICES", hdr({"SOL_LLC_CFG_SLICES_", slices}));
  endfunction

  task automatic commit_and_wait(input string what);
    int cycles;
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), {"COMMIT ", what});
    @(negedge clk);
    if (full_req || !quiesce) begin
      wait_full_commit();
    end else begin
      wait_commit_end(cycles);
      check(cycles <= 2, $sformatf("%s: load within two cycles (took %0d)", what, cycles));
    end
    reg_write(a_irq_status, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), "IRQ_STATUS clear");
  endtask

  task automatic test_full_quiesce();
    addr_t a_cmd;
    data_t op_clean;
    data_t scope_shift;
    data_t busy;
    data_t refused;
    int    full_before;

    a_cmd = addr_t'(hdr("SOL_LLC_MAINT_CMD_OFFSET"));
    op_clean = hdr("SOL_LLC_MAINT_CMD_OP_CLEAN") << hdr("SOL_LLC_MAINT_CMD_OP_SHIFT");
    scope_shift = hdr("SOL_LLC_MAINT_CMD_SCOPE_SHIFT");
    busy = field("SOL_LLC_STATUS_INIT_DONE", 1) | field("SOL_LLC_STATUS_COMMIT_BUSY", 1);
    refused = field("SOL_LLC_STATUS_INIT_DONE", 1) | field("SOL_LLC_STATUS_COMMIT_REFUSED", 1);
    slice_idle = '1;
    check(cfg.incl == POLICY_NON_INCLUSIVE, "full quiesce tests start in the non-inclusive policy");

    // leaving the non-inclusive policy with a marked directory set is refused
    slice_marked = 8'h20;
    reg_write(a_cfg, cfg_field("CLASSIC", "8"), "CFG");
    full_before = full_reqs;
    commit_and_wait("with a marked set");
    check(cfg.incl == POLICY_NON_INCLUSIVE && full_reqs == full_before,
          "leaving the non-inclusive policy with a marked set refused without a full quiesce");
    expect_read(a_status, refused, "STATUS after the refusal for a marked set");
    slice_marked = '0;

    // leaving it runs the absent job first and loads after it
    full_auto = 1'b0;
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT leaving non-inclusive");
    idle_cycles(12);
    check(full_req && full_jobs.absent && !full_jobs.flush && !full_jobs.cache,
          "leaving the non-inclusive policy asks for the absent job");
    check(!quiesce && cfg.incl == POLICY_NON_INCLUSIVE, "no load before the full quiesce is ready");
    expect_read(a_status, busy | refused, "STATUS busy during the full quiesce");
    expect_error(1'b1, a_cmd, op_clean, '1, "MAINT_CMD by address during a full commit");
    expect_error(1'b1, a_cmd, op_clean | data_t'(2) << scope_shift, '1,
                 "MAINT_CMD of the whole cache during a full commit");
    full_auto = 1'b1;
    wait_full_commit();
    check(cfg.incl == POLICY_CLASSIC, "classic policy loaded after the absent job");
    @(negedge clk);
    check(!full_req, "full quiesce request withdrawn after the load");
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS after leaving non-inclusive");
    reg_write(a_irq_status, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), "IRQ_STATUS clear");

    // a slice count change flushes for the new count
    full_auto = 1'b0;
    reg_write(a_cfg, cfg_field("CLASSIC", "4"), "CFG four slices");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT four slices");
    idle_cycles(12);
    check(full_req && full_jobs.flush && full_jobs.slices == SLICES_4 && !full_jobs.absent &&
          !full_jobs.cache, "eight to four slices asks for the flush with four");
    check(!quiesce && cfg.slices == SLICES_8, "still eight slices before the full quiesce");
    full_auto = 1'b1;
    wait_full_commit();
    check(cfg.slices == SLICES_4, "four slices after the flush");
    expect_read(a_active_cfg, cfg_field("CLASSIC", "4"), "ACTIVE_CFG four slices");
    reg_write(a_irq_status, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), "IRQ_STATUS clear");

    // a shadow write during the full quiesce that needs another flush refuses the load
    full_auto = 1'b0;
    reg_write(a_cfg, cfg_field("CLASSIC", "8"), "CFG eight slices");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT eight slices");
    idle_cycles(6);
    check(full_req && full_jobs.slices == SLICES_8, "four to eight slices asks for the flush with eight");
    reg_write(a_cfg, cfg_field("CLASSIC", "2"), "CFG two slices during the full quiesce");
    full_auto = 1'b1;
    wait_full_commit();
    check(cfg.slices == SLICES_4, "a count other than the flushed one is not loaded");
    expect_read(a_status, refused, "STATUS after the changed shadow");
    reg_write(a_irq_status, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), "IRQ_STATUS clear");

    // a flush that met a line it could not move refuses the load
    full_err = 1'b1;
    reg_write(a_cfg, cfg_field("CLASSIC", "2"), "CFG two slices");
    commit_and_wait("two slices with a job error");
    check(cfg.slices == SLICES_4, "a flush with a job error is not loaded");
    expect_read(a_status, refused, "STATUS after the job error");
    full_err = 1'b0;

    // both jobs, absent first, when the count changes on leaving the non-inclusive policy
    reg_write(a_cfg, cfg_field("NON_INCLUSIVE", "4"), "CFG non-inclusive");
    full_before = full_reqs;
    commit_and_wait("non-inclusive");
    check(cfg.incl == POLICY_NON_INCLUSIVE && full_reqs == full_before,
          "non-inclusive at four slices without a full quiesce");
    full_auto = 1'b0;
    reg_write(a_cfg, cfg_field("CLASSIC", "8"), "CFG classic at eight slices");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT classic at eight slices");
    idle_cycles(8);
    check(full_req && full_jobs.absent && full_jobs.flush && full_jobs.slices == SLICES_8,
          "the absent job and the flush asked together");
    full_auto = 1'b1;
    wait_full_commit();
    check(cfg.incl == POLICY_CLASSIC && cfg.slices == SLICES_8, "classic at eight slices loaded");
    reg_write(a_irq_status, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), "IRQ_STATUS clear");

    // a count change in the non-inclusive policy with a marked set is refused
    reg_write(a_cfg, cfg_field("NON_INCLUSIVE", "8"), "CFG non-inclusive");
    commit_and_wait("non-inclusive");
    slice_marked = 8'h01;
    reg_write(a_cfg, cfg_field("NON_INCLUSIVE", "2"), "CFG non-inclusive at two slices");
    full_before = full_reqs;
    commit_and_wait("with a marked set");
    check(cfg.slices == SLICES_8 && full_reqs == full_before,
          "count change in the non-inclusive policy with a marked set refused");
    slice_marked = '0;

    // back to the reset configuration through the absent job
    reg_write(a_cfg, hdr("SOL_LLC_CFG_RESET"), "CFG");
    commit_and_wait("reset configuration");
    check(cfg == reset_cfg(), "reset configuration committed again");
    expect_read(a_status, field("SOL_LLC_STATUS_INIT_DONE", 1), "STATUS after the full quiesce tests");
  endtask

  task automatic test_whole_cache();
    addr_t      a_cmd;
    addr_t      a_st;
    data_t      op_clean;
    data_t      op_clean_inv;
    data_t      scope_cache;
    data_t      irq_bits;
    int         cmds_before;
    int         waited;
    err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] records;
    slc_event_t [NUM_SLICES-1:0] no_events;

    a_cmd = addr_t'(hdr("SOL_LLC_MAINT_CMD_OFFSET"));
    a_st = addr_t'(hdr("SOL_LLC_MAINT_STATUS_OFFSET"));
    op_clean = hdr("SOL_LLC_MAINT_CMD_OP_CLEAN") << hdr("SOL_LLC_MAINT_CMD_OP_SHIFT");
    op_clean_inv = hdr("SOL_LLC_MAINT_CMD_OP_CLEAN_INVALIDATE") << hdr(
        "SOL_LLC_MAINT_CMD_OP_SHIFT");
    scope_cache = hdr("SOL_LLC_MAINT_CMD_SCOPE_ALL") << hdr("SOL_LLC_MAINT_CMD_SCOPE_SHIFT");
    no_events = '0;

    // the undefined scope stays refused
    expect_error(1'b1, a_cmd, op_clean | data_t'(3) << hdr("SOL_LLC_MAINT_CMD_SCOPE_SHIFT"), '1,
                 "MAINT_CMD of scope 3");

    // a whole-cache command goes to the full quiesce, not to the controller
    full_auto = 1'b0;
    cmds_before = maint_cmds;
    reg_write(a_cmd, op_clean_inv | scope_cache, "MAINT_CMD whole-cache clean-and-invalidate");
    idle_cycles(4);
    check(maint_cmds == cmds_before, "a whole-cache command is not handed to the controller");
    check(full_req && full_jobs.cache && full_jobs.op == MAINT_CLEAN_INVALIDATE &&
          !full_jobs.absent && !full_jobs.flush, "the whole-cache job asked with its operation");
    expect_read(a_st, hdr("SOL_LLC_MAINT_STATUS_BUSY_MASK"), "MAINT_STATUS busy");
    expect_error(1'b1, a_cmd, op_clean, '1, "MAINT_CMD while the whole-cache command runs");

    // a commit written meanwhile waits for the command
    reg_write(a_cfg, hdr("SOL_LLC_CFG_RESET") | field("SOL_LLC_CFG_REPL", hdr(
              "SOL_LLC_CFG_REPL_PLRU")), "CFG");
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT during the command");
    idle_cycles(8);
    check(!quiesce && cfg.repl == REPL_SRRIP, "the commit waits for the whole-cache command");

    // a write error while it runs sets ERROR
    records = '0;
    records[3][ERR_SRC_MEM] = random_record();
    records[3][ERR_SRC_MEM].kind = ERR_AXI_WRITE;
    drive_cycle(records, no_events);
    full_auto = 1'b1;
    waited = 0;
    while (full_req && waited < 32) begin
      @(negedge clk);
      waited++;
    end
    check(!full_req, "whole-cache request withdrawn once the cache is quiesced");
    expect_read(a_st, hdr("SOL_LLC_MAINT_STATUS_DONE_MASK") | hdr(
                "SOL_LLC_MAINT_STATUS_ERROR_MASK"), "MAINT_STATUS done with the write error");
    waited = 0;
    while (cfg.repl != REPL_PLRU && waited < 32) begin
      @(negedge clk);
      waited++;
    end
    check(cfg.repl == REPL_PLRU, "the waiting commit loads after the command");
    irq_bits = hdr("SOL_LLC_IRQ_MAINT_DONE_MASK") | hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK") |
        hdr("SOL_LLC_IRQ_AXI_WRITE_MASK");
    expect_read(a_irq_status, irq_bits, "IRQ_STATUS after the command and the commit");
    reg_write(a_irq_status, irq_bits, "IRQ_STATUS clear");
    reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
    model_clear_log();
    exp_irq_status = '0;

    // a job error sets ERROR
    full_err = 1'b1;
    reg_write(a_cmd, op_clean | scope_cache, "MAINT_CMD whole-cache clean");
    idle_cycles(14);
    expect_read(a_st, hdr("SOL_LLC_MAINT_STATUS_DONE_MASK") | hdr(
                "SOL_LLC_MAINT_STATUS_ERROR_MASK"), "MAINT_STATUS done with the job error");
    reg_write(a_irq_status, hdr("SOL_LLC_IRQ_MAINT_DONE_MASK"), "IRQ_STATUS clear");
    full_err = 1'b0;

    // a clean without errors completes without ERROR
    reg_write(a_cmd, op_clean | scope_cache, "MAINT_CMD whole-cache clean");
    idle_cycles(2);
    check(full_jobs.cache && full_jobs.op == MAINT_CLEAN, "whole-cache clean asked");
    idle_cycles(12);
    expect_read(a_st, hdr("SOL_LLC_MAINT_STATUS_DONE_MASK"), "MAINT_STATUS done without error");
    expect_read(a_irq_status, hdr("SOL_LLC_IRQ_MAINT_DONE_MASK"), "IRQ_STATUS.MAINT_DONE");
    reg_write(a_irq_status, hdr("SOL_LLC_IRQ_MAINT_DONE_MASK"), "IRQ_STATUS clear");
    check(maint_cmds == cmds_before, "no whole-cache command reached the controller");

    reg_write(a_cfg, hdr("SOL_LLC_CFG_RESET"), "CFG");
    commit_and_wait("reset configuration");
    check(cfg == reset_cfg(), "reset configuration after the whole-cache tests");
  endtask

  task automatic test_error_log();
    err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] records;
    slc_event_t [NUM_SLICES-1:0] no_events;
    no_events = '0;

    // three records in one cycle, the lowest slice and source is logged
    records = '0;
    records[5][2] = random_record();
    records[2][3] = random_record();
    records[2][1] = random_record();
    drive_cycle(records, no_events);
    check(exp_slice == 2 && exp_source == 1, "model picks slice 2 source 1");
    check_log("three records");

    // a later record is counted only
    records = '0;
    records[0][0] = random_record();
    drive_cycle(records, no_events);
    check_log("a later record");

    // writing 0 keeps the log, writing 1 clears it
    reg_write(a_err_status, '0, "ERR_STATUS 0");
    check_log("after writing 0");
    reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
    model_clear_log();
    check_log("after clear");

    // one record, no overflow, then a second one
    records = '0;
    records[7][3] = random_record();
    drive_cycle(records, no_events);
    check(!exp_overflow, "model: single record, no overflow");
    check_log("single record");
    records = '0;
    records[7][3] = random_record();
    drive_cycle(records, no_events);
    check_log("second record sets overflow");
    reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
    model_clear_log();

    // two records in one cycle into an empty log
    records = '0;
    records[6][0] = random_record();
    records[6][3] = random_record();
    drive_cycle(records, no_events);
    check(exp_overflow && exp_count == 2, "model: two records, overflow");
    check_log("two records in one cycle");
    reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
    model_clear_log();

    // every slice and source, one at a time, checks the source encoding
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int src = 0; src < ERR_SOURCES; src++) begin
        string source_name;
        records = '0;
        records[s][src] = random_record();
        drive_cycle(records, no_events);
        unique case (src)
          0: source_name = "SOL_LLC_ERR_SOURCE_TAGPIPE";
          1: source_name = "SOL_LLC_ERR_SOURCE_DATA";
          2: source_name = "SOL_LLC_ERR_SOURCE_MEM";
          default: source_name = "SOL_LLC_ERR_SOURCE_SNOOP";
        endcase
        check(exp_source == int'(hdr(source_name)), {source_name, " matches err_src_e"});
        check_log($sformatf("record from slice %0d source %0d", s, src));
        reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
        model_clear_log();
      end
    end

    // random records over many cycles
    for (int round = 0; round < 16; round++) begin
      for (int cycle = 0; cycle < 50; cycle++) begin
        records = '0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int src = 0; src < ERR_SOURCES; src++) begin
            if ($urandom_range(0, 15) == 0) records[s][src] = random_record();
          end
        end
        drive_cycle(records, no_events);
      end
      check_log($sformatf("random round %0d", round));
      reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
      model_clear_log();
    end
    check_log("log empty after the random rounds");

    // a record reaching the log in the cycle of the clear stays logged
    records = '0;
    records[3][2] = random_record();
    fork
      reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
      begin
        @(negedge clk);
        slice_err = records;
        @(negedge clk);
        slice_err = '0;
      end
    join
    model_clear_log();
    model_cycle(records, no_events);
    check_log("record meeting the clear");
    reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
    model_clear_log();
    check_log("clear after the race");

    // interrupt status of the records so far
    expect_read(a_irq_status, exp_irq_status, "IRQ_STATUS after the log tests");
    reg_write(a_irq_status, '1, "IRQ_STATUS clear");
    exp_irq_status = '0;
  endtask

  task automatic test_kinds();
    err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] records;
    slc_event_t [NUM_SLICES-1:0] no_events;
    string kind_names[9] = '{
        "SOL_LLC_ERR_KIND_DATA_CE",
        "SOL_LLC_ERR_KIND_DATA_UE",
        "SOL_LLC_ERR_KIND_TAG_CE",
        "SOL_LLC_ERR_KIND_TAG_UE",
        "SOL_LLC_ERR_KIND_DIR_CE",
        "SOL_LLC_ERR_KIND_DIR_UE",
        "SOL_LLC_ERR_KIND_AXI_READ",
        "SOL_LLC_ERR_KIND_AXI_WRITE",
        "SOL_LLC_ERR_KIND_SNOOP_TIMEOUT"
    };
    no_events = '0;
    for (int kind = int'(ERR_DATA_CE); kind <= int'(ERR_SNOOP_TIMEOUT); kind++) begin
      int slice;
      slice = $urandom_range(0, NUM_SLICES - 1);
      records = '0;
      records[slice][kind%ERR_SOURCES] = random_record();
      records[slice][kind%ERR_SOURCES].kind = err_kind_e'(kind);
      drive_cycle(records, no_events);
      check(int'(hdr(kind_names[kind-1])) == kind, {kind_names[kind-1], " matches err_kind_e"});
      check_log({kind_names[kind-1], " logged"});
      expect_read(a_irq_status, exp_irq_status, {kind_names[kind-1], " sets its interrupt bit"});
      check($countones(exp_irq_status) == 1, "one interrupt bit per kind");
      reg_write(a_irq_status, exp_irq_status, "IRQ_STATUS clear");
      exp_irq_status = '0;
      expect_read(a_irq_status, '0, "IRQ_STATUS cleared");
      reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
      model_clear_log();
    end
    check_counters("corrected counts after one record of each kind");
  endtask

  task automatic test_counters();
    err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] records;
    slc_event_t [NUM_SLICES-1:0] events;
    err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] no_records;
    no_records = '0;

    // random events and corrected errors, several per slice and cycle
    for (int cycle = 0; cycle < 600; cycle++) begin
      records = '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        events[s] = slc_event_t'(EVENT_W'($urandom()));
        for (int src = 0; src < ERR_SOURCES; src++) begin
          if ($urandom_range(0, 3) == 0) begin
            records[s][src] = random_record();
            if ($urandom_range(0, 1) == 0) records[s][src].kind = ERR_TAG_CE;
          end
        end
      end
      drive_cycle(records, events);
    end
    check_counters("after random events");

    // writing 0 to the control changes nothing
    reg_write(a_counter_ctrl, '0, "COUNTER_CTRL 0");
    check_counters("after writing 0 to COUNTER_CTRL");

    // clear
    reg_write(a_counter_ctrl, hdr("SOL_LLC_COUNTER_CTRL_CLEAR_MASK"), "COUNTER_CTRL clear");
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < COUNTERS; c++) exp_counter[s][c] = '0;
    end
    check_counters("after clear");

    // an event meeting the clear is counted from zero
    events = '0;
    events[6].miss = 1'b1;
    events[1].dir_victim = 1'b1;
    fork
      reg_write(a_counter_ctrl, hdr("SOL_LLC_COUNTER_CTRL_CLEAR_MASK"), "COUNTER_CTRL clear");
      begin
        @(negedge clk);
        slice_event = events;
        @(negedge clk);
        slice_event = '0;
      end
    join
    model_cycle(no_records, events);
    check_counters("event meeting the clear");

    // the log counted the records
    check(exp_count != '0, "model counted errors");
    check_log("log after the counter test");
    reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
    model_clear_log();
    reg_write(a_irq_status, '1, "IRQ_STATUS clear");
    exp_irq_status = '0;
    reg_write(a_counter_ctrl, hdr("SOL_LLC_COUNTER_CTRL_CLEAR_MASK"), "COUNTER_CTRL clear");
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < COUNTERS; c++) exp_counter[s][c] = '0;
    end
  endtask

  task automatic test_interrupt();
    err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] records;
    slc_event_t [NUM_SLICES-1:0] no_events;
    data_t ue;
    data_t timeout;
    no_events = '0;
    ue = hdr("SOL_LLC_IRQ_UNCORRECTABLE_MASK");
    timeout = hdr("SOL_LLC_IRQ_SNOOP_TIMEOUT_MASK");

    // status without enable raises nothing
    records = '0;
    records[4][1] = random_record();
    records[4][1].kind = ERR_DATA_UE;
    drive_cycle(records, no_events);
    idle_cycles(2);
    check(!irq, "disabled status keeps irq low");
    expect_read(a_irq_status, ue, "IRQ_STATUS uncorrectable");

    // enable, irq follows one cycle after the register
    reg_write(a_irq_enable, timeout, "IRQ_ENABLE other bit");
    idle_cycles(2);
    check(!irq, "enable of another bit keeps irq low");
    reg_write(a_irq_enable, ue | timeout, "IRQ_ENABLE");
    @(negedge clk);
    check(!irq, "irq is registered, low in the first cycle with the enable set");
    @(negedge clk);
    check(irq, "irq high one cycle later");

    // clear, irq falls one cycle later
    reg_write(a_irq_status, ue, "IRQ_STATUS clear");
    @(negedge clk);
    check(irq, "irq still high in the first cycle with the status clear");
    @(negedge clk);
    check(!irq, "irq low one cycle later");

    // a new event raises it again
    records = '0;
    records[0][3] = random_record();
    records[0][3].kind = ERR_SNOOP_TIMEOUT;
    drive_cycle(records, no_events);
    idle_cycles(2);
    check(irq, "snoop timeout raises irq");

    // a set meeting the clear of the same bit wins
    fork
      reg_write(a_irq_status, timeout, "IRQ_STATUS clear");
      begin
        @(negedge clk);
        slice_err = records;
        @(negedge clk);
        slice_err = '0;
      end
    join
    expect_read(a_irq_status, timeout, "a set meeting the clear wins");
    check(irq, "irq stays high");
    reg_write(a_irq_status, timeout, "IRQ_STATUS clear");
    idle_cycles(2);
    check(!irq, "irq low after the last clear");

    // disable
    reg_write(a_irq_enable, '0, "IRQ_ENABLE off");
    reg_write(a_err_status, hdr("SOL_LLC_ERR_STATUS_VALID_MASK"), "ERR_STATUS clear");
    model_clear_log();
    exp_irq_status = '0;
    expect_read(a_irq_status, '0, "IRQ_STATUS empty");
  endtask

  task automatic test_reset_mid_traffic();
    err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] records;
    slc_event_t [NUM_SLICES-1:0] events;
    data_t rdata;
    logic err;
    int waits;

    // leave state everywhere and a commit waiting
    reg_write(a_cfg, field("SOL_LLC_CFG_INCL", hdr("SOL_LLC_CFG_INCL_CLASSIC")) | field(
              "SOL_LLC_CFG_REPL", 1), "CFG");
    reg_write(a_retire, 32'h0000_00FF, "RETIRE");
    reg_write(a_reloc_limit, 32'h0000_0001, "RELOC_LIMIT");
    reg_write(a_irq_enable, '1, "IRQ_ENABLE");
    reg_write(addr_t'(hdr("SOL_LLC_MAINT_ADDR_LO_OFFSET")), 32'h0001_2340, "MAINT_ADDR_LO");
    reg_write(addr_t'(hdr("SOL_LLC_MAINT_CMD_OFFSET")), hdr("SOL_LLC_MAINT_CMD_OP_INVALIDATE"),
              "MAINT_CMD left running");
    records = '0;
    records[1][0] = random_record();
    events = '0;
    events[2].hit = 1'b1;
    drive_cycle(records, events);
    slice_idle = 8'hFE;
    reg_write(a_commit, hdr("SOL_LLC_COMMIT_START_MASK"), "COMMIT");
    idle_cycles(2);
    check(quiesce && irq, "state cmds_before the reset");

    // reset in the access phase of a write, with traffic on the inputs
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = a_cfg;
    pwdata = '0;
    pstrb = '1;
    for (int s = 0; s < NUM_SLICES; s++) slice_event[s] = slc_event_t'(EVENT_W'($urandom()));
    slice_err[3][1] = random_record();
    @(negedge clk);
    penable = 1'b1;
    apply_reset(3);
    slice_idle = '1;
    slice_init_done = '0;

    // an access whose setup phase is the first cycle out of reset
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      apb_access(1'b0, addr_t'(hdr("SOL_LLC_ID_OFFSET")), '0, '0, rdata, err, waits);
    join
    check(!err && waits == 0 && rdata == hdr("SOL_LLC_ID_RESET"), $sformatf(
          "read in the first cycle after reset (err %0b, waits %0d, data 0x%08h)", err, waits, rdata
          ));
    check(cfg == reset_cfg() && !quiesce && !irq, "outputs at reset values");
    check_all_reset("after a reset in mid-traffic");
    slice_init_done = '1;
  endtask

  task automatic test_reset_straddle();
    int waits;

    // setup phase in the last reset cycle, access phase after it: one wait state
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr_t'(hdr("SOL_LLC_VERSION_OFFSET"));
    pstrb = '0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    check(!pready, "no ready in the first cycle out of reset");
    waits = 0;
    while (!pready && waits < MAX_WAITS) begin
      @(negedge clk);
      waits++;
    end
    check(waits == 1 && !pslverr && prdata == hdr("SOL_LLC_VERSION_RESET"), $sformatf(
          "access straddling the reset takes one wait state (waits %0d, data 0x%08h)", waits, prdata
          ));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;

    // a write right after
    reg_write(a_irq_enable, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), "IRQ_ENABLE after reset");
    expect_read(a_irq_enable, hdr("SOL_LLC_IRQ_COMMIT_DONE_MASK"), "IRQ_ENABLE after reset");
    reg_write(a_irq_enable, '0, "IRQ_ENABLE");
  endtask

  // main
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    slice_idle = '1;
    slice_init_done = '0;
    slice_event = '0;
    slice_err = '0;
    maint_done = 1'b0;
    maint_err = 1'b0;
    slice_marked = '0;
    slice_relocating = '0;
    model_reset();

    a_status = addr_t'(hdr("SOL_LLC_STATUS_OFFSET"));
    a_cfg = addr_t'(hdr("SOL_LLC_CFG_OFFSET"));
    a_retire = addr_t'(hdr("SOL_LLC_RETIRE_OFFSET"));
    a_reloc_limit = addr_t'(hdr("SOL_LLC_RELOC_LIMIT_OFFSET"));
    a_snoop_timeout = addr_t'(hdr("SOL_LLC_SNOOP_TIMEOUT_OFFSET"));
    a_commit = addr_t'(hdr("SOL_LLC_COMMIT_OFFSET"));
    a_active_cfg = addr_t'(hdr("SOL_LLC_ACTIVE_CFG_OFFSET"));
    a_active_retire = addr_t'(hdr("SOL_LLC_ACTIVE_RETIRE_OFFSET"));
    a_irq_status = addr_t'(hdr("SOL_LLC_IRQ_STATUS_OFFSET"));
    a_irq_enable = addr_t'(hdr("SOL_LLC_IRQ_ENABLE_OFFSET"));
    a_err_status = addr_t'(hdr("SOL_LLC_ERR_STATUS_OFFSET"));
    a_err_count = addr_t'(hdr("SOL_LLC_ERR_COUNT_OFFSET"));
    a_err_info = addr_t'(hdr("SOL_LLC_ERR_INFO_OFFSET"));
    a_err_set = addr_t'(hdr("SOL_LLC_ERR_SET_OFFSET"));
    a_err_addr_lo = addr_t'(hdr("SOL_LLC_ERR_ADDR_LO_OFFSET"));
    a_err_addr_hi = addr_t'(hdr("SOL_LLC_ERR_ADDR_HI_OFFSET"));
    a_counter_ctrl = addr_t'(hdr("SOL_LLC_COUNTER_CTRL_OFFSET"));
    corrected_index = 3'(hdr("SOL_LLC_COUNTER_CORRECTED"));
    check(int'(hdr("SOL_LLC_COUNTERS")) == COUNTERS, "six counters per slice");
    check(int'(hdr("SOL_LLC_SLICES")) == NUM_SLICES, "slice count matches the package");
    check(int'(hdr("SOL_LLC_PARTITIONS")) == NUM_PARTS, "partition count matches the package");
    check(int'(hdr("SOL_LLC_COUNTER_HITS")) == 0 && int'(hdr("SOL_LLC_COUNTER_MISSES"
          )) == 1 && int'(hdr("SOL_LLC_COUNTER_RELOCATIONS")) == 2 && int'(hdr(
          "SOL_LLC_COUNTER_INCL_VICTIMS")) == 3 && int'(hdr("SOL_LLC_COUNTER_DIR_VICTIMS")) == 4,
          "counter order");

    repeat (3) @(negedge clk);
    check(!pready && prdata == '0, "apb quiet in reset");
    rst_n = 1'b1;

    test_header_fields();
    test_reset_values();
    test_access_types();
    test_undefined();
    test_back_to_back();
    test_maint();
    test_immediate();
    test_init_done();
    test_commit();
    test_full_quiesce();
    test_whole_cache();
    test_error_log();
    test_kinds();
    test_counters();
    test_interrupt();
    test_reset_mid_traffic();
    test_reset_straddle();

    check(monitor_errors == 0, "commit monitor saw no violation");
    check(commits_seen >= 9, $sformatf("commit monitor saw the commits (%0d)", commits_seen));
    $display("%0d passed, %0d failed", passed, failed);
    sol_tb_exit(failed == 0 ? 0 : 1);
  end

endmodule

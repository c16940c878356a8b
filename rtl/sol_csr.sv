`include "sol_assert.svh"

module sol_csr
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // apb4 slave
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic [APB_DATA_W-1:0] apb_pwdata_i,
    input logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    // the block has no protection levels, so pprot is accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic apb_pready_o,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic apb_pslverr_o,

    // configuration and commit
    output cfg_t cfg_o,
    output logic quiesce_o,
    input logic [NUM_SLICES-1:0] slice_idle_i,
    output logic full_req_o,
    output quiesce_jobs_t full_jobs_o,
    input logic full_ready_i,
    input logic full_err_i,
    input logic [NUM_SLICES-1:0] slice_marked_i,
    input logic [NUM_SLICES-1:0] slice_relocating_i,
    input logic [NUM_SLICES-1:0] slice_init_done_i,

    // maintenance
    output logic          maint_cmd_valid_o,
    output maint_req_t    maint_cmd_o,
    output logic          maint_by_way_o,
    output maint_target_t maint_target_o,
    input  logic          maint_done_i,
    input  logic          maint_err_i,
    output logic          retire_start_o,
    input  logic          retire_busy_i,

    // events and errors
    input slc_event_t [NUM_SLICES-1:0] slice_event_i,
    input err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] slice_err_i,
    output logic irq_o
);

  // single registers
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARAMS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_RETIRE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_RELOC_LIMIT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_SNOOP_TIMEOUT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE_CFG = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE_RETIRE = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_STATUS = 12'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_COUNT = 12'h114;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INFO = 12'h118;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_SET = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 12'h120;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 12'h124;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_LO = 12'h204;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_HI = 12'h208;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_TARGET = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_STATUS = 12'h210;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_CTRL = 12'h300;

  // register arrays, decoded on the bits above the index
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned PART_BLOCK_LSB = WORD_LSB + PART_W;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_MASK = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE_PART_MASK = 12'h0C0;
  localparam int unsigned COUNTER_INDEX_W = 3;
  localparam int unsigned COUNTER_SLICE_LSB = WORD_LSB + COUNTER_INDEX_W;
  localparam int unsigned COUNTER_BLOCK_LSB = COUNTER_SLICE_LSB + SLICE_W;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER = 12'h400;

  // fixed values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h534F_4C4C;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // field positions
  localparam int unsigned PARAMS_CORES_LSB = 0;
  localparam int unsigned PARAMS_SLICES_LSB = 8;
  localparam int unsigned PARAMS_SET_BITS_LSB = 16;
  localparam int unsigned PARAMS_WAY_BITS_LSB = 20;
  localparam int unsigned PARAMS_TRACKERS_LSB = 24;
  localparam int unsigned PARAMS_FIELD_W = 8;
  localparam int unsigned PARAMS_BITS_W = 4;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_COMMIT_BUSY = 1;
  localparam int unsigned STATUS_COMMIT_REFUSED = 2;
  localparam int unsigned STATUS_RETIRE_BUSY = 3;
  localparam int unsigned CFG_INCL_LSB = 0;
  localparam int unsigned CFG_REPL_LSB = 2;
  localparam int unsigned CFG_SLICES_LSB = 4;
  localparam int unsigned CFG_INCL_W = $bits(incl_policy_e);
  localparam int unsigned CFG_REPL_W = $bits(repl_policy_e);
  localparam int unsigned CFG_SLICES_W = $bits(slice_count_e);
  localparam int unsigned ERR_STATUS_VALID = 0;
  localparam int unsigned ERR_STATUS_OVERFLOW = 1;
  localparam int unsigned ERR_INFO_KIND_LSB = 0;
  localparam int unsigned ERR_INFO_SLICE_LSB = 4;
  localparam int unsigned ERR_INFO_SOURCE_LSB = 8;
  localparam int unsigned ERR_INFO_WAY_LSB = 12;
  localparam int unsigned ERR_INFO_CORE_LSB = 16;
  localparam int unsigned ERR_INFO_SYNDROME_LSB = 24;
  localparam int unsigned ERR_SOURCE_W = $bits(err_src_e);
  localparam int unsigned ADDR_LO_LINE_W = APB_DATA_W - LINE_OFFSET_W;
  localparam int unsigned ADDR_HI_LINE_W = LINE_W - ADDR_LO_LINE_W;
  localparam int unsigned COUNTER_CLEAR = 0;
  localparam int unsigned MAINT_CMD_OP_LSB = 0;
  localparam int unsigned MAINT_CMD_SCOPE_LSB = 4;
  localparam int unsigned MAINT_CMD_OP_W = $bits(maint_op_e);
  localparam int unsigned MAINT_CMD_SCOPE_W = 2;
  localparam int unsigned MAINT_SCOPE_ADDRESS = 0;
  localparam int unsigned MAINT_SCOPE_SET_WAY = 1;
  localparam int unsigned MAINT_SCOPE_CACHE = 2;
  localparam int unsigned MAINT_TARGET_SET_LSB = 0;
  localparam int unsigned MAINT_TARGET_WAY_LSB = 16;
  localparam int unsigned MAINT_TARGET_SLICE_LSB = 24;
  localparam int unsigned MAINT_STATUS_BUSY = 0;
  localparam int unsigned MAINT_STATUS_DONE = 1;
  localparam int unsigned MAINT_STATUS_ERROR = 2;

  // interrupt bits
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_ERR_W = 4;
  localparam int unsigned IRQ_AXI_WRITE = 2;
  localparam int unsigned IRQ_COMMIT_DONE = 4;
  localparam int unsigned IRQ_MAINT_DONE = 5;

  // error intake
  localparam int unsigned CE_NUM_W = $clog2(ERR_SOURCES + 1);

  // apb
  logic ready_q;
  logic access_done;
  logic capture;
  logic strobe_full;
  logic reg_defined;
  logic reg_writable;
  logic [APB_DATA_W-1:0] reg_value;
  logic write_ok;
  logic [APB_DATA_W-1:0] rdata_d;
  logic [APB_DATA_W-1:0] rdata_q;
  logic slverr_d;
  logic slverr_q;
  logic in_part_mask;
  logic in_active_part_mask;
  logic in_counter;
  part_t part_index;
  slice_id_t counter_slice;
  logic [COUNTER_INDEX_W-1:0] counter_index;

  // write strobes
  logic write_cfg;
  logic write_retire;
  logic write_reloc_limit;
  logic write_snoop_timeout;
  logic write_commit;
  logic write_part_mask;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_err_status;
  logic write_counter_ctrl;
  logic write_maint_addr_lo;
  logic write_maint_addr_hi;

  // maintenance
  logic maint_refused;
  logic write_maint_target;
  logic maint_scope_way;
  logic maint_scope_cache;
  logic cache_busy_q;
  logic cache_done;
  logic cache_err_q;
  maint_op_e cache_op_q;
  logic maint_done;
  logic maint_err;
  logic maint_target_active;
  maint_target_t maint_target_q;
  logic maint_start;
  line_t maint_line_d;
  line_t maint_line_q;
  logic maint_busy_d;
  logic maint_busy_q;
  logic maint_done_d;
  logic maint_done_q;
  logic maint_err_d;
  logic maint_err_q;

  // configuration and commit
  incl_policy_e shadow_incl;
  repl_policy_e shadow_repl;
  slice_count_e shadow_slices;
  way_vec_t shadow_retired;
  way_vec_t [NUM_PARTS-1:0] shadow_part_mask;
  logic commit_busy;
  logic commit_refused;
  logic commit_full;
  logic commit_load;

  // error log
  err_rec_t log_rec;
  slice_id_t log_slice;
  err_src_e log_source;
  logic log_overflow;
  logic [APB_DATA_W-1:0] log_count;
  logic [IRQ_ERR_W-1:0] err_irq;
  logic [NUM_SLICES-1:0][CE_NUM_W-1:0] ce_num;

  // interrupt
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_d;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_d;
  logic [IRQ_W-1:0] irq_enable_q;
  logic irq_d;
  logic irq_q;

  // counters
  logic counter_clear;
  logic counter_defined;
  logic [APB_DATA_W-1:0] counter_value;

  // apb timing
  // read data and the error flag are taken in the setup phase and held in registers for the
  // access phase, so PRDATA leaves a flop. A setup phase seen during reset gets one wait state.
  assign access_done = apb_psel_i && apb_penable_i && ready_q;
  assign capture = apb_psel_i && !access_done;
  assign strobe_full = &apb_pstrb_i;

  // address decode
  assign in_part_mask =
      apb_paddr_i[APB_ADDR_W-1:PART_BLOCK_LSB] == ADDR_PART_MASK[APB_ADDR_W-1:PART_BLOCK_LSB];
  assign in_active_part_mask =
      apb_paddr_i[APB_ADDR_W-1:PART_BLOCK_LSB]
      == ADDR_ACTIVE_PART_MASK[APB_ADDR_W-1:PART_BLOCK_LSB];
  assign in_counter =
      apb_paddr_i[APB_ADDR_W-1:COUNTER_BLOCK_LSB] == ADDR_COUNTER[APB_ADDR_W-1:COUNTER_BLOCK_LSB];
  assign part_index = apb_paddr_i[WORD_LSB+:PART_W];
  assign counter_slice = apb_paddr_i[COUNTER_SLICE_LSB+:SLICE_W];
  assign counter_index = apb_paddr_i[WORD_LSB+:COUNTER_INDEX_W];

  // read values
  always_comb begin
    reg_defined = 1'b1;
    reg_writable = 1'b0;
    reg_value = '0;
    if (apb_paddr_i[WORD_LSB-1:0] != '0) begin
      reg_defined = 1'b0;
    end else if (in_part_mask) begin
      reg_writable = 1'b1;
      reg_value[LLC_WAYS-1:0] = shadow_part_mask[part_index];
    end else if (in_active_part_mask) begin
      reg_value[LLC_WAYS-1:0] = cfg_o.part_mask[part_index];
    end else if (in_counter) begin
      reg_defined = counter_defined;
      reg_value   = counter_value;
    end else begin
      unique case (apb_paddr_i)
        ADDR_ID: reg_value = ID_VALUE;
        ADDR_VERSION: reg_value = VERSION_VALUE;
        ADDR_PARAMS: begin
          reg_value[PARAMS_CORES_LSB+:PARAMS_FIELD_W] = PARAMS_FIELD_W'(NUM_CORES);
          reg_value[PARAMS_SLICES_LSB+:PARAMS_FIELD_W] = PARAMS_FIELD_W'(NUM_SLICES);
          reg_value[PARAMS_SET_BITS_LSB+:PARAMS_BITS_W] = PARAMS_BITS_W'(LLC_SET_BITS);
          reg_value[PARAMS_WAY_BITS_LSB+:PARAMS_BITS_W] = PARAMS_BITS_W'(WAY_W);
          reg_value[PARAMS_TRACKERS_LSB+:PARAMS_FIELD_W] = PARAMS_FIELD_W'(GENERAL_TRACKERS);
        end
        ADDR_STATUS: begin
          reg_value[STATUS_INIT_DONE] = &slice_init_done_i;
          reg_value[STATUS_COMMIT_BUSY] = commit_busy;
          reg_value[STATUS_COMMIT_REFUSED] = commit_refused;
          reg_value[STATUS_RETIRE_BUSY] = retire_busy_i;
        end
        ADDR_CFG: begin
          reg_writable = 1'b1;
          reg_value[CFG_INCL_LSB+:CFG_INCL_W] = shadow_incl;
          reg_value[CFG_REPL_LSB+:CFG_REPL_W] = shadow_repl;
          reg_value[CFG_SLICES_LSB+:CFG_SLICES_W] = shadow_slices;
        end
        ADDR_RETIRE: begin
          reg_writable = 1'b1;
          reg_value[LLC_WAYS-1:0] = shadow_retired;
        end
        ADDR_RELOC_LIMIT: begin
          reg_writable = 1'b1;
          reg_value[RELOC_LIMIT_W-1:0] = cfg_o.reloc_limit;
        end
        ADDR_SNOOP_TIMEOUT: begin
          reg_writable = 1'b1;
          reg_value[SNOOP_TIMEOUT_W-1:0] = cfg_o.snoop_timeout;
        end
        ADDR_COMMIT: reg_writable = 1'b1;
        ADDR_ACTIVE_CFG: begin
          reg_value[CFG_INCL_LSB+:CFG_INCL_W] = cfg_o.incl;
          reg_value[CFG_REPL_LSB+:CFG_REPL_W] = cfg_o.repl;
          reg_value[CFG_SLICES_LSB+:CFG_SLICES_W] = cfg_o.slices;
        end
        ADDR_ACTIVE_RETIRE: reg_value[LLC_WAYS-1:0] = cfg_o.retired;
        ADDR_IRQ_STATUS: begin
          reg_writable = 1'b1;
          reg_value[IRQ_W-1:0] = irq_status_q;
        end
        ADDR_IRQ_ENABLE: begin
          reg_writable = 1'b1;
          reg_value[IRQ_W-1:0] = irq_enable_q;
        end
        ADDR_ERR_STATUS: begin
          reg_writable = 1'b1;
          reg_value[ERR_STATUS_VALID] = log_rec.valid;
          reg_value[ERR_STATUS_OVERFLOW] = log_overflow;
        end
        ADDR_ERR_COUNT: reg_value = log_count;
        ADDR_ERR_INFO: begin
          reg_value[ERR_INFO_KIND_LSB+:$bits(err_kind_e)] = log_rec.kind;
          reg_value[ERR_INFO_SLICE_LSB+:SLICE_W] = log_slice;
          reg_value[ERR_INFO_SOURCE_LSB+:ERR_SOURCE_W] = log_source;
          reg_value[ERR_INFO_WAY_LSB+:WAY_W] = log_rec.way;
          reg_value[ERR_INFO_CORE_LSB+:CORE_W] = log_rec.core;
          reg_value[ERR_INFO_SYNDROME_LSB+:SYNDROME_W] = log_rec.syndrome;
        end
        ADDR_ERR_SET: reg_value[LLC_SET_BITS-1:0] = log_rec.set;
        ADDR_ERR_ADDR_LO: reg_value = {log_rec.line[ADDR_LO_LINE_W-1:0], LINE_OFFSET_W'(0)};
        ADDR_ERR_ADDR_HI: reg_value[ADDR_HI_LINE_W-1:0] = log_rec.line[LINE_W-1:ADDR_LO_LINE_W];
        ADDR_MAINT_CMD: reg_writable = !maint_refused;
        ADDR_MAINT_ADDR_LO: begin
          reg_writable = 1'b1;
          reg_value = {maint_line_q[ADDR_LO_LINE_W-1:0], LINE_OFFSET_W'(0)};
        end
        ADDR_MAINT_ADDR_HI: begin
          reg_writable = 1'b1;
          reg_value[ADDR_HI_LINE_W-1:0] = maint_line_q[LINE_W-1:ADDR_LO_LINE_W];
        end
        ADDR_MAINT_TARGET: begin
          reg_writable = 1'b1;
          reg_value[MAINT_TARGET_SET_LSB+:LLC_SET_BITS] = maint_target_q.set;
          reg_value[MAINT_TARGET_WAY_LSB+:WAY_W] = maint_target_q.way;
          reg_value[MAINT_TARGET_SLICE_LSB+:SLICE_W] = maint_target_q.slice;
        end
        ADDR_MAINT_STATUS: begin
          reg_value[MAINT_STATUS_BUSY]  = maint_busy_q;
          reg_value[MAINT_STATUS_DONE]  = maint_done_q;
          reg_value[MAINT_STATUS_ERROR] = maint_err_q;
        end
        ADDR_COUNTER_CTRL: reg_writable = 1'b1;
        default: reg_defined = 1'b0;
      endcase
    end
  end

  // response
  assign rdata_d  = capture && !apb_pwrite_i && reg_defined ? reg_value : '0;
  assign slverr_d = capture && (!reg_defined || (apb_pwrite_i && !(reg_writable && strobe_full)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else begin
      ready_q  <= 1'b1;
      rdata_q  <= rdata_d;
      slverr_q <= slverr_d;
    end
  end

  assign apb_pready_o = ready_q;
  assign apb_prdata_o = rdata_q;
  assign apb_pslverr_o = slverr_q;

  // write strobes
  assign write_ok = access_done && apb_pwrite_i && reg_defined && reg_writable && strobe_full;
  assign write_cfg = write_ok && apb_paddr_i == ADDR_CFG;
  assign write_retire = write_ok && apb_paddr_i == ADDR_RETIRE;
  assign write_reloc_limit = write_ok && apb_paddr_i == ADDR_RELOC_LIMIT;
  assign write_snoop_timeout = write_ok && apb_paddr_i == ADDR_SNOOP_TIMEOUT;
  assign write_commit = write_ok && apb_paddr_i == ADDR_COMMIT;
  assign write_part_mask = write_ok && in_part_mask;
  assign write_irq_status = write_ok && apb_paddr_i == ADDR_IRQ_STATUS;
  assign write_irq_enable = write_ok && apb_paddr_i == ADDR_IRQ_ENABLE;
  assign write_err_status = write_ok && apb_paddr_i == ADDR_ERR_STATUS;
  assign write_counter_ctrl = write_ok && apb_paddr_i == ADDR_COUNTER_CTRL;
  assign write_maint_addr_lo = write_ok && apb_paddr_i == ADDR_MAINT_ADDR_LO;
  assign write_maint_addr_hi = write_ok && apb_paddr_i == ADDR_MAINT_ADDR_HI;
  assign write_maint_target = write_ok && apb_paddr_i == ADDR_MAINT_TARGET;

  // maintenance command
  // The refusal is taken in the setup phase and kept in slverr_q, so a command that completes
  // between the two phases cannot start a refused write.
  assign maint_scope_way = apb_pwdata_i[MAINT_CMD_SCOPE_LSB+:MAINT_CMD_SCOPE_W] ==
      MAINT_CMD_SCOPE_W'(MAINT_SCOPE_SET_WAY);
  assign maint_scope_cache = apb_pwdata_i[MAINT_CMD_SCOPE_LSB+:MAINT_CMD_SCOPE_W] ==
      MAINT_CMD_SCOPE_W'(MAINT_SCOPE_CACHE);

  always_comb begin
    unique case (cfg_o.slices)
      SLICES_4: maint_target_active = maint_target_q.slice < SLICE_W'(4);
      SLICES_2: maint_target_active = maint_target_q.slice < SLICE_W'(2);
      default:  maint_target_active = 1'b1;
    endcase
  end

  // a commit that runs the full quiesce takes every internal request of the slices
  assign maint_refused = maint_busy_q ||
      apb_pwdata_i[MAINT_CMD_OP_LSB+:MAINT_CMD_OP_W] == MAINT_CMD_OP_W'(MAINT_NONE) ||
      (commit_busy && (commit_full || maint_scope_cache)) ||
      !(apb_pwdata_i[MAINT_CMD_SCOPE_LSB+:MAINT_CMD_SCOPE_W] == MAINT_CMD_SCOPE_W'(MAINT_SCOPE_ADDRESS) ||
        (maint_scope_way && maint_target_active) || maint_scope_cache);
  assign maint_start = write_ok && apb_paddr_i == ADDR_MAINT_CMD && !slverr_q;

  always_comb begin
    maint_line_d = maint_line_q;
    maint_busy_d = maint_busy_q;
    maint_done_d = maint_done_q;
    maint_err_d  = maint_err_q;
    if (write_maint_addr_lo) begin
      maint_line_d[ADDR_LO_LINE_W-1:0] = apb_pwdata_i[APB_DATA_W-1:LINE_OFFSET_W];
    end
    if (write_maint_addr_hi) begin
      maint_line_d[LINE_W-1:ADDR_LO_LINE_W] = apb_pwdata_i[ADDR_HI_LINE_W-1:0];
    end
    if (maint_start) begin
      maint_busy_d = 1'b1;
      maint_done_d = 1'b0;
      maint_err_d  = 1'b0;
    end
    if (maint_done) begin
      maint_busy_d = 1'b0;
      maint_done_d = 1'b1;
      maint_err_d  = maint_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_line_q <= '0;
      maint_busy_q <= 1'b0;
      maint_done_q <= 1'b0;
      maint_err_q  <= 1'b0;
    end else begin
      maint_line_q <= maint_line_d;
      maint_busy_q <= maint_busy_d;
      maint_done_q <= maint_done_d;
      maint_err_q  <= maint_err_d;
    end
  end

  // whole-cache command
  // Nothing but the command's own walk runs at the full quiesce point, so every AXI write error
  // reported while it runs belongs to it.
  assign cache_done = cache_busy_q && full_ready_i;
  assign maint_done = maint_done_i || cache_done;
  assign maint_err = cache_done ? cache_err_q || err_irq[IRQ_AXI_WRITE] || full_err_i : maint_err_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_busy_q <= 1'b0;
      cache_err_q  <= 1'b0;
      cache_op_q   <= MAINT_NONE;
    end else if (maint_start && maint_scope_cache) begin
      cache_busy_q <= 1'b1;
      cache_err_q  <= 1'b0;
      cache_op_q   <= maint_op_e'(apb_pwdata_i[MAINT_CMD_OP_LSB+:MAINT_CMD_OP_W]);
    end else if (cache_done) begin
      cache_busy_q <= 1'b0;
    end else if (cache_busy_q && err_irq[IRQ_AXI_WRITE]) begin
      cache_err_q <= 1'b1;
    end
  end

  assign maint_cmd_valid_o = maint_start && !maint_scope_cache;
  assign maint_cmd_o.op = maint_op_e'(apb_pwdata_i[MAINT_CMD_OP_LSB+:MAINT_CMD_OP_W]);
  assign maint_cmd_o.line = maint_line_q;
  assign maint_cmd_o.evacuate = 1'b0;
  assign maint_by_way_o = maint_scope_way;
  assign maint_target_o = maint_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_target_q <= '0;
    end else if (write_maint_target) begin
      maint_target_q.set   <= apb_pwdata_i[MAINT_TARGET_SET_LSB+:LLC_SET_BITS];
      maint_target_q.way   <= apb_pwdata_i[MAINT_TARGET_WAY_LSB+:WAY_W];
      maint_target_q.slice <= apb_pwdata_i[MAINT_TARGET_SLICE_LSB+:SLICE_W];
    end
  end

  // configuration and commit
  sol_csr_commit u_commit (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .write_cfg_i          (write_cfg),
      .write_retire_i       (write_retire),
      .write_reloc_limit_i  (write_reloc_limit),
      .write_snoop_timeout_i(write_snoop_timeout),
      .write_part_mask_i    (write_part_mask),
      .part_index_i         (part_index),
      .write_commit_i       (write_commit),
      .apb_pwdata_i         (apb_pwdata_i),
      .shadow_incl_o        (shadow_incl),
      .shadow_repl_o        (shadow_repl),
      .shadow_slices_o      (shadow_slices),
      .shadow_retired_o     (shadow_retired),
      .shadow_part_mask_o   (shadow_part_mask),
      .commit_busy_o        (commit_busy),
      .commit_refused_o     (commit_refused),
      .commit_full_o        (commit_full),
      .commit_load_o        (commit_load),
      .maint_busy_i         (maint_busy_q),
      .cache_busy_i         (cache_busy_q),
      .cache_op_i           (cache_op_q),
      .cfg_o                (cfg_o),
      .quiesce_o            (quiesce_o),
      .slice_idle_i         (slice_idle_i),
      .full_req_o           (full_req_o),
      .full_jobs_o          (full_jobs_o),
      .full_ready_i         (full_ready_i),
      .full_err_i           (full_err_i),
      .slice_marked_i       (slice_marked_i),
      .slice_relocating_i   (slice_relocating_i),
      .slice_init_done_i    (slice_init_done_i),
      .retire_start_o       (retire_start_o)
  );

  // error intake and log
  sol_csr_errlog #(
      .IRQ_ERR_W(IRQ_ERR_W),
      .CE_NUM_W (CE_NUM_W)
  ) u_errlog (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slice_err_i       (slice_err_i),
      .write_err_status_i(write_err_status),
      .wdata_i           (apb_pwdata_i),
      .log_o             (log_rec),
      .log_slice_o       (log_slice),
      .log_source_o      (log_source),
      .log_overflow_o    (log_overflow),
      .log_count_o       (log_count),
      .err_irq_o         (err_irq),
      .ce_num_o          (ce_num)
  );

  // counters
  assign counter_clear = write_counter_ctrl && apb_pwdata_i[COUNTER_CLEAR];

  sol_csr_count #(
      .CE_NUM_W(CE_NUM_W),
      .INDEX_W (COUNTER_INDEX_W)
  ) u_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_event_i(slice_event_i),
      .ce_num_i     (ce_num),
      .clear_i      (counter_clear),
      .slice_i      (counter_slice),
      .index_i      (counter_index),
      .defined_o    (counter_defined),
      .value_o      (counter_value)
  );

  // interrupt
  // a set and a clear of one bit in the same cycle leave it set, so no event is lost.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_ERR_W-1:0] = err_irq;
    irq_set[IRQ_COMMIT_DONE] = commit_load;
    irq_set[IRQ_MAINT_DONE] = maint_done;
    irq_clear = write_irq_status ? apb_pwdata_i[IRQ_W-1:0] : '0;
    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
    irq_enable_d = write_irq_enable ? apb_pwdata_i[IRQ_W-1:0] : irq_enable_q;
    irq_d = |(irq_status_q & irq_enable_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= irq_d;
    end
  end

  assign irq_o = irq_q;

  // build checks
  `SOL_ASSERT_INIT(apb_widths, APB_ADDR_W == 12 && APB_DATA_W == 32)
  `SOL_ASSERT_INIT(slice_field_full, NUM_SLICES == 2 ** SLICE_W && SLICE_W <= 3)
  `SOL_ASSERT_INIT(part_field_full, NUM_PARTS == 2 ** PART_W && PART_W == 4)
  `SOL_ASSERT_INIT(err_info_fits, WAY_W <= 4 && CORE_W <= 4 && SYNDROME_W <= 8)
  `SOL_ASSERT_INIT(err_set_fits, LLC_SET_BITS <= 12 && LINE_W <= 48)
  `SOL_ASSERT_INIT(params_fit, NUM_CORES < 256 && TRACKERS < 256 && LLC_SET_BITS < 16)

  // apb handshake
  `SOL_ASSERT_KNOWN(apb_psel_known, apb_psel_i, clk_i, rst_ni)
  `SOL_ASSERT(apb_request_known, apb_psel_i |-> !$isunknown({apb_penable_i, apb_pwrite_i,
                                                             apb_paddr_i, apb_pstrb_i}), clk_i,
              rst_ni)
  `SOL_ASSERT(apb_wdata_known, apb_psel_i && apb_pwrite_i |-> !$isunknown(apb_pwdata_i), clk_i,
              rst_ni)
  `SOL_ASSUME(apb_enable_needs_select, apb_penable_i |-> apb_psel_i, clk_i, rst_ni)
  `SOL_ASSUME(apb_setup_then_access, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i,
              clk_i, rst_ni)
  `SOL_ASSUME(apb_access_ends, access_done |=> !apb_penable_i, clk_i, rst_ni)
  `SOL_ASSUME(apb_request_stable, apb_psel_i && apb_penable_i |-> $stable
                                  ({apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i}), clk_i,
              rst_ni)
  `SOL_ASSERT(apb_ready_stays, apb_pready_o |=> apb_pready_o, clk_i, rst_ni)
  `SOL_ASSERT(apb_zero_wait, apb_psel_i && !apb_penable_i |=> apb_pready_o, clk_i, rst_ni)
  `SOL_ASSERT(apb_rdata_in_read_access,
              apb_prdata_o != '0 |-> apb_psel_i && apb_penable_i && !apb_pwrite_i, clk_i, rst_ni)
  `SOL_ASSERT(apb_slverr_in_access, apb_pslverr_o |-> apb_psel_i && apb_penable_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(apb_outputs_known, {apb_pready_o, apb_prdata_o, apb_pslverr_o}, clk_i, rst_ni)

  // interrupt and maintenance
  `SOL_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_ni)
  `SOL_ASSERT(irq_follows_status, irq_o == $past(|(irq_status_q & irq_enable_q)), clk_i, rst_ni)
  `SOL_ASSERT(maint_done_when_busy, maint_done |-> maint_busy_q, clk_i, rst_ni)
  `SOL_ASSERT(cache_command_alone, cache_busy_q |-> !maint_done_i, clk_i, rst_ni)
  `SOL_ASSERT(maint_start_when_idle, maint_start |-> !maint_busy_q, clk_i, rst_ni)

endmodule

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
    input logic [NUM_SLICES-1:0] slice_init_done_i,

    // maintenance
    output logic       maint_cmd_valid_o,
    output maint_req_t maint_cmd_o,
    output logic          maint_by_way_o,
    output maint_target_t maint_target_o,
    input  logic       maint_done_i,
    input  logic       maint_err_i,
    output logic       retire_start_o,
    input  logic       retire_busy_i,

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

  // counters per slice
  localparam int unsigned COUNTERS = 6;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTER_HITS = 0;
  localparam int unsigned COUNTER_MISSES = 1;
  localparam int unsigned COUNTER_RELOCATIONS = 2;
  localparam int unsigned COUNTER_INCL_VICTIMS = 3;
  localparam int unsigned COUNTER_DIR_VICTIMS = 4;
  localparam int unsigned COUNTER_CORRECTED = 5;

  // more retired ways leave a relocation without a target
  localparam int unsigned RELOC_RETIRE_LIMIT = 7;

  // fixed values
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h534F_4C4C;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [RELOC_LIMIT_W-1:0] RELOC_LIMIT_RESET = 4'd4;
  localparam logic [SNOOP_TIMEOUT_W-1:0] SNOOP_TIMEOUT_RESET = 24'h00_4000;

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
  localparam int unsigned COMMIT_START = 0;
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
  localparam int unsigned IRQ_UNCORRECTABLE = 0;
  localparam int unsigned IRQ_CORRECTABLE = 1;
  localparam int unsigned IRQ_AXI_WRITE = 2;
  localparam int unsigned IRQ_SNOOP_TIMEOUT = 3;
  localparam int unsigned IRQ_COMMIT_DONE = 4;
  localparam int unsigned IRQ_MAINT_DONE = 5;

  // error intake
  localparam int unsigned ERR_RECORDS = NUM_SLICES * ERR_SOURCES;
  localparam int unsigned ERR_NUM_W = $clog2(ERR_RECORDS + 1);
  localparam int unsigned CE_NUM_W = $clog2(ERR_SOURCES + 1);

  function automatic logic [IRQ_ERR_W-1:0] err_irq_bits(err_kind_e kind);
    logic [IRQ_ERR_W-1:0] bits;
    bits = '0;
    unique case (kind)
      ERR_DATA_CE, ERR_TAG_CE, ERR_DIR_CE: bits[IRQ_CORRECTABLE] = 1'b1;
      ERR_DATA_UE, ERR_TAG_UE, ERR_DIR_UE, ERR_AXI_READ: bits[IRQ_UNCORRECTABLE] = 1'b1;
      ERR_AXI_WRITE: bits[IRQ_AXI_WRITE] = 1'b1;
      ERR_SNOOP_TIMEOUT: bits[IRQ_SNOOP_TIMEOUT] = 1'b1;
      default: ;
    endcase
    return bits;
  endfunction

  function automatic logic err_is_corrected(err_kind_e kind);
    return kind == ERR_DATA_CE || kind == ERR_TAG_CE || kind == ERR_DIR_CE;
  endfunction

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
  logic retire_start_q;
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

  // configuration
  incl_policy_e shadow_incl_d;
  incl_policy_e shadow_incl_q;
  repl_policy_e shadow_repl_d;
  repl_policy_e shadow_repl_q;
  slice_count_e shadow_slices_d;
  slice_count_e shadow_slices_q;
  way_vec_t shadow_retired_d;
  way_vec_t shadow_retired_q;
  way_vec_t [NUM_PARTS-1:0] shadow_part_mask_d;
  way_vec_t [NUM_PARTS-1:0] shadow_part_mask_q;
  incl_policy_e active_incl_d;
  incl_policy_e active_incl_q;
  repl_policy_e active_repl_d;
  repl_policy_e active_repl_q;
  slice_count_e active_slices_d;
  slice_count_e active_slices_q;
  way_vec_t active_retired_d;
  way_vec_t active_retired_q;
  way_vec_t [NUM_PARTS-1:0] active_part_mask_d;
  way_vec_t [NUM_PARTS-1:0] active_part_mask_q;
  logic [RELOC_LIMIT_W-1:0] reloc_limit_d;
  logic [RELOC_LIMIT_W-1:0] reloc_limit_q;
  logic [SNOOP_TIMEOUT_W-1:0] snoop_timeout_d;
  logic [SNOOP_TIMEOUT_W-1:0] snoop_timeout_q;

  // commit
  logic commit_start;
  logic commit_load;
  logic commit_allowed;
  logic commit_busy_d;
  logic commit_busy_q;
  logic commit_armed_d;
  logic commit_armed_q;
  logic commit_refused_d;
  logic commit_refused_q;
  logic commit_legal;
  logic [WAY_W:0] retire_count;
  logic [NUM_PARTS-1:0] part_retired;
  logic need_flush;
  logic need_absent;
  logic [NUM_SLICES-1:0] active_slice_mask;
  logic marked_in_use;
  logic pipe_go;
  logic commit_req_q;
  logic full_flush_q;
  logic full_absent_q;
  logic commit_full;
  slice_count_e full_slices_q;

  // error intake and log
  logic [ERR_RECORDS-1:0] err_valid;
  logic [ERR_RECORDS-1:0] err_first;
  err_rec_t err_pick;
  slice_id_t err_pick_slice;
  err_src_e err_pick_source;
  logic [NUM_SLICES-1:0][CE_NUM_W-1:0] slice_err_num;
  logic [2*NUM_SLICES-2:0][ERR_NUM_W-1:0] err_num_tree;
  logic [ERR_NUM_W-1:0] err_num;
  logic [IRQ_ERR_W-1:0] err_irq;
  logic [NUM_SLICES-1:0][CE_NUM_W-1:0] ce_num;
  err_rec_t err_rec_q;
  slice_id_t err_slice_q;
  err_src_e err_source_q;
  logic [ERR_NUM_W-1:0] err_num_q;
  logic [IRQ_ERR_W-1:0] err_irq_q;
  logic [NUM_SLICES-1:0][CE_NUM_W-1:0] ce_num_q;
  logic log_clear;
  logic log_kept;
  logic log_load;
  err_rec_t log_d;
  err_rec_t log_q;
  slice_id_t log_slice_d;
  slice_id_t log_slice_q;
  err_src_e log_source_d;
  err_src_e log_source_q;
  logic log_overflow_d;
  logic log_overflow_q;
  logic [COUNTER_W-1:0] log_count_base;
  logic log_count_carry;
  logic [COUNTER_W-1:0] log_count_sum;
  logic [COUNTER_W-1:0] log_count_d;
  logic [COUNTER_W-1:0] log_count_q;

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
  slc_event_t [NUM_SLICES-1:0] event_q;
  logic counter_clear;
  logic [NUM_SLICES-1:0][COUNTERS-1:0][COUNTER_W-1:0] counter_d;
  logic [NUM_SLICES-1:0][COUNTERS-1:0][COUNTER_W-1:0] counter_q;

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
      reg_value[LLC_WAYS-1:0] = shadow_part_mask_q[part_index];
    end else if (in_active_part_mask) begin
      reg_value[LLC_WAYS-1:0] = active_part_mask_q[part_index];
    end else if (in_counter) begin
      reg_defined = counter_index < COUNTER_INDEX_W'(COUNTERS);
      for (int c = 0; c < COUNTERS; c++) begin
        if (counter_index == COUNTER_INDEX_W'(c)) begin
          reg_value = counter_q[counter_slice][c];
        end
      end
    end else begin
      unique case (apb_paddr_i)
        ADDR_ID: reg_value = ID_VALUE;
        ADDR_VERSION: reg_value = VERSION_VALUE;
        ADDR_PARAMS: begin
          reg_value[PARAMS_CORES_LSB+:PARAMS_FIELD_W] = PARAMS_FIELD_W'(NUM_CORES);
          reg_value[PARAMS_SLICES_LSB+:PARAMS_FIELD_W] = PARAMS_FIELD_W'(NUM_SLICES);
          reg_value[PARAMS_SET_BITS_LSB+:PARAMS_BITS_W] = PARAMS_BITS_W'(LLC_SET_BITS);
          reg_value[PARAMS_WAY_BITS_LSB+:PARAMS_BITS_W] = PARAMS_BITS_W'(WAY_W);
          reg_value[PARAMS_TRACKERS_LSB+:PARAMS_FIELD_W] = PARAMS_FIELD_W'(TRACKERS);
        end
        ADDR_STATUS: begin
          reg_value[STATUS_INIT_DONE] = &slice_init_done_i;
          reg_value[STATUS_COMMIT_BUSY] = commit_busy_q;
          reg_value[STATUS_COMMIT_REFUSED] = commit_refused_q;
          reg_value[STATUS_RETIRE_BUSY] = retire_busy_i;
        end
        ADDR_CFG: begin
          reg_writable = 1'b1;
          reg_value[CFG_INCL_LSB+:CFG_INCL_W] = shadow_incl_q;
          reg_value[CFG_REPL_LSB+:CFG_REPL_W] = shadow_repl_q;
          reg_value[CFG_SLICES_LSB+:CFG_SLICES_W] = shadow_slices_q;
        end
        ADDR_RETIRE: begin
          reg_writable = 1'b1;
          reg_value[LLC_WAYS-1:0] = shadow_retired_q;
        end
        ADDR_RELOC_LIMIT: begin
          reg_writable = 1'b1;
          reg_value[RELOC_LIMIT_W-1:0] = reloc_limit_q;
        end
        ADDR_SNOOP_TIMEOUT: begin
          reg_writable = 1'b1;
          reg_value[SNOOP_TIMEOUT_W-1:0] = snoop_timeout_q;
        end
        ADDR_COMMIT: reg_writable = 1'b1;
        ADDR_ACTIVE_CFG: begin
          reg_value[CFG_INCL_LSB+:CFG_INCL_W] = active_incl_q;
          reg_value[CFG_REPL_LSB+:CFG_REPL_W] = active_repl_q;
          reg_value[CFG_SLICES_LSB+:CFG_SLICES_W] = active_slices_q;
        end
        ADDR_ACTIVE_RETIRE: reg_value[LLC_WAYS-1:0] = active_retired_q;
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
          reg_value[ERR_STATUS_VALID] = log_q.valid;
          reg_value[ERR_STATUS_OVERFLOW] = log_overflow_q;
        end
        ADDR_ERR_COUNT: reg_value = log_count_q;
        ADDR_ERR_INFO: begin
          reg_value[ERR_INFO_KIND_LSB+:$bits(err_kind_e)] = log_q.kind;
          reg_value[ERR_INFO_SLICE_LSB+:SLICE_W] = log_slice_q;
          reg_value[ERR_INFO_SOURCE_LSB+:ERR_SOURCE_W] = log_source_q;
          reg_value[ERR_INFO_WAY_LSB+:WAY_W] = log_q.way;
          reg_value[ERR_INFO_CORE_LSB+:CORE_W] = log_q.core;
          reg_value[ERR_INFO_SYNDROME_LSB+:SYNDROME_W] = log_q.syndrome;
        end
        ADDR_ERR_SET: reg_value[LLC_SET_BITS-1:0] = log_q.set;
        ADDR_ERR_ADDR_LO: reg_value = {log_q.line[ADDR_LO_LINE_W-1:0], LINE_OFFSET_W'(0)};
        ADDR_ERR_ADDR_HI: reg_value[ADDR_HI_LINE_W-1:0] = log_q.line[LINE_W-1:ADDR_LO_LINE_W];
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
    unique case (active_slices_q)
      SLICES_4: maint_target_active = maint_target_q.slice < SLICE_W'(4);
      SLICES_2: maint_target_active = maint_target_q.slice < SLICE_W'(2);
      default:  maint_target_active = 1'b1;
    endcase
  end

  // a commit that runs the full quiesce takes every internal request of the slices
  assign maint_refused = maint_busy_q ||
      apb_pwdata_i[MAINT_CMD_OP_LSB+:MAINT_CMD_OP_W] == MAINT_CMD_OP_W'(MAINT_NONE) ||
      (commit_busy_q && (commit_full || maint_scope_cache)) ||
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
  assign maint_err = cache_done ? cache_err_q || err_irq_q[IRQ_AXI_WRITE] || full_err_i :
      maint_err_i;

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
    end else if (cache_busy_q && err_irq_q[IRQ_AXI_WRITE]) begin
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

  // commit rules
  always_comb begin
    retire_count = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      retire_count += (WAY_W + 1)'(shadow_retired_q[w]);
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_retired[p] = (shadow_part_mask_q[p] & ~shadow_retired_q) == '0;
    end
  end

  always_comb begin
    unique case (active_slices_q)
      SLICES_4: active_slice_mask = NUM_SLICES'(8'h0F);
      SLICES_2: active_slice_mask = NUM_SLICES'(8'h03);
      default:  active_slice_mask = '1;
    endcase
  end

  assign need_flush = shadow_slices_q != active_slices_q;
  assign need_absent = active_incl_q == POLICY_NON_INCLUSIVE && shadow_incl_q != POLICY_NON_INCLUSIVE;

  // A held line whose absent entry was lost is protected only by its marked set while the
  // policy is non-inclusive, so the policy is not left and no such line changes slice.
  assign marked_in_use = |(slice_marked_i & active_slice_mask) &&
      (need_absent || (need_flush && active_incl_q == POLICY_NON_INCLUSIVE));

  assign commit_legal =
      shadow_incl_q inside {POLICY_RELOCATING, POLICY_CLASSIC, POLICY_NON_INCLUSIVE} &&
      shadow_slices_q inside {SLICES_8, SLICES_4, SLICES_2} &&
      !(shadow_incl_q == POLICY_RELOCATING && retire_count > (WAY_W + 1)'(RELOC_RETIRE_LIMIT)) &&
      part_retired == '0 && !marked_in_use;

  // The jobs of the full quiesce are chosen at the start. A shadow write during the commit
  // that would need more than they did refuses the load, and so does a flush that met a line
  // it could not move.
  assign commit_allowed = commit_legal &&
      (!need_flush || (full_flush_q && shadow_slices_q == full_slices_q)) &&
      (!need_absent || full_absent_q) && !(full_flush_q && full_err_i);

  // commit sequence
  // slice idle is ignored in the first quiesce cycle, because a slice may still issue in the
  // cycle in which quiesce rises.
  assign commit_start = write_commit && apb_pwdata_i[COMMIT_START] && !commit_busy_q;
  assign commit_load = commit_armed_q && (&slice_idle_i);
  assign commit_full = full_flush_q || full_absent_q;
  assign pipe_go = commit_full ? commit_req_q && full_ready_i : !cache_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_flush_q  <= 1'b0;
      full_absent_q <= 1'b0;
      full_slices_q <= SLICES_8;
      commit_req_q  <= 1'b0;
    end else begin
      if (commit_start) begin
        full_flush_q  <= commit_legal && need_flush;
        full_absent_q <= commit_legal && need_absent;
        full_slices_q <= shadow_slices_q;
      end
      // a whole-cache command ends first and lets the quiesce unit return to idle
      if (commit_load) begin
        commit_req_q <= 1'b0;
      end else if (commit_busy_q && commit_full && !maint_busy_q && !full_ready_i) begin
        commit_req_q <= 1'b1;
      end
    end
  end

  assign full_req_o = commit_req_q || (cache_busy_q && (&slice_init_done_i));

  always_comb begin
    full_jobs_o = '0;
    if (cache_busy_q) begin
      full_jobs_o.cache = 1'b1;
      full_jobs_o.op = cache_op_q;
    end else begin
      full_jobs_o.absent = full_absent_q;
      full_jobs_o.flush = full_flush_q;
      full_jobs_o.slices = full_slices_q;
    end
  end

  always_comb begin
    commit_busy_d = commit_busy_q;
    commit_armed_d = quiesce_o && !commit_load;
    commit_refused_d = commit_refused_q;
    if (commit_start) begin
      commit_busy_d = 1'b1;
    end
    if (commit_load) begin
      commit_busy_d = 1'b0;
      commit_refused_d = !commit_allowed;
    end
  end

  // shadow and immediate registers
  always_comb begin
    shadow_incl_d = shadow_incl_q;
    shadow_repl_d = shadow_repl_q;
    shadow_slices_d = shadow_slices_q;
    shadow_retired_d = shadow_retired_q;
    shadow_part_mask_d = shadow_part_mask_q;
    reloc_limit_d = reloc_limit_q;
    snoop_timeout_d = snoop_timeout_q;
    if (write_cfg) begin
      shadow_incl_d   = incl_policy_e'(apb_pwdata_i[CFG_INCL_LSB+:CFG_INCL_W]);
      shadow_repl_d   = repl_policy_e'(apb_pwdata_i[CFG_REPL_LSB+:CFG_REPL_W]);
      shadow_slices_d = slice_count_e'(apb_pwdata_i[CFG_SLICES_LSB+:CFG_SLICES_W]);
    end
    if (write_retire) begin
      shadow_retired_d = apb_pwdata_i[LLC_WAYS-1:0];
    end
    if (write_part_mask) begin
      shadow_part_mask_d[part_index] = apb_pwdata_i[LLC_WAYS-1:0];
    end
    if (write_reloc_limit) begin
      reloc_limit_d = apb_pwdata_i[RELOC_LIMIT_W-1:0];
    end
    if (write_snoop_timeout) begin
      snoop_timeout_d = apb_pwdata_i[SNOOP_TIMEOUT_W-1:0];
    end
  end

  // active copies
  always_comb begin
    active_incl_d = active_incl_q;
    active_repl_d = active_repl_q;
    active_slices_d = active_slices_q;
    active_retired_d = active_retired_q;
    active_part_mask_d = active_part_mask_q;
    if (commit_load && commit_allowed) begin
      active_incl_d = shadow_incl_q;
      active_repl_d = shadow_repl_q;
      active_slices_d = shadow_slices_q;
      active_retired_d = shadow_retired_q;
      active_part_mask_d = shadow_part_mask_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_incl_q <= POLICY_CLASSIC;
      shadow_repl_q <= REPL_SRRIP;
      shadow_slices_q <= SLICES_8;
      shadow_retired_q <= '0;
      shadow_part_mask_q <= '1;
      active_incl_q <= POLICY_CLASSIC;
      active_repl_q <= REPL_SRRIP;
      active_slices_q <= SLICES_8;
      active_retired_q <= '0;
      active_part_mask_q <= '1;
      reloc_limit_q <= RELOC_LIMIT_RESET;
      snoop_timeout_q <= SNOOP_TIMEOUT_RESET;
      commit_busy_q <= 1'b0;
      commit_armed_q <= 1'b0;
      commit_refused_q <= 1'b0;
    end else begin
      shadow_incl_q <= shadow_incl_d;
      shadow_repl_q <= shadow_repl_d;
      shadow_slices_q <= shadow_slices_d;
      shadow_retired_q <= shadow_retired_d;
      shadow_part_mask_q <= shadow_part_mask_d;
      active_incl_q <= active_incl_d;
      active_repl_q <= active_repl_d;
      active_slices_q <= active_slices_d;
      active_retired_q <= active_retired_d;
      active_part_mask_q <= active_part_mask_d;
      reloc_limit_q <= reloc_limit_d;
      snoop_timeout_q <= snoop_timeout_d;
      commit_busy_q <= commit_busy_d;
      commit_armed_q <= commit_armed_d;
      commit_refused_q <= commit_refused_d;
    end
  end

  assign quiesce_o = commit_busy_q && pipe_go;

  // the walk starts once the slices see the new mask, and only when ways were added to it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_start_q <= 1'b0;
    end else begin
      retire_start_q <= commit_load && commit_allowed && |(shadow_retired_q & ~active_retired_q);
    end
  end

  assign retire_start_o = retire_start_q;

  always_comb begin
    cfg_o = '0;
    cfg_o.incl = active_incl_q;
    cfg_o.repl = active_repl_q;
    cfg_o.slices = active_slices_q;
    cfg_o.retired = active_retired_q;
    cfg_o.part_mask = active_part_mask_q;
    cfg_o.reloc_limit = reloc_limit_q;
    cfg_o.snoop_timeout = snoop_timeout_q;
  end

  // error intake
  // the first record is found with a lowest-set-bit mask, lowest slice first and then lowest
  // source. Everything taken from the records is registered before the log and counters use it.
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int src = 0; src < ERR_SOURCES; src++) begin
        err_valid[s*ERR_SOURCES+src] = slice_err_i[s][src].valid;
      end
    end
  end

  assign err_first = err_valid & (~err_valid + 1'b1);

  always_comb begin
    err_pick = '0;
    err_pick_slice = '0;
    err_pick_source = ERR_SRC_TAGPIPE;
    slice_err_num = '0;
    err_irq = '0;
    ce_num = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int src = 0; src < ERR_SOURCES; src++) begin
        if (err_first[s*ERR_SOURCES+src]) begin
          err_pick = err_pick | slice_err_i[s][src];
          err_pick_slice = err_pick_slice | SLICE_W'(s);
          err_pick_source = err_src_e'(err_pick_source | ERR_SOURCE_W'(src));
        end
        if (slice_err_i[s][src].valid) begin
          slice_err_num[s] = slice_err_num[s] + 1'b1;
          err_irq = err_irq | err_irq_bits(slice_err_i[s][src].kind);
          if (err_is_corrected(slice_err_i[s][src].kind)) begin
            ce_num[s] = ce_num[s] + 1'b1;
          end
        end
      end
    end
  end

  // record count as an adder tree over the slices
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      err_num_tree[NUM_SLICES-1+s] = ERR_NUM_W'(slice_err_num[s]);
    end
    for (int node = NUM_SLICES - 2; node >= 0; node--) begin
      err_num_tree[node] = err_num_tree[2*node+1] + err_num_tree[2*node+2];
    end
  end

  assign err_num = err_num_tree[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rec_q <= '0;
      err_slice_q <= '0;
      err_source_q <= ERR_SRC_TAGPIPE;
      err_num_q <= '0;
      err_irq_q <= '0;
      ce_num_q <= '0;
      event_q <= '0;
    end else begin
      err_rec_q <= err_pick;
      err_slice_q <= err_pick_slice;
      err_source_q <= err_pick_source;
      err_num_q <= err_num;
      err_irq_q <= err_irq;
      ce_num_q <= ce_num;
      event_q <= slice_event_i;
    end
  end

  // error log
  // a clear and a new record in the same cycle leave the new record logged.
  assign log_clear = write_err_status && apb_pwdata_i[ERR_STATUS_VALID];
  assign log_kept = log_q.valid && !log_clear;
  assign log_load = !log_kept && err_rec_q.valid;
  assign log_count_base = log_clear ? '0 : log_count_q;
  assign {log_count_carry, log_count_sum} = {1'b0, log_count_base} + (COUNTER_W + 1)'(err_num_q);

  always_comb begin
    log_d = log_kept ? log_q : '0;
    log_slice_d = log_kept ? log_slice_q : '0;
    log_source_d = log_kept ? log_source_q : ERR_SRC_TAGPIPE;
    if (log_load) begin
      log_d = err_rec_q;
      log_slice_d = err_slice_q;
      log_source_d = err_source_q;
    end
    log_overflow_d = log_clear ? 1'b0 : log_overflow_q;
    if (log_kept ? err_num_q != '0 : err_num_q > ERR_NUM_W'(1)) begin
      log_overflow_d = 1'b1;
    end
    log_count_d = log_count_carry ? '1 : log_count_sum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q <= '0;
      log_slice_q <= '0;
      log_source_q <= ERR_SRC_TAGPIPE;
      log_overflow_q <= 1'b0;
      log_count_q <= '0;
    end else begin
      log_q <= log_d;
      log_slice_q <= log_slice_d;
      log_source_q <= log_source_d;
      log_overflow_q <= log_overflow_d;
      log_count_q <= log_count_d;
    end
  end

  // interrupt
  // a set and a clear of one bit in the same cycle leave it set, so no event is lost.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_ERR_W-1:0] = err_irq_q;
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

  // counters
  // a clear and an event in the same cycle leave the counter at the event's count.
  assign counter_clear = write_counter_ctrl && apb_pwdata_i[COUNTER_CLEAR];

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < COUNTERS; c++) begin
        counter_d[s][c] = counter_clear ? '0 : counter_q[s][c];
      end
      counter_d[s][COUNTER_HITS] += COUNTER_W'(event_q[s].hit);
      counter_d[s][COUNTER_MISSES] += COUNTER_W'(event_q[s].miss);
      counter_d[s][COUNTER_RELOCATIONS] += COUNTER_W'(event_q[s].relocation);
      counter_d[s][COUNTER_INCL_VICTIMS] += COUNTER_W'(event_q[s].incl_victim);
      counter_d[s][COUNTER_DIR_VICTIMS] += COUNTER_W'(event_q[s].dir_victim);
      counter_d[s][COUNTER_CORRECTED] += COUNTER_W'(ce_num_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      counter_q <= counter_d;
    end
  end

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

  // configuration and commit
  `SOL_ASSERT_KNOWN(cfg_known, {cfg_o, quiesce_o, irq_o}, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(slice_status_known, {slice_idle_i, slice_init_done_i}, clk_i, rst_ni)
  `SOL_ASSERT(active_changes_when_idle, !$stable({active_incl_q, active_repl_q, active_slices_q,
                                                  active_retired_q, active_part_mask_q}) |-> $past
                                        (quiesce_o && (&slice_idle_i)), clk_i, rst_ni)
  `SOL_ASSERT(quiesce_ends_at_load, $fell(quiesce_o) |-> $past(commit_load), clk_i, rst_ni)
  `SOL_ASSERT(armed_only_when_busy, commit_armed_q |-> commit_busy_q, clk_i, rst_ni)
  `SOL_ASSERT(active_policy_built,
              cfg_o.incl inside {POLICY_RELOCATING, POLICY_CLASSIC, POLICY_NON_INCLUSIVE} &&
              cfg_o.slices inside {SLICES_8, SLICES_4, SLICES_2},
              clk_i, rst_ni)
  `SOL_ASSERT(slices_change_after_flush,
              active_slices_q != $past(active_slices_q) |-> $past(full_ready_i && full_flush_q),
              clk_i, rst_ni)
  `SOL_ASSERT(policy_exit_after_walk,
              $past(active_incl_q) == POLICY_NON_INCLUSIVE && active_incl_q != POLICY_NON_INCLUSIVE
              |-> $past(full_ready_i && full_absent_q), clk_i, rst_ni)
  `SOL_ASSERT(full_quiesce_before_load, quiesce_o && commit_full |-> full_ready_i, clk_i, rst_ni)
  `SOL_ASSERT(full_request_held, full_req_o && !full_ready_i |=> full_req_o, clk_i, rst_ni)
  `SOL_ASSERT(one_full_request, !(commit_req_q && cache_busy_q), clk_i, rst_ni)

  // error log and interrupt
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice_check
    for (genvar src = 0; src < ERR_SOURCES; src++) begin : gen_source_check
      `SOL_ASSERT(err_kind_defined,
                  slice_err_i[s][src].valid |-> err_irq_bits(slice_err_i[s][src].kind) != '0, clk_i,
                  rst_ni)
    end
  end
  `SOL_ASSERT(log_count_tracks_valid, log_q.valid == (log_count_q != '0), clk_i, rst_ni)
  `SOL_ASSERT(log_overflow_needs_valid, log_overflow_q |-> log_q.valid, clk_i, rst_ni)
  `SOL_ASSERT(irq_follows_status, irq_o == $past(|(irq_status_q & irq_enable_q)), clk_i, rst_ni)
  `SOL_ASSERT(maint_done_when_busy, maint_done |-> maint_busy_q, clk_i, rst_ni)
  `SOL_ASSERT(cache_command_alone, cache_busy_q |-> !maint_done_i, clk_i, rst_ni)
  `SOL_ASSERT(maint_start_when_idle, maint_start |-> !maint_busy_q, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_csr_errlog
  import sol_pkg::*;
#(
    parameter int unsigned IRQ_ERR_W = 4,
    parameter int unsigned CE_NUM_W  = $clog2(ERR_SOURCES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input err_rec_t [NUM_SLICES-1:0][ERR_SOURCES-1:0] slice_err_i,

    // write of the error status register
    input logic                  write_err_status_i,
    input logic [APB_DATA_W-1:0] wdata_i,

    // logged record
    output err_rec_t                   log_o,
    output slice_id_t                  log_slice_o,
    output err_src_e                   log_source_o,
    output logic                       log_overflow_o,
    output logic      [APB_DATA_W-1:0] log_count_o,

    // registered summary of the cycle's records
    output logic [ IRQ_ERR_W-1:0]               err_irq_o,
    output logic [NUM_SLICES-1:0][CE_NUM_W-1:0] ce_num_o
);

  localparam int unsigned COUNTER_W = APB_DATA_W;
  localparam int unsigned ERR_STATUS_VALID = 0;
  localparam int unsigned ERR_SOURCE_W = $bits(err_src_e);
  localparam int unsigned ERR_RECORDS = NUM_SLICES * ERR_SOURCES;
  localparam int unsigned ERR_NUM_W = $clog2(ERR_RECORDS + 1);

  // interrupt bits of the error kinds
  localparam int unsigned IRQ_UNCORRECTABLE = 0;
  localparam int unsigned IRQ_CORRECTABLE = 1;
  localparam int unsigned IRQ_AXI_WRITE = 2;
  localparam int unsigned IRQ_SNOOP_TIMEOUT = 3;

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
    end else begin
      err_rec_q <= err_pick;
      err_slice_q <= err_pick_slice;
      err_source_q <= err_pick_source;
      err_num_q <= err_num;
      err_irq_q <= err_irq;
      ce_num_q <= ce_num;
    end
  end

  // error log
  // a clear and a new record in the same cycle leave the new record logged.
  assign log_clear = write_err_status_i && wdata_i[ERR_STATUS_VALID];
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

  assign log_o = log_q;
  assign log_slice_o = log_slice_q;
  assign log_source_o = log_source_q;
  assign log_overflow_o = log_overflow_q;
  assign log_count_o = log_count_q;
  assign err_irq_o = err_irq_q;
  assign ce_num_o = ce_num_q;

  // assertions
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice_check
    for (genvar src = 0; src < ERR_SOURCES; src++) begin : gen_source_check
      `SOL_ASSERT(err_kind_defined,
                  slice_err_i[s][src].valid |-> err_irq_bits(slice_err_i[s][src].kind) != '0, clk_i,
                  rst_ni)
    end
  end
  `SOL_ASSERT(log_count_tracks_valid, log_q.valid == (log_count_q != '0), clk_i, rst_ni)
  `SOL_ASSERT(log_overflow_needs_valid, log_overflow_q |-> log_q.valid, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_csr_count
  import sol_pkg::*;
#(
    parameter int unsigned CE_NUM_W = $clog2(ERR_SOURCES + 1),
    parameter int unsigned INDEX_W  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input slc_event_t [NUM_SLICES-1:0]               slice_event_i,
    input logic       [NUM_SLICES-1:0][CE_NUM_W-1:0] ce_num_i,
    input logic                                      clear_i,

    // read
    input  slice_id_t                  slice_i,
    input  logic      [   INDEX_W-1:0] index_i,
    output logic                       defined_o,
    output logic      [APB_DATA_W-1:0] value_o
);

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned COUNTER_W = APB_DATA_W;
  localparam int unsigned COUNTER_HITS = 0;
  localparam int unsigned COUNTER_MISSES = 1;
  localparam int unsigned COUNTER_RELOCATIONS = 2;
  localparam int unsigned COUNTER_INCL_VICTIMS = 3;
  localparam int unsigned COUNTER_DIR_VICTIMS = 4;
  localparam int unsigned COUNTER_CORRECTED = 5;

  slc_event_t [NUM_SLICES-1:0] event_q;
  logic [NUM_SLICES-1:0][COUNTERS-1:0][COUNTER_W-1:0] counter_d;
  logic [NUM_SLICES-1:0][COUNTERS-1:0][COUNTER_W-1:0] counter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= slice_event_i;
    end
  end

  // a clear and an event in the same cycle leave the counter at the event's count.
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < COUNTERS; c++) begin
        counter_d[s][c] = clear_i ? '0 : counter_q[s][c];
      end
      counter_d[s][COUNTER_HITS] += COUNTER_W'(event_q[s].hit);
      counter_d[s][COUNTER_MISSES] += COUNTER_W'(event_q[s].miss);
      counter_d[s][COUNTER_RELOCATIONS] += COUNTER_W'(event_q[s].relocation);
      counter_d[s][COUNTER_INCL_VICTIMS] += COUNTER_W'(event_q[s].incl_victim);
      counter_d[s][COUNTER_DIR_VICTIMS] += COUNTER_W'(event_q[s].dir_victim);
      counter_d[s][COUNTER_CORRECTED] += COUNTER_W'(ce_num_i[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      counter_q <= counter_d;
    end
  end

  // read
  always_comb begin
    defined_o = index_i < INDEX_W'(COUNTERS);
    value_o   = '0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (index_i == INDEX_W'(c)) begin
        value_o = counter_q[slice_i][c];
      end
    end
  end

  `SOL_ASSERT_INIT(index_fits, COUNTERS <= 2 ** INDEX_W)
  `SOL_ASSERT_KNOWN(clear_known, clear_i, clk_i, rst_ni)

endmodule

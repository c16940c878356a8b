`include "sol_assert.svh"

module sol_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 2,
    parameter bit FALL_THROUGH = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  T                   storage_q   [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               empty;
  logic               full;
  logic               bypass;
  logic               push;
  logic               pop;

  assign empty = count_q == '0;
  assign full = count_q == COUNT_W'(DEPTH);

  // an empty fall-through fifo hands the input straight on
  assign bypass = FALL_THROUGH && empty && in_valid_i;

  assign in_ready_o = !full;
  assign out_valid_o = !empty || bypass;
  assign out_data_o = bypass ? in_data_i : storage_q[read_ptr_q];
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o && !(bypass && out_ready_i);
  assign pop = out_valid_o && out_ready_i && !empty;

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q == LAST_PTR ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q == LAST_PTR ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  `SOL_ASSERT_INIT(depth_nonzero, DEPTH >= 1)

  `SOL_ASSERT_KNOWN(in_valid_known, in_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(out_ready_known, out_ready_i, clk_i, rst_ni)
  `SOL_ASSERT(no_push_when_full, push |-> !full, clk_i, rst_ni)
  `SOL_ASSERT(no_pop_when_empty, pop |-> !empty, clk_i, rst_ni)
  `SOL_ASSERT(out_valid_held, out_valid_o && !out_ready_i |=> out_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(out_data_held, out_valid_o && !out_ready_i |=> $stable(out_data_o), clk_i, rst_ni)

endmodule

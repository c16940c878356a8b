`include "sol_assert.svh"

// Entries are numbered in push order, so the pop order shows loss, duplication and reordering.
module fv_fifo #(
    parameter int unsigned DEPTH = 3,
    parameter bit FALL_THROUGH = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic out_ready_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [        7:0] pushed_q;
  logic [        7:0] popped_q;
  logic               in_ready;
  logic               out_valid;
  logic [        7:0] out_data;
  logic [COUNT_W-1:0] count;
  logic [        7:0] held;
  logic               order_ok;
  logic               count_ok;
  logic               valid_ok;
  logic               ready_ok;

  sol_fifo #(
      .T           (logic [7:0]),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (pushed_q),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (in_valid_i && in_ready) pushed_q <= pushed_q + 1'b1;
      if (out_valid && out_ready_i) popped_q <= popped_q + 1'b1;
    end
  end

  assign held = pushed_q - popped_q;
  assign order_ok = !out_valid || out_data == popped_q;
  assign count_ok = held == 8'(count) && 32'(held) <= DEPTH;
  assign valid_ok = out_valid == (count != '0 || (FALL_THROUGH && in_valid_i));
  assign ready_ok = in_ready == (32'(count) < DEPTH);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assert (order_ok);
      assert (count_ok);
      assert (valid_ok);
      assert (ready_ok);
    end
  end
`else
  `SOL_ASSERT(fv_order, order_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_count, count_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_valid, valid_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_ready, ready_ok, clk_i, rst_ni)
`endif

endmodule

`include "sol_assert.svh"

module sol_ingress_outq #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 3,
    parameter int unsigned SIZE = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_done_i,
    output logic room_o,
    input  logic reserve_i,
    input  logic cancel_i,
    input  logic push_i,
    input  T     push_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] MESSAGE = COUNT_W'(SIZE);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [COUNT_W-1:0] credit_q;
  logic [COUNT_W-1:0] credit_d;
  logic [COUNT_W-1:0] credit_kept;
  logic [COUNT_W-1:0] credit_taken;
  logic [COUNT_W-1:0] count;
  logic               push_ready;
  logic               pop;

  // queue
  sol_fifo #(
      .T           (T),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (push_ready),
      .in_data_i  (push_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count)
  );

  assign pop = out_valid_o && out_ready_i;

  // credits count free entries less those reserved by grants in flight
  assign room_o = credit_q >= MESSAGE;

  // The sum without the reservation is formed first, and the late reserve_i only selects.
  always_comb begin
    credit_kept = credit_q;
    if (cancel_i) begin
      credit_kept = credit_kept + MESSAGE;
    end
    if (pop) begin
      credit_kept = credit_kept + 1'b1;
    end
    credit_taken = credit_kept - MESSAGE;
    credit_d = reserve_i ? credit_taken : credit_kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= FULL;
    end else begin
      credit_q <= credit_d;
    end
  end

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + (reserve_i ? MESSAGE : '0) - (cancel_i ? MESSAGE : '0)
          - COUNT_W'(push_i);
    end
  end

  `SOL_ASSERT(credit_conserved, int'(credit_q) + int'(count) + int'(inflight_q) == int'(DEPTH),
              clk_i, rst_ni)
`endif

  `SOL_ASSERT_INIT(message_fits, SIZE >= 1 && SIZE <= DEPTH)

  `SOL_ASSERT(reserve_needs_room, reserve_i |-> room_o, clk_i, rst_ni)
  `SOL_ASSERT(push_has_space, push_i |-> push_ready, clk_i, rst_ni)
  `SOL_ASSERT(idle_before_init, !init_done_i |-> !out_valid_o && !reserve_i, clk_i, rst_ni)
  `SOL_ASSERT(out_valid_held, out_valid_o && !out_ready_i |=> out_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(out_data_held, out_valid_o && !out_ready_i |=> $stable(out_data_o), clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

// A request held until its grant is served within N grants of the arbiter.
module fv_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [     N-1:0]             grant;
  logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_index;
  logic                          grant_valid;
  logic [     N-1:0]             held_q;
  logic [     N-1:0][WAIT_W-1:0] waited_q;
  logic                          onehot_ok;
  logic                          owner_ok;
  logic                          index_ok;
  logic                          bound_ok;

  sol_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .advance_i  (advance_i),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_index),
      .gnt_valid_o(grant_valid)
  );

  // grants passed over while each request waited
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      waited_q <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        held_q[index] <= req_i[index] && !(grant[index] && advance_i);
        if (!req_i[index] || (grant[index] && advance_i)) begin
          waited_q[index] <= '0;
        end else if (advance_i && grant_valid) begin
          waited_q[index] <= waited_q[index] + 1'b1;
        end
      end
    end
  end

  assign onehot_ok = (grant & (grant - 1'b1)) == '0 && grant_valid == (grant != '0);
  assign owner_ok = (grant & ~req_i) == '0;
  assign index_ok = !grant_valid || grant[grant_index];
  always_comb begin
    bound_ok = 1'b1;
    for (int unsigned index = 0; index < N; index++) begin
      if (waited_q[index] >= WAIT_W'(N)) bound_ok = 1'b0;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assume ((held_q & ~req_i) == '0);
      assert (onehot_ok);
      assert (owner_ok);
      assert (index_ok);
      assert (bound_ok);
    end
  end
`else
  `SOL_ASSERT(fv_request_held, (held_q & ~req_i) == '0, clk_i, rst_ni)
  `SOL_ASSERT(fv_onehot, onehot_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_owner, owner_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_index, index_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_bound, bound_ok, clk_i, rst_ni)
`endif

endmodule

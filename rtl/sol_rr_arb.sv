`include "sol_assert.svh"

module sol_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [                      N-1:0] req_i,
    input  logic                               advance_i,
    output logic [                      N-1:0] gnt_o,
    output logic [(N > 1 ? $clog2(N) : 1)-1:0] gnt_idx_o,
    output logic                               gnt_valid_o
);

  localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1;

  // requesters at or above the pointer, as a thermometer mask
  logic [N-1:0] priority_q;
  logic [N-1:0] masked;
  logic [N-1:0] candidates;

  assign masked = req_i & priority_q;
  assign candidates = |masked ? masked : req_i;
  assign gnt_o = candidates & ~(candidates - 1'b1);
  assign gnt_valid_o = |req_i;

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (gnt_o[index]) begin
        gnt_idx_o = IDX_W'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      priority_q <= ~(gnt_o | (gnt_o - 1'b1));
    end
  end

  `SOL_ASSERT_INIT(n_nonzero, N >= 1)

  `SOL_ASSERT_KNOWN(req_known, req_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(advance_known, advance_i, clk_i, rst_ni)
  `SOL_ASSERT(grant_onehot, $onehot0(gnt_o), clk_i, rst_ni)
  `SOL_ASSERT(grant_to_requester, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `SOL_ASSERT(grant_valid_matches, gnt_valid_o == |gnt_o, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_ingress_match
  import sol_pkg::*;
#(
    parameter int unsigned SLICES = NUM_SLICES,
    parameter int unsigned CORES  = NUM_CORES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [SLICES-1:0][        CORES-1:0] request_i,
    output logic [SLICES-1:0]                    slice_matched_o,
    output logic [SLICES-1:0][$clog2(CORES)-1:0] slice_core_o,
    output logic [ CORES-1:0]                    core_matched_o
);

  localparam int unsigned SLICE_IDX_W = SLICES > 1 ? $clog2(SLICES) : 1;
  localparam int unsigned CORE_IDX_W = $clog2(CORES);

  logic [ CORES-1:0][     SLICES-1:0] column;
  logic [ CORES-1:0][     SLICES-1:0] grant;
  logic [ CORES-1:0][SLICE_IDX_W-1:0] grant_index;
  logic [ CORES-1:0]                  granting;
  logic [SLICES-1:0][      CORES-1:0] offered;
  logic [SLICES-1:0][      CORES-1:0] accept;

  // grant, each core picks one of the slices that want it
  for (genvar c = 0; c < CORES; c++) begin : gen_grant
    for (genvar s = 0; s < SLICES; s++) begin : gen_slice
      assign column[c][s] = request_i[s][c];
    end

    // the grant pointer moves only when the slice accepts, as in iSLIP
    sol_rr_arb #(
        .N(SLICES)
    ) u_grant_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (column[c]),
        .advance_i  (core_matched_o[c]),
        .gnt_o      (grant[c]),
        .gnt_idx_o  (grant_index[c]),
        .gnt_valid_o(granting[c])
    );
  end

  // accept, each slice takes one of the cores that granted it
  for (genvar s = 0; s < SLICES; s++) begin : gen_accept
    for (genvar c = 0; c < CORES; c++) begin : gen_core
      assign offered[s][c] = grant[c][s];
    end

    sol_rr_arb #(
        .N(CORES)
    ) u_accept_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (offered[s]),
        .advance_i  (1'b1),
        .gnt_o      (accept[s]),
        .gnt_idx_o  (slice_core_o[s]),
        .gnt_valid_o(slice_matched_o[s])
    );
  end

  always_comb begin
    core_matched_o = '0;
    for (int unsigned s = 0; s < SLICES; s++) begin
      core_matched_o = core_matched_o | accept[s];
    end
  end

  `SOL_ASSERT_INIT(core_count_power_of_two, CORES == (1 << CORE_IDX_W))

  for (genvar c = 0; c < CORES; c++) begin : gen_core_check
    logic [SLICES-1:0] matched_slices;

    for (genvar s = 0; s < SLICES; s++) begin : gen_slice
      assign matched_slices[s] = accept[s][c];
    end

    `SOL_ASSERT(core_matched_once, $onehot0(matched_slices), clk_i, rst_ni)
    `SOL_ASSERT(core_matched_where_granted,
                core_matched_o[c] |-> granting[c] && accept[grant_index[c]][c], clk_i, rst_ni)
  end

  for (genvar s = 0; s < SLICES; s++) begin : gen_slice_check
    `SOL_ASSERT(slice_matched_once, $onehot0(accept[s]), clk_i, rst_ni)
    `SOL_ASSERT(match_was_requested, (accept[s] & ~request_i[s]) == '0, clk_i, rst_ni)
  end

endmodule

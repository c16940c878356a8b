`include "sol_assert.svh"

// A module of its own, so that hierarchical synthesis maps the compares of each key apart
// from the rest of the line compare.
module sol_tracker_cam_match
  import sol_pkg::*;
#(
    parameter int unsigned ENTRIES = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  mem_line_t [ENTRIES-1:0] lines_i,
    input  line_t                   key_i,
    output logic      [ENTRIES-1:0] hit_o
);

  logic [ENTRIES-1:0] valid;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      valid[e] = lines_i[e].valid;
      hit_o[e] = lines_i[e].valid && lines_i[e].line == key_i;
    end
  end

  `SOL_ASSERT_INIT(entries_nonzero, ENTRIES >= 1)
  `SOL_ASSERT(hit_is_valid, (hit_o & ~valid) == '0, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_tag_row_dec
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         valid_i,
    input  tag_row_t     row_i,
    output tag_dec_row_t row_o
);

  way_vec_t                               single;
  way_vec_t                               double;
  way_vec_t                               marked;
  logic     [LLC_WAYS-1:0][TAG_ECC_W-1:0] syndrome;
  way_t                                   err_way;

  // decode
  for (genvar w = 0; w < LLC_WAYS; w++) begin : gen_way
    sol_tag_ecc_dec u_dec (
        .code_i       (row_i[w*TAG_CODE_W+:TAG_CODE_W]),
        .entry_o      (row_o.entries[w]),
        .syndrome_o   (syndrome[w]),
        .single_o     (single[w]),
        .double_o     (double[w]),
        .quarantined_o(marked[w])
    );
  end

  assign row_o.quarantine        = marked | double;
  assign row_o.repl              = row_i[LLC_WAYS*TAG_CODE_W+:TAG_REPL_W];

  // errors, uncorrectable ones reported first
  assign err_way                 = |double ? first_way(double) : first_way(single);

  assign row_o.err.valid         = |double || |single;
  assign row_o.err.uncorrectable = |double;
  assign row_o.err.way           = err_way;
  assign row_o.err.syndrome      = SYNDROME_W'(syndrome[err_way]);

  `SOL_ASSERT(mark_is_no_error, valid_i |-> (marked & (single | double)) == '0, clk_i, rst_ni)

endmodule

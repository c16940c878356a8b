`include "sol_assert.svh"

module sol_dir_row_dec
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         valid_i,
    input  dir_row_t     row_i,
    output dir_dec_row_t row_o
);

  dir_way_vec_t                               single;
  dir_way_vec_t                               double;
  dir_way_vec_t                               marked;
  logic         [DIR_WAYS-1:0][DIR_ECC_W-1:0] syndrome;
  dir_way_t                                   err_way;

  // decode
  for (genvar e = 0; e < DIR_WAYS; e++) begin : gen_entry
    sol_dir_ecc_dec u_dec (
        .code_i       (row_i[e*DIR_CODE_W+:DIR_CODE_W]),
        .entry_o      (row_o.entries[e]),
        .syndrome_o   (syndrome[e]),
        .single_o     (single[e]),
        .double_o     (double[e]),
        .quarantined_o(marked[e])
    );
  end

  assign row_o.quarantine        = marked | double;
  assign row_o.plru              = row_i[DIR_WAYS*DIR_CODE_W+:DIR_REPL_W];

  // errors, uncorrectable ones reported first
  assign err_way                 = |double ? first_way(double) : first_way(single);

  assign row_o.err.valid         = |double || |single;
  assign row_o.err.uncorrectable = |double;
  assign row_o.err.way           = err_way;
  assign row_o.err.syndrome      = SYNDROME_W'(syndrome[err_way]);

  `SOL_ASSERT(mark_is_no_error, valid_i |-> (marked & (single | double)) == '0, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_dir_ecc_dec
  import sol_pkg::*;
(
    input  logic       [DIR_CODE_W-1:0] code_i,
    output dir_entry_t                  entry_o,
    output logic       [ DIR_ECC_W-1:0] syndrome_o,
    output logic                        single_o,
    output logic                        double_o,
    output logic                        quarantined_o
);

  sol_secded_dec #(
      .DATA_W(DIR_ENTRY_W),
      .ECC_W (DIR_ECC_W)
  ) u_dec (
      .data_i    (code_i[DIR_ENTRY_W-1:0]),
      .ecc_i     (code_i[DIR_CODE_W-1:DIR_ENTRY_W]),
      .data_o    (entry_o),
      .syndrome_o(syndrome_o),
      .single_o  (single_o),
      .double_o  (double_o),
      .mark_o    (quarantined_o)
  );

  `SOL_ASSERT_INIT(code_width, DIR_CODE_W == DIR_ENTRY_W + DIR_ECC_W)

endmodule

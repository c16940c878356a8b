`include "sol_assert.svh"

module sol_tag_ecc_dec
  import sol_pkg::*;
(
    input  logic       [TAG_CODE_W-1:0] code_i,
    output tag_entry_t                  entry_o,
    output logic       [ TAG_ECC_W-1:0] syndrome_o,
    output logic                        single_o,
    output logic                        double_o,
    output logic                        quarantined_o
);

  sol_secded_dec #(
      .DATA_W(TAG_ENTRY_W),
      .ECC_W (TAG_ECC_W)
  ) u_dec (
      .data_i    (code_i[TAG_ENTRY_W-1:0]),
      .ecc_i     (code_i[TAG_CODE_W-1:TAG_ENTRY_W]),
      .data_o    (entry_o),
      .syndrome_o(syndrome_o),
      .single_o  (single_o),
      .double_o  (double_o),
      .mark_o    (quarantined_o)
  );

  `SOL_ASSERT_INIT(code_width, TAG_CODE_W == TAG_ENTRY_W + TAG_ECC_W)

endmodule

`include "sol_assert.svh"

module sol_tag_ecc_enc
  import sol_pkg::*;
(
    input  tag_entry_t                  entry_i,
    input  logic                        quarantine_i,
    output logic       [TAG_CODE_W-1:0] code_o
);

  logic [TAG_ECC_W-1:0] ecc;

  sol_secded_enc #(
      .DATA_W(TAG_ENTRY_W),
      .ECC_W (TAG_ECC_W)
  ) u_enc (
      .data_i(entry_i),
      .mark_i(quarantine_i),
      .ecc_o (ecc)
  );

  assign code_o = {ecc, entry_i};

  `SOL_ASSERT_INIT(code_width, TAG_CODE_W == TAG_ENTRY_W + TAG_ECC_W)

endmodule

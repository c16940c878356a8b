`include "sol_assert.svh"

module sol_dir_ecc_enc
  import sol_pkg::*;
(
    input  dir_entry_t                  entry_i,
    input  logic                        quarantine_i,
    output logic       [DIR_CODE_W-1:0] code_o
);

  logic [DIR_ECC_W-1:0] ecc;

  sol_secded_enc #(
      .DATA_W(DIR_ENTRY_W),
      .ECC_W (DIR_ECC_W)
  ) u_enc (
      .data_i(entry_i),
      .mark_i(quarantine_i),
      .ecc_o (ecc)
  );

  assign code_o = {ecc, entry_i};

  `SOL_ASSERT_INIT(code_width, DIR_CODE_W == DIR_ENTRY_W + DIR_ECC_W)

endmodule

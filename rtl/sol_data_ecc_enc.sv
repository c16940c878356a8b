`include "sol_assert.svh"

module sol_data_ecc_enc
  import sol_pkg::*;
(
    input  beat_data_t                  data_i,
    input  poison_t                     poison_i,
    output logic       [DATA_ROW_W-1:0] code_o
);

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    logic [DATA_ECC_W-1:0] ecc;

    sol_secded_enc #(
        .DATA_W(WORD_W),
        .ECC_W (DATA_ECC_W)
    ) u_enc (
        .data_i(data_i[word*WORD_W+:WORD_W]),
        .mark_i(poison_i[word]),
        .ecc_o (ecc)
    );

    assign code_o[word*DATA_CODE_W+:DATA_CODE_W] = {ecc, data_i[word*WORD_W+:WORD_W]};
  end

  `SOL_ASSERT_INIT(row_width, DATA_ROW_W == WORDS * (WORD_W + DATA_ECC_W))

endmodule

`include "sol_assert.svh"

module sol_data_ecc_dec
  import sol_pkg::*;
(
    input  logic       [DATA_ROW_W-1:0]                 code_i,
    output beat_data_t                                  data_o,
    output poison_t                                     poison_o,
    output logic       [     WORDS-1:0]                 single_o,
    output logic       [     WORDS-1:0]                 double_o,
    output logic       [     WORDS-1:0][DATA_ECC_W-1:0] syndrome_o
);

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    logic [DATA_CODE_W-1:0] code;
    logic                   marked;

    assign code = code_i[word*DATA_CODE_W+:DATA_CODE_W];

    sol_secded_dec #(
        .DATA_W(WORD_W),
        .ECC_W (DATA_ECC_W)
    ) u_dec (
        .data_i    (code[WORD_W-1:0]),
        .ecc_i     (code[DATA_CODE_W-1:WORD_W]),
        .data_o    (data_o[word*WORD_W+:WORD_W]),
        .syndrome_o(syndrome_o[word]),
        .single_o  (single_o[word]),
        .double_o  (double_o[word]),
        .mark_o    (marked)
    );

    assign poison_o[word] = marked || double_o[word];
  end

  `SOL_ASSERT_INIT(row_width, DATA_ROW_W == WORDS * (WORD_W + DATA_ECC_W))

endmodule

`include "sol_assert.svh"

module sol_secded_enc #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned ECC_W  = 8
) (
    input  logic [DATA_W-1:0] data_i,
    input  logic              mark_i,
    output logic [ ECC_W-1:0] ecc_o
);

  localparam sol_secded_pkg::columns_t COLUMNS = sol_secded_pkg::hsiao_columns(DATA_W, ECC_W);
  localparam sol_secded_pkg::column_t MARK_FULL = sol_secded_pkg::mark_syndrome(
      COLUMNS, DATA_W, ECC_W
  );
  localparam logic [ECC_W-1:0] MARK = MARK_FULL[ECC_W-1:0];

  logic [ECC_W-1:0] parity;

  always_comb begin
    parity = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      for (int unsigned row = 0; row < ECC_W; row++) begin
        if (COLUMNS[bit_index][row]) begin
          parity[row] ^= data_i[bit_index];
        end
      end
    end
  end

  assign ecc_o = mark_i ? parity ^ MARK : parity;

  `SOL_ASSERT_INIT(widths_supported, sol_secded_pkg::widths_supported(DATA_W, ECC_W))

endmodule

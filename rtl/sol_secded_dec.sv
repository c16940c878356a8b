`include "sol_assert.svh"

module sol_secded_dec #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned ECC_W  = 8
) (
    input  logic [DATA_W-1:0] data_i,
    input  logic [ ECC_W-1:0] ecc_i,
    output logic [DATA_W-1:0] data_o,
    output logic [ ECC_W-1:0] syndrome_o,
    output logic              single_o,
    output logic              double_o,
    output logic              mark_o
);

  localparam sol_secded_pkg::columns_t COLUMNS = sol_secded_pkg::hsiao_columns(DATA_W, ECC_W);
  localparam sol_secded_pkg::column_t MARK_FULL = sol_secded_pkg::mark_syndrome(
      COLUMNS, DATA_W, ECC_W
  );
  localparam logic [ECC_W-1:0] MARK = MARK_FULL[ECC_W-1:0];

  logic [ ECC_W-1:0] parity;
  logic [DATA_W-1:0] flip;
  logic              check_bit_error;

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

  assign syndrome_o = parity ^ ecc_i;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      flip[bit_index] = syndrome_o == COLUMNS[bit_index][ECC_W-1:0];
    end
  end

  assign check_bit_error = syndrome_o != '0 && (syndrome_o & (syndrome_o - 1'b1)) == '0;

  assign data_o = data_i ^ flip;
  assign single_o = |flip || check_bit_error;
  assign mark_o = syndrome_o == MARK;
  assign double_o = syndrome_o != '0 && !single_o && !mark_o;

  `SOL_ASSERT_INIT(widths_supported, sol_secded_pkg::widths_supported(DATA_W, ECC_W))

endmodule

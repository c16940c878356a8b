// proof tops at the widths the design uses, kept together in one file
/* verilator lint_off DECLFILENAME */

module fv_secded_data (
    input logic clk_i,
    input logic rst_ni,
    input logic [sol_pkg::WORD_W-1:0] data_i,
    input logic mark_i,
    input logic [1:0] errors_i,
    input logic [sol_pkg::DATA_CODE_W-1:0] flip_i
);
  fv_secded #(
      .DATA_W(sol_pkg::WORD_W),
      .ECC_W (sol_pkg::DATA_ECC_W)
  ) u_check (
      .*
  );
endmodule

module fv_secded_tag (
    input logic clk_i,
    input logic rst_ni,
    input logic [sol_pkg::TAG_ENTRY_W-1:0] data_i,
    input logic mark_i,
    input logic [1:0] errors_i,
    input logic [sol_pkg::TAG_CODE_W-1:0] flip_i
);
  fv_secded #(
      .DATA_W(sol_pkg::TAG_ENTRY_W),
      .ECC_W (sol_pkg::TAG_ECC_W)
  ) u_check (
      .*
  );
endmodule

module fv_secded_dir (
    input logic clk_i,
    input logic rst_ni,
    input logic [sol_pkg::DIR_ENTRY_W-1:0] data_i,
    input logic mark_i,
    input logic [1:0] errors_i,
    input logic [sol_pkg::DIR_CODE_W-1:0] flip_i
);
  fv_secded #(
      .DATA_W(sol_pkg::DIR_ENTRY_W),
      .ECC_W (sol_pkg::DIR_ECC_W)
  ) u_check (
      .*
  );
endmodule

module fv_fifo_registered (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic out_ready_i
);
  fv_fifo #(
      .DEPTH(3),
      .FALL_THROUGH(1'b0)
  ) u_check (
      .*
  );
endmodule

module fv_fifo_fall_through (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic out_ready_i
);
  fv_fifo #(
      .DEPTH(4),
      .FALL_THROUGH(1'b1)
  ) u_check (
      .*
  );
endmodule

module fv_rr_arb_5 (
    input logic clk_i,
    input logic rst_ni,
    input logic [4:0] req_i,
    input logic advance_i
);
  fv_rr_arb #(
      .N(5)
  ) u_check (
      .*
  );
endmodule

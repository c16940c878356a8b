`include "sol_assert.svh"

// Every code word with no error, the poison mark, one flipped bit or two flipped bits, and
// every marked word with one flipped bit.
// Each property is checked in one expression so the proof and the simulation share it.
module fv_secded #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned ECC_W  = 8
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [                    DATA_W-1:0] data_i,
    input logic                                  mark_i,
    input logic [                           1:0] errors_i,
    input logic [            DATA_W + ECC_W-1:0] flip_i
);

  localparam int unsigned CODE_W = DATA_W + ECC_W;

  logic [DATA_W-1:0] word;
  logic [ ECC_W-1:0] ecc;
  logic [CODE_W-1:0] flip;
  logic [CODE_W-1:0] lowest;
  logic [CODE_W-1:0] rest;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] data;
  logic [ ECC_W-1:0] syndrome;
  logic              single;
  logic              double;
  logic              mark;
  logic              legal;
  logic              clean_ok;
  logic              single_ok;
  logic              double_ok;

  // The code is linear, so the syndrome and the correction of an error pattern do not depend
  // on the word. Error patterns are checked on the zero word, which keeps the parity trees out
  // of the solver, and every word is checked without error.
  assign word = errors_i == 2'd0 ? data_i : '0;

  sol_secded_enc #(
      .DATA_W(DATA_W),
      .ECC_W (ECC_W)
  ) u_enc (
      .data_i(word),
      .mark_i(mark_i),
      .ecc_o (ecc)
  );

  // the error pattern has as many set bits as errors_i says
  assign flip = errors_i == 2'd0 ? '0 : flip_i;
  assign lowest = flip & (~flip + 1'b1);
  assign rest = flip ^ lowest;

  assign received = {ecc, word} ^ flip;

  sol_secded_dec #(
      .DATA_W(DATA_W),
      .ECC_W (ECC_W)
  ) u_dec (
      .data_i    (received[DATA_W-1:0]),
      .ecc_i     (received[CODE_W-1:DATA_W]),
      .data_o    (data),
      .syndrome_o(syndrome),
      .single_o  (single),
      .double_o  (double),
      .mark_o    (mark)
  );

  // one or two set bits in the pattern, and at most one on a marked word
  assign legal = errors_i != 2'd3 && (errors_i == 2'd0 || lowest != '0) &&
      (errors_i != 2'd2 || !mark_i) &&
      (errors_i != 2'd1 || rest == '0) &&
      (errors_i != 2'd2 || (rest != '0 && (rest & (rest - 1'b1)) == '0));

  // an intact word decodes to its data, and to the mark exactly when marked
  assign clean_ok = errors_i != 2'd0 || (data == data_i && !single && !double && mark == mark_i);

  // one flipped bit is corrected and reported, and on a marked word is uncorrectable
  assign single_ok = errors_i != 2'd1 ||
      (mark_i ? !single && double && !mark : data == word && single && !double && !mark);

  // two flipped bits are never corrected and never read as the mark
  assign double_ok = errors_i != 2'd2 || (syndrome != '0 && !single && double && !mark);

`ifdef FORMAL
  always_comb begin
    assume (legal);
    assert (clean_ok);
    assert (single_ok);
    assert (double_ok);
  end
`else
  `SOL_ASSERT(fv_clean, legal |-> clean_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_single, legal |-> single_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_double, legal |-> double_ok, clk_i, rst_ni)
`endif

endmodule

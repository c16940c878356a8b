`include "sol_assert.svh"

// The harness shadows the bit of one watched set, chosen during reset, so the checks hold
// for every set without a second copy of the bitmap.
module fv_reloc_bitmap
  import sol_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     fill_i,
    input logic     bit_valid_i,
    input set_t     bit_set_i,
    input logic     bit_value_i,
    input logic     search_valid_i,
    input slot_id_t search_slot_i,
    input set_t     search_home_i,
    input set_t     watch_set_i
);

  logic     result_valid;
  slot_id_t result_slot;
  logic     result_found;
  set_t     result_set;

  set_t     watch_q;
  logic     watch_bit_q;
  logic     watch_bit_q1;
  set_t     home_q1;
  set_t     home_q2;
  logic     quiet_q1;
  logic     quiet_q2;
  logic     failed_q;
  set_t     failed_home_q;
  logic     failed_quiet_q;
  logic     found_bit_ok;
  logic     found_home_ok;
  logic     progress_ok;

  sol_reloc_bitmap u_bitmap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fill_i        (fill_i),
      .bit_valid_i   (bit_valid_i),
      .bit_set_i     (bit_set_i),
      .bit_value_i   (bit_value_i),
      .search_valid_i(search_valid_i),
      .search_slot_i (search_slot_i),
      .search_home_i (search_home_i),
      .search_source_i(search_home_i),
      .result_valid_o(result_valid),
      .result_slot_o (result_slot),
      .result_found_o(result_found),
      .result_set_o  (result_set)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) watch_q <= watch_set_i;
  end

  // watched bit, search stages and quiet windows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_bit_q  <= 1'b1;
      watch_bit_q1 <= 1'b1;
      home_q1      <= '0;
      home_q2      <= '0;
      quiet_q1     <= 1'b0;
      quiet_q2     <= 1'b0;
    end else begin
      if (bit_valid_i && bit_set_i == watch_q) begin
        watch_bit_q <= bit_value_i;
      end else if (fill_i) begin
        watch_bit_q <= 1'b1;
      end
      watch_bit_q1 <= watch_bit_q;
      home_q1      <= search_home_i;
      home_q2      <= home_q1;
      quiet_q1     <= !bit_valid_i && !fill_i;
      quiet_q2     <= quiet_q1 && !bit_valid_i && !fill_i;
    end
  end

  // A failed result opens a window that stays quiet while no bit changes. The next result
  // of the same home in that window must succeed while the watched bit is set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q       <= 1'b0;
      failed_home_q  <= '0;
      failed_quiet_q <= 1'b0;
    end else begin
      if (result_valid) begin
        failed_q       <= !result_found;
        failed_home_q  <= home_q2;
        failed_quiet_q <= quiet_q2 && !bit_valid_i && !fill_i;
      end else if (bit_valid_i || fill_i) begin
        failed_quiet_q <= 1'b0;
      end
    end
  end

  // checks
  assign found_bit_ok = !(result_valid && result_found && result_set == watch_q && !watch_bit_q1);
  assign found_home_ok = !(result_valid && result_found && result_set == home_q2);
  assign progress_ok = !(result_valid && !result_found && failed_q && failed_quiet_q &&
                         quiet_q2 && failed_home_q == home_q2 && watch_bit_q &&
                         watch_q != home_q2);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assert (found_bit_ok);
      assert (found_home_ok);
      assert (progress_ok);
    end
  end
`else
  `SOL_ASSERT(fv_found_bit, found_bit_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_found_home, found_home_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_progress, progress_ok, clk_i, rst_ni)
`endif

endmodule

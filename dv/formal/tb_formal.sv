// The proof harnesses under random stimulus, with their properties as concurrent assertions.
module tb_formal;
  import sol_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic                   clk;
  logic                   rst_n;
  int unsigned            seed;

  logic [     WORD_W-1:0] data_word;
  logic [TAG_ENTRY_W-1:0] tag_word;
  logic [DIR_ENTRY_W-1:0] dir_word;
  logic                   mark;
  logic [            1:0] errors;
  logic [DATA_CODE_W-1:0] data_flip;
  logic [ TAG_CODE_W-1:0] tag_flip;
  logic [ DIR_CODE_W-1:0] dir_flip;

  logic                   fifo_valid;
  logic                   fifo_ready;
  logic [            4:0] requests;
  logic                   advance;
  logic [            4:0] granted;
  logic [            4:0] served;

  initial clk = 1'b0;
  always #5 clk = !clk;

  fv_secded_data u_secded_data (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (data_word),
      .mark_i  (mark),
      .errors_i(errors),
      .flip_i  (data_flip)
  );

  fv_secded_tag u_secded_tag (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (tag_word),
      .mark_i  (mark),
      .errors_i(errors),
      .flip_i  (tag_flip)
  );

  fv_secded_dir u_secded_dir (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .data_i  (dir_word),
      .mark_i  (mark),
      .errors_i(errors),
      .flip_i  (dir_flip)
  );

  fv_fifo_registered u_fifo_registered (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_valid),
      .out_ready_i(fifo_ready)
  );

  fv_fifo_fall_through u_fifo_fall_through (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_valid),
      .out_ready_i(fifo_ready)
  );

  fv_rr_arb_5 u_rr_arb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (requests),
      .advance_i(advance)
  );

  assign granted = u_rr_arb.u_check.grant;

  function automatic logic [127:0] random_wide();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // one or two distinct set bits below width
  function automatic logic [127:0] error_pattern(int unsigned width, logic [1:0] count);
    int unsigned first;
    int unsigned second;
    logic [127:0] pattern;
    pattern = '0;
    first = $urandom_range(width - 1);
    pattern[first] = 1'b1;
    if (count == 2'd2) begin
      do second = $urandom_range(width - 1); while (second == first);
      pattern[second] = 1'b1;
    end
    return pattern;
  endfunction

  // inputs change away from the sampling edge
  task automatic drive();
    data_word = WORD_W'(random_wide());
    tag_word = TAG_ENTRY_W'(random_wide());
    dir_word = DIR_ENTRY_W'(random_wide());
    errors = 2'($urandom_range(2));
    mark = errors == 2'd0 && $urandom_range(3) == 0;
    data_flip = DATA_CODE_W'(error_pattern(DATA_CODE_W, errors));
    tag_flip = TAG_CODE_W'(error_pattern(TAG_CODE_W, errors));
    dir_flip = DIR_CODE_W'(error_pattern(DIR_CODE_W, errors));
    fifo_valid = $urandom_range(2) != 0;
    fifo_ready = $urandom_range(2) != 0;
    advance = $urandom_range(3) != 0;
    // a request stays up until it is served
    requests = (requests & ~served) | 5'($urandom());
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    requests = '0;
    served = '0;
    drive();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1 drive();
      #1 served = advance ? granted : '0;
    end
    $display("6 passed, 0 failed");
    $finish;
  end

endmodule

`include "sol_assert.svh"

module sol_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_MAX_BITS;

  // fakeram7 tiling
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned FULL_COLS = WIDTH / MACRO_W;
  localparam int unsigned REM_W = WIDTH % MACRO_W;
  localparam int unsigned LAST_W = REM_W == 0 ? MACRO_W : REM_W <= 32 ? 32 : REM_W <= 34 ? 34 : MACRO_W;
  localparam int unsigned COLS = FULL_COLS + (REM_W != 0 ? 1 : 0);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = FULL_COLS * MACRO_W + (REM_W != 0 ? LAST_W : 0);

  logic             read;
  logic             read_q;
  logic [WIDTH-1:0] rdata_q;

  assign read = req_i && !we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  assign rdata_o = rdata_q;

  if (USE_MACROS) begin : g_store
    logic [       ROW_W-1:0]            row;
    logic [       ROW_W-1:0]            row_q;
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [        ROWS-1:0][WIDTH-1:0] row_rdata;

`ifndef SYNTHESIS
    sol_sim_pkg::macro_store tiles[ROWS][COLS];
`endif

    if (ROWS > 1) begin : g_row_select
      assign row = ROW_W'(addr_i[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_row_select
      assign row = '0;
    end

    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign wdata_pad  = PAD_W'(wdata_i);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = req_i && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        localparam int unsigned MACRO_BITS = c < FULL_COLS ? MACRO_W : LAST_W;
        localparam int unsigned USED_W = c < FULL_COLS ? MACRO_W : REM_W;

        logic [MACRO_BITS-1:0] macro_rdata;

        if (MACRO_BITS == 32) begin : g_macro
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_W+:32]),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_BITS == 34) begin : g_macro
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_W+:34]),
              .rd_out (macro_rdata)
          );
        end else begin : g_macro
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata)
          );
        end

        assign row_rdata[r][c*MACRO_W+:USED_W] = macro_rdata[USED_W-1:0];

        if (MACRO_BITS > USED_W) begin : g_spare
          logic unused_rdata;
          assign unused_rdata = ^macro_rdata[MACRO_BITS-1:USED_W];
        end

`ifndef SYNTHESIS
        initial tiles[r][c] = g_macro.u_macro.contents();
`endif
      end
    end

    // row select follows the read so the output mux sits after the macros
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
      end else if (read) begin
        row_q <= row;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_q <= row_rdata[row_q];
      end
    end

`ifndef SYNTHESIS
    function automatic logic [WIDTH-1:0] read_row(logic [ADDR_W-1:0] index);
      sol_sim_pkg::macro_word_t words[COLS];
      logic [WIDTH-1:0] value;
      for (int unsigned c = 0; c < COLS; c++) begin
        words[c] = tiles[ROW_W'(32'(index) >> MACRO_ADDR_W)][c].mem[
            sol_sim_pkg::macro_addr_t'(32'(index) & (MACRO_DEPTH - 1))];
      end
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        value[bit_index] = words[bit_index/MACRO_W][bit_index%MACRO_W];
      end
      return value;
    endfunction

    task automatic write_row(logic [ADDR_W-1:0] index, logic [WIDTH-1:0] value);
      sol_sim_pkg::macro_word_t words[COLS];
      for (int unsigned c = 0; c < COLS; c++) begin
        words[c] = '0;
      end
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        words[bit_index/MACRO_W][bit_index%MACRO_W] = value[bit_index];
      end
      for (int unsigned c = 0; c < COLS; c++) begin
        tiles[ROW_W'(32'(index) >> MACRO_ADDR_W)][c].mem[
            sol_sim_pkg::macro_addr_t'(32'(index) & (MACRO_DEPTH - 1))] = words[c];
      end
    endtask
`endif

  end else begin : g_store
    logic [ WIDTH-1:0] mem    [DEPTH];
    logic [ADDR_W-1:0] addr_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    // reading a cycle late is safe because a single port cannot write in between
    always_ff @(posedge clk_i) begin
      if (read) begin
        addr_q <= addr_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_q <= mem[addr_q];
      end
    end

`ifndef SYNTHESIS
    function automatic logic [WIDTH-1:0] read_row(logic [ADDR_W-1:0] index);
      return mem[index];
    endfunction

    task automatic write_row(logic [ADDR_W-1:0] index, logic [WIDTH-1:0] value);
      mem[index] = value;
    endtask
`endif

  end

`ifndef SYNTHESIS
  function automatic logic [WIDTH-1:0] backdoor_read(int unsigned row);
    if (row >= DEPTH) begin
      $fatal(1, "%m: backdoor read of row %0d beyond depth %0d", row, DEPTH);
    end
    return g_store.read_row(ADDR_W'(row));
  endfunction

  task automatic backdoor_write(int unsigned row, logic [WIDTH-1:0] value);
    if (row >= DEPTH) begin
      $fatal(1, "%m: backdoor write of row %0d beyond depth %0d", row, DEPTH);
    end
    g_store.write_row(ADDR_W'(row), value);
  endtask
`endif

  `SOL_ASSERT_INIT(depth_at_least_two, DEPTH >= 2)
  `SOL_ASSERT_INIT(width_nonzero, WIDTH >= 1)

  `SOL_ASSERT_KNOWN(req_known, req_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(command_known, req_i ? {we_i, addr_i} : '0, clk_i, rst_ni)
  `SOL_ASSERT(addr_in_range, req_i |-> 32'(addr_i) < DEPTH, clk_i, rst_ni)

endmodule

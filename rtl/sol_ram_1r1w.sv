`include "sol_assert.svh"

module sol_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // fakeregfile choice, the deepest one that the array fills
  localparam int unsigned MACRO_DEPTH = DEPTH >= 128 ? 128 : DEPTH >= 64 ? 64 : DEPTH >= 32 ? 32 : 0;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_MAX_BITS && MACRO_DEPTH != 0;
  localparam int unsigned MACRO_W = MACRO_DEPTH == 32 ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = MACRO_DEPTH != 0 ? $clog2(MACRO_DEPTH) : 1;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = MACRO_DEPTH != 0 ? (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH : 1;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_W;

  logic             read_q;
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= re_i;
    end
  end

  assign rdata_o = rdata_q;

  // a read of the row written in the same cycle returns the old contents

  if (USE_MACROS) begin : g_store
    logic [       ROW_W-1:0]            write_row_index;
    logic [       ROW_W-1:0]            read_row_index;
    logic [       ROW_W-1:0]            read_row_q;
    logic [MACRO_ADDR_W-1:0]            macro_waddr;
    logic [MACRO_ADDR_W-1:0]            macro_raddr;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [        ROWS-1:0][PAD_W-1:0] row_rdata;

`ifndef SYNTHESIS
    `include "sol_ram_tiles.svh"
`endif

    if (ROWS > 1) begin : g_row_select
      assign write_row_index = ROW_W'(waddr_i[ADDR_W-1:MACRO_ADDR_W]);
      assign read_row_index  = ROW_W'(raddr_i[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_row_select
      assign write_row_index = '0;
      assign read_row_index  = '0;
    end

    assign macro_waddr = MACRO_ADDR_W'(waddr_i);
    assign macro_raddr = MACRO_ADDR_W'(raddr_i);
    assign wdata_pad   = PAD_W'(wdata_i);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_select;
      logic read_select;

      assign write_select = we_i && (write_row_index == ROW_W'(r));
      assign read_select  = re_i && (read_row_index == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_DEPTH == 128) begin : g_macro
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_select),
              .wen_in   (write_select),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_DEPTH == 64) begin : g_macro
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_select),
              .wen_in   (write_select),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_macro
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_select),
              .wen_in   (write_select),
              .raddr_in (macro_raddr),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end

`ifndef SYNTHESIS
        initial tiles[r][c] = g_macro.u_macro.contents();
`endif
      end

      if (PAD_W > WIDTH) begin : g_spare
        logic unused_rdata;
        assign unused_rdata = ^row_rdata[r][PAD_W-1:WIDTH];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row_index;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_q <= row_rdata[read_row_q][WIDTH-1:0];
      end
    end

  end else begin : g_store
    logic [WIDTH-1:0] mem         [DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    // first stage stands in for the macro read, so a same-cycle write is not seen
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_data_q <= mem[raddr_i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_q <= read_data_q;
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

  `SOL_ASSERT_KNOWN(enables_known, {we_i, re_i}, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(waddr_known, we_i ? waddr_i : '0, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(raddr_known, re_i ? raddr_i : '0, clk_i, rst_ni)
  `SOL_ASSERT(waddr_in_range, we_i |-> 32'(waddr_i) < DEPTH, clk_i, rst_ni)
  `SOL_ASSERT(raddr_in_range, re_i |-> 32'(raddr_i) < DEPTH, clk_i, rst_ni)

endmodule

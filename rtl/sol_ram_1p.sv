`include "sol_assert.svh"

module sol_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter bit DISTRIBUTE = 1'b0,
    parameter int unsigned GROUP_ROWS = 8,
    parameter bit OUT_REG = 1'b1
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
  localparam int unsigned FLOP_MAX_BITS = sol_pkg::RAM_FLOP_MAX_BITS;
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

  logic              array_req;
  logic              array_we;
  logic [ADDR_W-1:0] array_addr;
  logic [ WIDTH-1:0] array_wdata;

  // a distributed array of flops keeps the latency of the macro build
  if (DISTRIBUTE && !USE_MACROS) begin : g_stage
    logic              req_q;
    logic              we_q;
    logic [ADDR_W-1:0] addr_q;
    logic [ WIDTH-1:0] wdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q <= 1'b0;
        we_q  <= 1'b0;
      end else begin
        req_q <= req_i;
        we_q  <= we_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        addr_q  <= addr_i;
        wdata_q <= wdata_i;
      end
    end

    assign array_req   = req_q;
    assign array_we    = we_q;
    assign array_addr  = addr_q;
    assign array_wdata = wdata_q;
  end else begin : g_stage
    assign array_req   = req_i;
    assign array_we    = we_i;
    assign array_addr  = addr_i;
    assign array_wdata = wdata_i;
  end

  if (USE_MACROS && DISTRIBUTE) begin : g_store
    // Each group of GROUP_ROWS macro rows has its own copy of the request registers and its
    // own read register, placed with its macros. Nothing but these registers drives the macro
    // pins, so the request takes one cycle more than in the plain macro build, and the group
    // read registers stand in for the wrapper output register.
    localparam int unsigned MEMBERS = ROWS < GROUP_ROWS ? ROWS : GROUP_ROWS;
    localparam int unsigned GROUPS = ROWS / MEMBERS;
    localparam int unsigned MEMBER_W = MEMBERS > 1 ? $clog2(MEMBERS) : 1;
    localparam int unsigned GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;

    logic [    MEMBER_W-1:0]            member;
    logic [     GROUP_W-1:0]            group;
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [      GROUPS-1:0]            group_read_q;
    logic [      GROUPS-1:0]            out_select_q;
    logic [      GROUPS-1:0][WIDTH-1:0] group_rdata_q;

`ifndef SYNTHESIS
    `include "sol_ram_tiles.svh"
`endif

    if (MEMBERS > 1) begin : g_member_select
      assign member = array_addr[MACRO_ADDR_W+:MEMBER_W];
    end else begin : g_member_select
      assign member = '0;
    end

    if (GROUPS > 1) begin : g_group_select
      assign group = array_addr[ADDR_W-1-:GROUP_W];
    end else begin : g_group_select
      assign group = '0;
    end

    assign macro_addr = MACRO_ADDR_W'(array_addr);
    assign wdata_pad  = PAD_W'(array_wdata);

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic                               take;
      logic                               req_q;
      logic                               we_q;
      logic [    MEMBER_W-1:0]            member_q;
      logic [MACRO_ADDR_W-1:0]            addr_q;
      logic [       PAD_W-1:0]            wdata_q;
      logic [    MEMBER_W-1:0]            read_member_q;
      logic [     MEMBERS-1:0][WIDTH-1:0] member_rdata;

      assign take = array_req && group == GROUP_W'(g);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          req_q           <= 1'b0;
          we_q            <= 1'b0;
          group_read_q[g] <= 1'b0;
        end else begin
          req_q           <= take;
          we_q            <= take && array_we;
          group_read_q[g] <= req_q && !we_q;
        end
      end

      always_ff @(posedge clk_i) begin
        if (take) begin
          member_q <= member;
          addr_q   <= macro_addr;
        end
        if (take && array_we) begin
          wdata_q <= wdata_pad;
        end
        if (req_q && !we_q) begin
          read_member_q <= member_q;
        end
        if (group_read_q[g]) begin
          group_rdata_q[g] <= member_rdata[read_member_q];
        end
      end

      for (genvar m = 0; m < MEMBERS; m++) begin : g_member
        localparam int unsigned R = g * MEMBERS + m;

        logic select;

        assign select = req_q && member_q == MEMBER_W'(m);

        for (genvar c = 0; c < COLS; c++) begin : g_col
          localparam int unsigned MACRO_BITS = c < FULL_COLS ? MACRO_W : LAST_W;
          localparam int unsigned USED_W = c < FULL_COLS ? MACRO_W : REM_W;

          logic [MACRO_BITS-1:0] macro_rdata;

          if (MACRO_BITS == 32) begin : g_macro
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_q),
                .addr_in(addr_q),
                .wd_in  (wdata_q[c*MACRO_W+:32]),
                .rd_out (macro_rdata)
            );
          end else if (MACRO_BITS == 34) begin : g_macro
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_q),
                .addr_in(addr_q),
                .wd_in  (wdata_q[c*MACRO_W+:34]),
                .rd_out (macro_rdata)
            );
          end else begin : g_macro
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_q),
                .addr_in(addr_q),
                .wd_in  (wdata_q[c*MACRO_W+:MACRO_W]),
                .rd_out (macro_rdata)
            );
          end

          assign member_rdata[m][c*MACRO_W+:USED_W] = macro_rdata[USED_W-1:0];

          if (MACRO_BITS > USED_W) begin : g_spare
            logic unused_rdata;
            assign unused_rdata = ^macro_rdata[MACRO_BITS-1:USED_W];
          end

`ifndef SYNTHESIS
          initial tiles[R][c] = g_macro.u_macro.contents();
`endif
        end
      end
    end

    // the group read last is selected after its register, in the reader's cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_select_q <= '0;
      end else if (group_read_q != '0) begin
        out_select_q <= group_read_q;
      end
    end

    always_comb begin
      rdata_o = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        rdata_o |= out_select_q[g] ? group_rdata_q[g] : '0;
      end
    end

  end else if (USE_MACROS) begin : g_store
    logic                               read;
    logic                               read_q;
    logic [       ROW_W-1:0]            row;
    logic [       ROW_W-1:0]            row_q;
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [        ROWS-1:0][WIDTH-1:0] row_rdata;

`ifndef SYNTHESIS
    `include "sol_ram_tiles.svh"
`endif

    assign read = array_req && !array_we;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= read;
      end
    end

    if (ROWS > 1) begin : g_row_select
      assign row = ROW_W'(array_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_row_select
      assign row = '0;
    end

    assign macro_addr = MACRO_ADDR_W'(array_addr);
    assign wdata_pad  = PAD_W'(array_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = array_req && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        localparam int unsigned MACRO_BITS = c < FULL_COLS ? MACRO_W : LAST_W;
        localparam int unsigned USED_W = c < FULL_COLS ? MACRO_W : REM_W;

        logic [MACRO_BITS-1:0] macro_rdata;

        if (MACRO_BITS == 32) begin : g_macro
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (array_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_W+:32]),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_BITS == 34) begin : g_macro
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (array_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_W+:34]),
              .rd_out (macro_rdata)
          );
        end else begin : g_macro
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (array_we),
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

    // Without the output register the read data is valid only in the cycle after the read,
    // and the reader registers it.
    if (OUT_REG) begin : g_out
      logic [WIDTH-1:0] rdata_q;

      always_ff @(posedge clk_i) begin
        if (read_q) begin
          rdata_q <= row_rdata[row_q];
        end
      end

      assign rdata_o = rdata_q;
    end else begin : g_out
      logic unused_read;

      assign unused_read = read_q;
      assign rdata_o     = row_rdata[row_q];
    end

  end else begin : g_store
    logic              read;
    logic              read_q;
    logic [ WIDTH-1:0] mem     [DEPTH];
    logic [ADDR_W-1:0] addr_q;

    assign read = array_req && !array_we;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= read;
      end
    end

    always_ff @(posedge clk_i) begin
      if (array_req && array_we) begin
        mem[array_addr] <= array_wdata;
      end
    end

    // reading a cycle late is safe because a single port cannot write in between
    always_ff @(posedge clk_i) begin
      if (read) begin
        addr_q <= array_addr;
      end
    end

    if (OUT_REG) begin : g_out
      logic [WIDTH-1:0] rdata_q;

      always_ff @(posedge clk_i) begin
        if (read_q) begin
          rdata_q <= mem[addr_q];
        end
      end

      assign rdata_o = rdata_q;
    end else begin : g_out
      logic unused_read;

      assign unused_read = read_q;
      assign rdata_o     = mem[addr_q];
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
  `SOL_ASSERT_INIT(groups_power_of_two,
                   !DISTRIBUTE || (GROUP_ROWS != 0 && (GROUP_ROWS & (GROUP_ROWS - 1)) == 0))
  `SOL_ASSERT_INIT(distributed_has_out_reg, !DISTRIBUTE || OUT_REG)
  `SOL_ASSERT_INIT(distributed_depth_power_of_two, !DISTRIBUTE || DEPTH == 1 << ADDR_W)

  `SOL_ASSERT_KNOWN(req_known, req_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(command_known, req_i ? {we_i, addr_i} : '0, clk_i, rst_ni)
  `SOL_ASSERT(addr_in_range, req_i |-> 32'(addr_i) < DEPTH, clk_i, rst_ni)

endmodule

module tb_ram_1r1w_check #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 3000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model [DEPTH];

  sol_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      value[bit_index] = 1'($urandom);
    end
    return value;
  endfunction

  task automatic fail(string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("%m: %s", what);
    end
  endtask

  task automatic backdoor_round();
    int unsigned row;
    for (int unsigned probe = 0; probe < 8; probe++) begin
      row = $urandom_range(DEPTH - 1, 0);
      if (u_ram.backdoor_read(row) !== model[row]) begin
        fail($sformatf(
             "backdoor read of row %0d: %h, expected %h", row, u_ram.backdoor_read(row), model[row]
             ));
      end
    end
    for (int unsigned probe = 0; probe < 4; probe++) begin
      row = $urandom_range(DEPTH - 1, 0);
      model[row] = random_word();
      u_ram.backdoor_write(row, model[row]);
    end
  endtask

  initial begin
    bit                      pending     [2];
    logic        [WIDTH-1:0] pending_data[2];
    bit                      have_last;
    logic        [WIDTH-1:0] last;
    int unsigned             reads;
    int unsigned             writes;
    int unsigned             collisions;

    done_o = 1'b0;
    errors_o = 0;
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    re = 1'b0;
    raddr = '0;
    pending = '{1'b0, 1'b0};
    pending_data = '{'0, '0};
    have_last = 1'b0;
    last = '0;
    reads = 0;
    writes = 0;
    collisions = 0;

    @(posedge rst_ni);
    for (int unsigned row = 0; row < DEPTH; row++) begin
      model[row] = random_word();
      u_ram.backdoor_write(row, model[row]);
    end

    for (int unsigned cycle = 0; cycle < CYCLES + 2; cycle++) begin
      @(negedge clk_i);

      if (pending[1]) begin
        if (rdata !== pending_data[1]) begin
          fail($sformatf("read data %h, expected %h", rdata, pending_data[1]));
        end
        have_last = 1'b1;
        last = pending_data[1];
      end else if (have_last && rdata !== last) begin
        fail($sformatf("read data changed to %h without a read, held %h", rdata, last));
      end
      pending[1] = pending[0];
      pending_data[1] = pending_data[0];
      pending[0] = 1'b0;

      if (cycle % 128 == 101) begin
        backdoor_round();
      end

      if (cycle % 128 == 100 || cycle >= CYCLES) begin
        we = 1'b0;
        re = 1'b0;
      end else begin
        we = $urandom_range(99, 0) < 60;
        re = $urandom_range(99, 0) < 60;
      end
      waddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata = random_word();
      raddr = $urandom_range(99, 0) < 25 ? waddr : ADDR_W'($urandom_range(DEPTH - 1, 0));

      // the read sees the contents before this cycle's write
      if (re) begin
        pending[0] = 1'b1;
        pending_data[0] = model[raddr];
        reads++;
        if (we && raddr == waddr) begin
          collisions++;
        end
      end
      if (we) begin
        model[waddr] = wdata;
        writes++;
      end
    end

    backdoor_round();
    if (reads < CYCLES / 4 || writes < CYCLES / 4 || collisions < CYCLES / 50) begin
      fail($sformatf(
           "too little traffic, %0d reads, %0d writes, %0d collisions", reads, writes, collisions));
    end
    done_o = 1'b1;
  end

endmodule

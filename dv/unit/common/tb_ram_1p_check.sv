module tb_ram_1p_check #(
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

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model [DEPTH];

  sol_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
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

  // backdoor reads against the model, then a few backdoor writes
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

    done_o = 1'b0;
    errors_o = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    pending = '{1'b0, 1'b0};
    pending_data = '{'0, '0};
    have_last = 1'b0;
    last = '0;
    reads = 0;
    writes = 0;

    @(posedge rst_ni);
    for (int unsigned row = 0; row < DEPTH; row++) begin
      model[row] = random_word();
      u_ram.backdoor_write(row, model[row]);
    end

    for (int unsigned cycle = 0; cycle < CYCLES + 2; cycle++) begin
      @(negedge clk_i);

      // a read driven two cycles ago shows now, and the output holds otherwise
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

      // nothing is in flight one cycle after an idle one
      if (cycle % 128 == 101) begin
        backdoor_round();
      end

      if (cycle % 128 == 100 || cycle >= CYCLES) begin
        req = 1'b0;
      end else begin
        req = $urandom_range(99, 0) < 70;
      end
      we = 1'($urandom);
      addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata = random_word();

      if (req && we) begin
        model[addr] = wdata;
        writes++;
      end else if (req) begin
        pending[0] = 1'b1;
        pending_data[0] = model[addr];
        reads++;
      end
    end

    backdoor_round();
    if (reads < CYCLES / 4 || writes < CYCLES / 4) begin
      fail($sformatf("too little traffic, %0d reads and %0d writes", reads, writes));
    end
    done_o = 1'b1;
  end

endmodule

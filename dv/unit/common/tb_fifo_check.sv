module tb_fifo_check #(
    parameter int unsigned DEPTH        = 2,
    parameter bit          FALL_THROUGH = 1'b0,
    parameter int unsigned CYCLES       = 3000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned errors_o
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] value;
  } item_t;

  logic                        in_valid;
  logic                        in_ready;
  item_t                       in_data;
  logic                        out_valid;
  logic                        out_ready;
  item_t                       out_data;
  logic  [$clog2(DEPTH+1)-1:0] count;
  item_t                       queue     [$];

  sol_fifo #(
      .T           (item_t),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  task automatic fail(string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("%m: %s", what);
    end
  endtask

  initial begin
    int unsigned in_percent;
    int unsigned out_percent;
    int unsigned pushes;
    int unsigned pops;
    int unsigned full_cycles;
    int unsigned bypasses;
    bit          expect_valid;
    item_t       expect_data;

    done_o = 1'b0;
    errors_o = 0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    bypasses = 0;

    @(posedge rst_ni);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // fill, drain and mixed phases
      case ((cycle / 200) % 3)
        0: begin
          in_percent  = 90;
          out_percent = 20;
        end
        1: begin
          in_percent  = 20;
          out_percent = 90;
        end
        default: begin
          in_percent  = 50;
          out_percent = 50;
        end
      endcase
      in_valid  = $urandom_range(99, 0) < in_percent;
      in_data   = item_t'($urandom);
      out_ready = $urandom_range(99, 0) < out_percent;
      #1;

      expect_valid = queue.size() > 0 || (FALL_THROUGH && in_valid);
      expect_data  = queue.size() > 0 ? queue[0] : in_data;
      if (out_valid !== expect_valid) begin
        fail($sformatf("out_valid %b, expected %b", out_valid, expect_valid));
      end
      if (out_valid && out_data !== expect_data) begin
        fail($sformatf("out_data %h, expected %h", out_data, expect_data));
      end
      if (in_ready !== (queue.size() < DEPTH)) begin
        fail($sformatf("in_ready %b with %0d entries", in_ready, queue.size()));
      end
      if (32'(count) != queue.size()) begin
        fail($sformatf("count %0d with %0d entries", count, queue.size()));
      end
      if (queue.size() == DEPTH) begin
        full_cycles++;
      end

      if (out_valid && out_ready && queue.size() == 0) begin
        bypasses++;
      end
      if (in_valid && in_ready) begin
        queue.push_back(in_data);
        pushes++;
      end
      if (out_valid && out_ready) begin
        void'(queue.pop_front());
        pops++;
      end
    end

    if (pushes < CYCLES / 8 || pops < CYCLES / 8 || full_cycles < 10) begin
      fail($sformatf(
           "too little traffic, %0d pushes, %0d pops, %0d cycles full", pushes, pops, full_cycles));
    end
    if (FALL_THROUGH && bypasses == 0) begin
      fail("no fall-through transfer was seen");
    end
    done_o = 1'b1;
  end

endmodule

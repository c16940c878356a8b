module tb_rr_arb_check #(
    parameter int unsigned N      = 5,
    parameter int unsigned CYCLES = 3000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1;
  localparam int unsigned ROUNDS = 8;

  logic [    N-1:0] req;
  logic             advance;
  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             gnt_valid;

  sol_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .advance_i  (advance),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  task automatic fail(string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("%m: %s", what);
    end
  endtask

  initial begin
    int unsigned         pointer;
    int unsigned         winner;
    bit                  found;
    int unsigned         grants  [N];
    int unsigned         waiting [N];
    int unsigned         phase;
    logic        [N-1:0] sticky;

    done_o = 1'b0;
    errors_o = 0;
    req = '0;
    advance = 1'b0;
    pointer = 0;
    sticky = '0;
    for (int unsigned index = 0; index < N; index++) begin
      grants[index]  = 0;
      waiting[index] = 0;
    end

    @(posedge rst_ni);
    for (int unsigned cycle = 0; cycle < CYCLES + N * ROUNDS; cycle++) begin
      @(negedge clk_i);

      // random, then sticky requests with a wait bound, then all requesting
      phase = cycle < CYCLES / 2 ? 0 : cycle < CYCLES ? 1 : 2;
      if (phase == 0) begin
        for (int unsigned index = 0; index < N; index++) begin
          req[index] = $urandom_range(99, 0) < 40;
        end
        advance = $urandom_range(99, 0) < 70;
      end else if (phase == 1) begin
        for (int unsigned index = 0; index < N; index++) begin
          if (!sticky[index]) begin
            sticky[index] = $urandom_range(99, 0) < 30;
          end
        end
        req = sticky;
        advance = 1'b1;
      end else begin
        req = '1;
        advance = 1'b1;
      end
      #1;

      found  = 1'b0;
      winner = 0;
      for (int unsigned step = 0; step < N; step++) begin
        if (!found && req[(pointer+step)%N]) begin
          found  = 1'b1;
          winner = (pointer + step) % N;
        end
      end

      if (gnt_valid !== found) begin
        fail($sformatf("gnt_valid %b with requests %b", gnt_valid, req));
      end
      if (gnt !== (found ? N'(1) << winner : '0)) begin
        fail($sformatf("grant %b with requests %b and pointer %0d", gnt, req, pointer));
      end
      if (found && 32'(gnt_idx) != winner) begin
        fail($sformatf("grant index %0d, expected %0d", gnt_idx, winner));
      end

      if (phase == 1) begin
        for (int unsigned index = 0; index < N; index++) begin
          if (req[index] && !(found && winner == index)) begin
            waiting[index]++;
            if (waiting[index] >= N) begin
              fail($sformatf("requester %0d waited %0d grants", index, waiting[index]));
            end
          end else begin
            waiting[index] = 0;
          end
        end
      end
      if (phase == 2 && found) begin
        grants[winner]++;
      end

      if (advance && found) begin
        pointer = (winner + 1) % N;
        sticky[winner] = 1'b0;
      end
    end

    for (int unsigned index = 0; index < N; index++) begin
      if (grants[index] != ROUNDS) begin
        fail($sformatf(
             "requester %0d had %0d of %0d grants under full load", index, grants[index], N * ROUNDS
             ));
      end
    end
    done_o = 1'b1;
  end

endmodule

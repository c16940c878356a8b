module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned WORDS = 128;
  localparam int unsigned BITS = 64;

  sol_sim_pkg::macro_store         store;
  int unsigned                     writes;
  sol_sim_pkg::macro_addr_t        write_addr;
  logic                     [63:0] write_data;
  logic                     [63:0] write_mask;

  function automatic sol_sim_pkg::macro_store contents();
    if (store == null) begin
      store = new();
    end
    return store;
  endfunction

  initial begin
    logic [31:0] random;
    random = '0;
    writes = 0;
    void'(contents());
    for (int unsigned word = 0; word < WORDS; word++) begin
      for (int unsigned bit_index = 0; bit_index < BITS; bit_index++) begin
        if (bit_index % 32 == 0) begin
          random = $urandom;
        end
        store.mem[word][bit_index] = random[bit_index%32];
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= BITS'(store.mem[sol_sim_pkg::macro_addr_t'(raddr_in)]);
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      write_addr <= sol_sim_pkg::macro_addr_t'(waddr_in);
      write_data <= wdata_in;
      write_mask <= wmask_in;
      writes     <= writes + 1;
    end
  end

  // the write lands after the edge, so a read of that word on the same edge returns the old
  // contents whichever port runs first, and mask bits set are written
  always @(writes) begin : commit
    logic [63:0] merged;
    if (writes != 0) begin
      merged = (BITS'(store.mem[write_addr]) & ~write_mask) | (write_data & write_mask);
      store.mem[write_addr] = sol_sim_pkg::macro_word_t'(merged);
    end
  end

endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned BITS = 34;

  sol_sim_pkg::macro_store         store;
  int unsigned                     writes;
  sol_sim_pkg::macro_addr_t        write_addr;
  logic                     [33:0] write_data;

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

  // a write leaves rd_out unchanged
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      write_addr <= sol_sim_pkg::macro_addr_t'(addr_in);
      write_data <= wd_in;
      writes     <= writes + 1;
    end
    if (ce_in && !we_in) begin
      rd_out <= BITS'(store.mem[sol_sim_pkg::macro_addr_t'(addr_in)]);
    end
  end

  always @(writes) begin
    if (writes != 0) begin
      store.mem[write_addr] = sol_sim_pkg::macro_word_t'(write_data);
    end
  end

endmodule

interface sol_tb_if
  import sol_pkg::*;
  import sol_tb_pkg::*;
(
  input logic clk
);
  logic                    rst_n;
  logic                    irq;
  logic [NUM_CORES-1:0]    core_req_ready;
  logic [NUM_SLICES-1:0]   axi_busy;
  logic [NUM_SLICES-1:0]   marked;

  // configuration port
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0]              pprot;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;

  // backdoor requests served in tb_top
  logic                    snap_arrays;
  logic                    snap_data;
  logic                    poke;
  array_e                  poke_array;
  int unsigned             poke_slice;
  int unsigned             poke_bank;
  int unsigned             poke_row;
  logic [BD_W-1:0]         poke_value;
  logic                    poke_xor;
  logic                    watch;
  int unsigned             watch_slice;
  int unsigned             watch_set;
endinterface

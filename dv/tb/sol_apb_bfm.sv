package sol_apb_pkg;
  import sol_pkg::*;
  import sol_tb_pkg::*;

  // APB4 master on the testbench interface, one transfer at a time
  class sol_apb_bfm;
    // A transfer right after reset waits for the port, so one wait state is allowed on every
    // transfer, although the specification allows none once the port is ready.
    localparam int unsigned MAX_WAIT = 1;

    virtual sol_tb_if vif;

    // cycle of the last transfer's completing edge
    longint unsigned done_cycle;

    function new(virtual sol_tb_if bus);
      vif = bus;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // starts in the cycle after the next clock edge
    task transfer(input logic write, input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                  input logic [APB_DATA_W/8-1:0] strb, output logic [APB_DATA_W-1:0] rdata, output logic err);
      int unsigned waits;
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : '0;
      vif.pstrb <= write ? strb : '0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready) break;
        waits++;
        if (waits > 64) break;
      end
      done_cycle = cycle;
      rdata = vif.prdata;
      err = vif.pslverr;
      check(waits <= MAX_WAIT, $sformatf("APB %s at 0x%03h took %0d wait states", write ? "write" : "read",
                                         addr, waits));
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data, output logic err,
               input logic [APB_DATA_W/8-1:0] strb = '1);
      logic [APB_DATA_W-1:0] unused;
      transfer(1'b1, addr, data, strb, unused, err);
    endtask

    task read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, output logic err);
      transfer(1'b0, addr, '0, '0, data, err);
    endtask
  endclass

endpackage

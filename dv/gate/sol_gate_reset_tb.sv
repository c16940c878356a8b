`timescale 1ns / 1ps

module sol_gate_reset_tb;
  import sol_pkg::*;

  localparam int unsigned POWER_UP_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned INIT_LIMIT = 4 * LLC_SETS + 64;
  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned APB_LIMIT = 16;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam logic [APB_ADDR_W-1:0] STATUS_ADDR = 'h010;
  localparam int unsigned REQUEST_LIMIT = 400;

  // line 9 hashes to slice 0, the only slice of the layout top
  localparam line_t TEST_LINE = line_t'('h9);
  localparam beat_data_t FILL_BEAT_0 = {(BEAT_W / 32) {32'h5a3c_0f01}};
  localparam beat_data_t FILL_BEAT_1 = {(BEAT_W / 32) {32'hc3a5_f002}};

  logic                          clk;
  logic                          rst_n;

  // inputs, held idle
  logic         [ NUM_CORES-1:0] core_req_valid;
  core_req_t    [ NUM_CORES-1:0] core_req;
  logic         [ NUM_CORES-1:0] core_wdata_valid;
  core_wdata_t  [ NUM_CORES-1:0] core_wdata;
  logic         [ NUM_CORES-1:0] core_rsp_ready;
  logic         [ NUM_CORES-1:0] core_rdata_ready;
  logic         [ NUM_CORES-1:0] core_snp_ready;
  logic         [ NUM_CORES-1:0] core_snprsp_valid;
  core_snprsp_t [ NUM_CORES-1:0] core_snprsp;
  logic                          m_axi_awready;
  logic                          m_axi_wready;
  logic                          m_axi_bvalid;
  axi_b_t                        m_axi_b;
  logic                          m_axi_arready;
  logic                          m_axi_rvalid;
  axi_r_t                        m_axi_r;
  logic                          apb_psel;
  logic                          apb_penable;
  logic                          apb_pwrite;
  logic         [APB_ADDR_W-1:0] apb_paddr;

  // control outputs
  logic         [ NUM_CORES-1:0] core_req_ready;
  logic         [ NUM_CORES-1:0] core_wdata_ready;
  logic         [ NUM_CORES-1:0] core_rsp_valid;
  logic         [ NUM_CORES-1:0] core_rdata_valid;
  logic         [ NUM_CORES-1:0] core_snp_valid;
  logic         [ NUM_CORES-1:0] core_snprsp_ready;
  logic                          m_axi_awvalid;
  logic                          m_axi_wvalid;
  logic                          m_axi_bready;
  logic                          m_axi_arvalid;
  logic                          m_axi_rready;
  logic                          apb_pready;
  logic                          apb_pslverr;
  logic                          irq;

  // payload outputs
  core_rsp_t    [ NUM_CORES-1:0] core_rsp;
  core_rdata_t  [ NUM_CORES-1:0] core_rdata;
  core_snp_t    [ NUM_CORES-1:0] core_snp;
  axi_ax_t                       m_axi_aw;
  axi_w_t                        m_axi_w;
  axi_ax_t                       m_axi_ar;
  logic         [APB_DATA_W-1:0] apb_prdata;

  int unsigned                   checks_passed;
  int unsigned                   checks_failed;

  sol_pnr_slice u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_req_valid_i   (core_req_valid),
      .core_req_ready_o   (core_req_ready),
      .core_req_i         (core_req),
      .core_wdata_valid_i (core_wdata_valid),
      .core_wdata_ready_o (core_wdata_ready),
      .core_wdata_i       (core_wdata),
      .core_rsp_valid_o   (core_rsp_valid),
      .core_rsp_ready_i   (core_rsp_ready),
      .core_rsp_o         (core_rsp),
      .core_rdata_valid_o (core_rdata_valid),
      .core_rdata_ready_i (core_rdata_ready),
      .core_rdata_o       (core_rdata),
      .core_snp_valid_o   (core_snp_valid),
      .core_snp_ready_i   (core_snp_ready),
      .core_snp_o         (core_snp),
      .core_snprsp_valid_i(core_snprsp_valid),
      .core_snprsp_ready_o(core_snprsp_ready),
      .core_snprsp_i      (core_snprsp),
      .m_axi_awvalid_o    (m_axi_awvalid),
      .m_axi_awready_i    (m_axi_awready),
      .m_axi_aw_o         (m_axi_aw),
      .m_axi_wvalid_o     (m_axi_wvalid),
      .m_axi_wready_i     (m_axi_wready),
      .m_axi_w_o          (m_axi_w),
      .m_axi_bvalid_i     (m_axi_bvalid),
      .m_axi_bready_o     (m_axi_bready),
      .m_axi_b_i          (m_axi_b),
      .m_axi_arvalid_o    (m_axi_arvalid),
      .m_axi_arready_i    (m_axi_arready),
      .m_axi_ar_o         (m_axi_ar),
      .m_axi_rvalid_i     (m_axi_rvalid),
      .m_axi_rready_o     (m_axi_rready),
      .m_axi_r_i          (m_axi_r),
      .apb_psel_i         (apb_psel),
      .apb_penable_i      (apb_penable),
      .apb_pwrite_i       (apb_pwrite),
      .apb_paddr_i        (apb_paddr),
      .apb_pwdata_i       ('0),
      .apb_pstrb_i        ('0),
      .apb_pprot_i        ('0),
      .apb_pready_o       (apb_pready),
      .apb_prdata_o       (apb_prdata),
      .apb_pslverr_o      (apb_pslverr),
      .irq_o              (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // a port passes when its XOR reduction is 0 or 1
  task automatic check_port(input string name, input logic parity);
    if (parity === 1'b0 || parity === 1'b1) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= REPORT_LIMIT) begin
        $display("FAIL %0t: %s is unknown", $time, name);
      end
    end
  endtask

  task automatic check_control();
    check_port("core_req_ready_o", ^core_req_ready);
    check_port("core_wdata_ready_o", ^core_wdata_ready);
    check_port("core_rsp_valid_o", ^core_rsp_valid);
    check_port("core_rdata_valid_o", ^core_rdata_valid);
    check_port("core_snp_valid_o", ^core_snp_valid);
    check_port("core_snprsp_ready_o", ^core_snprsp_ready);
    check_port("m_axi_awvalid_o", m_axi_awvalid);
    check_port("m_axi_wvalid_o", m_axi_wvalid);
    check_port("m_axi_bready_o", m_axi_bready);
    check_port("m_axi_arvalid_o", m_axi_arvalid);
    check_port("m_axi_rready_o", m_axi_rready);
    check_port("apb_pready_o", apb_pready);
    check_port("apb_pslverr_o", apb_pslverr);
    check_port("irq_o", irq);
    check_payload();
  endtask

  // payloads are checked while their valid is high, as the interface asks
  task automatic check_payload();
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (core_rsp_valid[core] === 1'b1) check_port("core_rsp_o", ^core_rsp[core]);
      if (core_rdata_valid[core] === 1'b1) check_port("core_rdata_o", ^core_rdata[core]);
      if (core_snp_valid[core] === 1'b1) check_port("core_snp_o", ^core_snp[core]);
    end
    if (m_axi_awvalid === 1'b1) check_port("m_axi_aw_o", ^m_axi_aw);
    if (m_axi_wvalid === 1'b1) check_port("m_axi_w_o", ^m_axi_w);
    if (m_axi_arvalid === 1'b1) check_port("m_axi_ar_o", ^m_axi_ar);
    if (apb_pready === 1'b1) check_port("apb_prdata_o", ^apb_prdata);
  endtask

  // outputs are sampled away from the clock edge
  task automatic step();
    @(posedge clk);
    #0.5;
  endtask

  task automatic send_request(input int unsigned core, input req_op_e op, input txn_t txn);
    core_req_t   request;
    int unsigned cycles;
    request              = '0;
    request.op           = op;
    request.line         = TEST_LINE;
    request.txn          = txn;
    core_req[core]       = request;
    core_req_valid[core] = 1'b1;
    cycles               = 0;
    while (core_req_ready[core] !== 1'b1 && cycles < REQUEST_LIMIT) begin
      check_control();
      step();
      cycles++;
    end
    if (core_req_ready[core] !== 1'b1) begin
      checks_failed++;
      $display("FAIL core %0d request %s not accepted after %0d cycles", core, op.name(), cycles);
    end
    step();
    core_req_valid[core] = 1'b0;
  endtask

  // A read of TEST_LINE, filled from memory when from_memory is set and else served by the
  // data array. The memory answers every AR with FILL_BEAT_0 and FILL_BEAT_1.
  task automatic read_line(input int unsigned core, input txn_t txn, input bit from_memory);
    core_rdata_t             beat;
    logic        [BEATS-1:0] beats_seen;
    int unsigned             reads;
    int unsigned             cycles;
    int unsigned             r_beat;
    bit                      ar_taken;
    bit                      r_taken;

    send_request(core, REQ_READ_SHARED, txn);
    beats_seen = '0;
    reads      = 0;
    r_beat     = 0;
    cycles     = 0;
    while (beats_seen !== '1 && cycles < REQUEST_LIMIT) begin
      check_control();
      ar_taken = m_axi_arvalid === 1'b1;
      r_taken  = m_axi_rvalid && m_axi_rready === 1'b1;
      if (ar_taken) begin
        reads++;
        if (m_axi_ar.addr !== AXI_ADDR_W'({TEST_LINE, LINE_OFFSET_W'(0)})) begin
          checks_failed++;
          $display("FAIL AR address %h", m_axi_ar.addr);
        end
      end
      if (core_rdata_valid[core] === 1'b1) begin
        beat = core_rdata[core];
        if (beat.txn !== txn || beat.err !== 1'b0 || beat.poison !== '0 ||
            beat.data !== (beat.beat ? FILL_BEAT_1 : FILL_BEAT_0)) begin
          checks_failed++;
          $display("FAIL core %0d read beat %b txn %h err %b poison %b data %h", core, beat.beat,
                   beat.txn, beat.err, beat.poison, beat.data);
        end else begin
          checks_passed++;
        end
        beats_seen[beat.beat] = 1'b1;
      end
      step();
      cycles++;

      // memory read data, from the cycle after the AR
      if (r_taken) begin
        r_beat++;
        m_axi_r.data = FILL_BEAT_1;
        m_axi_r.last = 1'b1;
        if (r_beat == BEATS) begin
          m_axi_rvalid = 1'b0;
        end
      end
      if (ar_taken) begin
        r_beat       = 0;
        m_axi_rvalid = 1'b1;
        m_axi_r      = '0;
        m_axi_r.id   = m_axi_ar.id;
        m_axi_r.data = FILL_BEAT_0;
        m_axi_r.resp = AXI_RESP_OKAY;
      end
    end
    if (beats_seen !== '1) begin
      checks_failed++;
      $display("FAIL core %0d read of line %h: beats %b after %0d cycles", core, TEST_LINE,
               beats_seen, cycles);
    end
    if (reads != (from_memory ? 1 : 0)) begin
      checks_failed++;
      $display("FAIL core %0d read of line %h: %0d memory reads", core, TEST_LINE, reads);
    end
    $display("MEASURED read_cycles core %0d %0d", core, cycles);
  endtask

  task automatic evict_line(input int unsigned core, input txn_t txn);
    core_rsp_t   response;
    int unsigned cycles;
    bit          acked;
    send_request(core, REQ_EVICT, txn);
    acked  = 1'b0;
    cycles = 0;
    while (!acked && cycles < REQUEST_LIMIT) begin
      check_control();
      if (core_rsp_valid[core] === 1'b1) begin
        response = core_rsp[core];
        acked    = 1'b1;
        if (response.kind !== RSP_EVICT_ACK || response.txn !== txn) begin
          checks_failed++;
          $display("FAIL core %0d eviction answered with kind %h txn %h", core, response.kind,
                   response.txn);
        end
      end
      step();
      cycles++;
    end
    if (!acked) begin
      checks_failed++;
      $display("FAIL core %0d eviction not acknowledged after %0d cycles", core, cycles);
    end
  endtask

  initial begin
    int unsigned cycles;

    checks_passed     = 0;
    checks_failed     = 0;
    core_req_valid    = '0;
    core_req          = '0;
    core_wdata_valid  = '0;
    core_wdata        = '0;
    core_rsp_ready    = '1;
    core_rdata_ready  = '1;
    core_snp_ready    = '1;
    core_snprsp_valid = '0;
    core_snprsp       = '0;
    m_axi_awready     = 1'b1;
    m_axi_wready      = 1'b1;
    m_axi_bvalid      = 1'b0;
    m_axi_b           = '0;
    m_axi_arready     = 1'b1;
    m_axi_rvalid      = 1'b0;
    m_axi_r           = '0;
    apb_psel          = 1'b0;
    apb_penable       = 1'b0;
    apb_pwrite        = 1'b0;
    apb_paddr         = '0;

    // The clock runs with reset released first, so every flop and macro holds X when
    // reset is asserted, as at power-up.
    rst_n             = 1'b1;
    repeat (POWER_UP_CYCLES) step();

    rst_n = 1'b0;
    step();
    repeat (RESET_CYCLES) begin
      check_control();
      step();
    end

    // initialization, then ready at every port
    rst_n  = 1'b1;
    cycles = 0;
    while (core_req_ready !== '1 && cycles < INIT_LIMIT) begin
      check_control();
      step();
      cycles++;
    end
    $display("MEASURED init_cycles %0d", cycles);
    if (core_req_ready !== '1) begin
      checks_failed++;
      $display("FAIL core_req_ready_o is %b after %0d cycles", core_req_ready, cycles);
    end

    repeat (SETTLE_CYCLES) begin
      check_control();
      step();
    end
    check_payload();

    // status reports the end of initialization
    apb_psel  = 1'b1;
    apb_paddr = STATUS_ADDR;
    step();
    apb_penable = 1'b1;
    cycles      = 0;
    while (apb_pready !== 1'b1 && cycles < APB_LIMIT) begin
      check_control();
      step();
      cycles++;
    end
    check_control();
    check_payload();
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata[0] !== 1'b1) begin
      checks_failed++;
      $display("FAIL status read: pready %b pslverr %b prdata %h", apb_pready, apb_pslverr,
               apb_prdata);
    end
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    step();
    check_control();

    // a miss filled from memory, then a hit in the data array after the eviction
    read_line(0, txn_t'(1), 1'b1);
    evict_line(0, txn_t'(2));
    read_line(1, txn_t'(3), 1'b0);
    repeat (SETTLE_CYCLES) begin
      check_control();
      step();
    end

    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) begin
      $fatal(1, "unknown outputs after reset");
    end
    $finish;
  end

endmodule

module tb_top;
  import sol_pkg::*;
  import sol_tb_pkg::*;
  import sol_ref_pkg::*;
  import sol_checker_pkg::*;
  import sol_core_pkg::*;
  import sol_tests_pkg::*;

  import "DPI-C" function int sol_tb_error_count();

  logic clk;
  logic rst_n;

  logic         [NUM_CORES-1:0]  core_req_valid;
  logic         [NUM_CORES-1:0]  core_req_ready;
  core_req_t    [NUM_CORES-1:0]  core_req;
  logic         [NUM_CORES-1:0]  core_wdata_valid;
  logic         [NUM_CORES-1:0]  core_wdata_ready;
  core_wdata_t  [NUM_CORES-1:0]  core_wdata;
  logic         [NUM_CORES-1:0]  core_rsp_valid;
  logic         [NUM_CORES-1:0]  core_rsp_ready;
  core_rsp_t    [NUM_CORES-1:0]  core_rsp;
  logic         [NUM_CORES-1:0]  core_rdata_valid;
  logic         [NUM_CORES-1:0]  core_rdata_ready;
  core_rdata_t  [NUM_CORES-1:0]  core_rdata;
  logic         [NUM_CORES-1:0]  core_snp_valid;
  logic         [NUM_CORES-1:0]  core_snp_ready;
  core_snp_t    [NUM_CORES-1:0]  core_snp;
  logic         [NUM_CORES-1:0]  core_snprsp_valid;
  logic         [NUM_CORES-1:0]  core_snprsp_ready;
  core_snprsp_t [NUM_CORES-1:0]  core_snprsp;

  logic         [NUM_SLICES-1:0] axi_awvalid;
  logic         [NUM_SLICES-1:0] axi_awready;
  axi_ax_t      [NUM_SLICES-1:0] axi_aw;
  logic         [NUM_SLICES-1:0] axi_wvalid;
  logic         [NUM_SLICES-1:0] axi_wready;
  axi_w_t       [NUM_SLICES-1:0] axi_w;
  logic         [NUM_SLICES-1:0] axi_bvalid;
  logic         [NUM_SLICES-1:0] axi_bready;
  axi_b_t       [NUM_SLICES-1:0] axi_b;
  logic         [NUM_SLICES-1:0] axi_arvalid;
  logic         [NUM_SLICES-1:0] axi_arready;
  axi_ax_t      [NUM_SLICES-1:0] axi_ar;
  logic         [NUM_SLICES-1:0] axi_rvalid;
  logic         [NUM_SLICES-1:0] axi_rready;
  axi_r_t       [NUM_SLICES-1:0] axi_r;

  logic                          irq;

  sol_tb_if u_if (.clk(clk));

  assign rst_n = u_if.rst_n;
  assign u_if.irq = irq;
  assign u_if.core_req_ready = core_req_ready;
  assign u_if.axi_busy = axi_arvalid | axi_awvalid | axi_wvalid;
  assign u_if.marked = u_dut.slice_marked;

  sol_llc u_dut (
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
    .m_axi_awvalid_o    (axi_awvalid),
    .m_axi_awready_i    (axi_awready),
    .m_axi_aw_o         (axi_aw),
    .m_axi_wvalid_o     (axi_wvalid),
    .m_axi_wready_i     (axi_wready),
    .m_axi_w_o          (axi_w),
    .m_axi_bvalid_i     (axi_bvalid),
    .m_axi_bready_o     (axi_bready),
    .m_axi_b_i          (axi_b),
    .m_axi_arvalid_o    (axi_arvalid),
    .m_axi_arready_i    (axi_arready),
    .m_axi_ar_o         (axi_ar),
    .m_axi_rvalid_i     (axi_rvalid),
    .m_axi_rready_o     (axi_rready),
    .m_axi_r_i          (axi_r),
    .apb_psel_i         (u_if.psel),
    .apb_penable_i      (u_if.penable),
    .apb_pwrite_i       (u_if.pwrite),
    .apb_paddr_i        (u_if.paddr),
    .apb_pwdata_i       (u_if.pwdata),
    .apb_pstrb_i        (u_if.pstrb),
    .apb_pprot_i        (u_if.pprot),
    .apb_pready_o       (u_if.pready),
    .apb_prdata_o       (u_if.prdata),
    .apb_pslverr_o      (u_if.pslverr),
    .irq_o              (irq)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    sol_core_model #(
      .CORE(c)
    ) u_core (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_o   (core_req_valid[c]),
      .req_ready_i   (core_req_ready[c]),
      .req_o         (core_req[c]),
      .wdata_valid_o (core_wdata_valid[c]),
      .wdata_ready_i (core_wdata_ready[c]),
      .wdata_o       (core_wdata[c]),
      .rsp_valid_i   (core_rsp_valid[c]),
      .rsp_ready_o   (core_rsp_ready[c]),
      .rsp_i         (core_rsp[c]),
      .rdata_valid_i (core_rdata_valid[c]),
      .rdata_ready_o (core_rdata_ready[c]),
      .rdata_i       (core_rdata[c]),
      .snp_valid_i   (core_snp_valid[c]),
      .snp_ready_o   (core_snp_ready[c]),
      .snp_i         (core_snp[c]),
      .snprsp_valid_o(core_snprsp_valid[c]),
      .snprsp_ready_i(core_snprsp_ready[c]),
      .snprsp_o      (core_snprsp[c])
    );
  end

  sol_axi_mem u_mem (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .awvalid_i(axi_awvalid),
    .awready_o(axi_awready),
    .aw_i     (axi_aw),
    .wvalid_i (axi_wvalid),
    .wready_o (axi_wready),
    .w_i      (axi_w),
    .bvalid_o (axi_bvalid),
    .bready_i (axi_bready),
    .b_o      (axi_b),
    .arvalid_i(axi_arvalid),
    .arready_o(axi_arready),
    .ar_i     (axi_ar),
    .rvalid_o (axi_rvalid),
    .rready_i (axi_rready),
    .r_o      (axi_r)
  );

  // passive monitor of slice 0 and its ingress ports
  sol_perf_mon u_perf_mon (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .core_req_valid_i  (u_dut.u_ingress.core_req_valid_i),
    .core_req_ready_i  (u_dut.u_ingress.core_req_ready_o),
    .core_req_i        (u_dut.u_ingress.core_req_i),
    .core_rdata_valid_i(u_dut.u_ingress.core_rdata_valid_o),
    .core_rdata_ready_i(u_dut.u_ingress.core_rdata_ready_i),
    .core_rdata_i      (u_dut.u_ingress.core_rdata_o),
    .core_rsp_valid_i  (u_dut.u_ingress.core_rsp_valid_o),
    .core_rsp_ready_i  (u_dut.u_ingress.core_rsp_ready_i),
    .core_rsp_i        (u_dut.u_ingress.core_rsp_o),
    .req_valid_i       (u_dut.gen_slice[0].u_slice.req_valid_i),
    .req_i             (u_dut.gen_slice[0].u_slice.req_i),
    .credit_i          (u_dut.gen_slice[0].u_slice.credit_o),
    .evict_credit_i    (u_dut.gen_slice[0].u_slice.evict_credit_o),
    .deliver_i         (u_dut.gen_slice[0].u_slice.deliver_i),
    .rsp_valid_i       (u_dut.gen_slice[0].u_slice.rsp_valid_o),
    .rsp_i             (u_dut.gen_slice[0].u_slice.rsp_o),
    .rsp_grant_i       (u_dut.gen_slice[0].u_slice.rsp_grant_i),
    .op_valid_i        (u_dut.gen_slice[0].u_slice.u_tracker.op_valid_o),
    .op_i              (u_dut.gen_slice[0].u_slice.u_tracker.op_o),
    .op_grant_i        (u_dut.gen_slice[0].u_slice.u_tracker.op_grant_i),
    .move_grant_i      (u_dut.gen_slice[0].u_slice.u_tagpipe.move_grant_o),
    .loc_i             (u_dut.gen_slice[0].u_slice.u_tracker.loc_o),
    .data_rsp_valid_i  (u_dut.gen_slice[0].u_slice.u_data.rsp_valid_o),
    .data_wr_valid_i   (u_dut.gen_slice[0].u_slice.u_data.wr_valid_i),
    .data_wr_ready_i   (u_dut.gen_slice[0].u_slice.u_data.wr_ready_o),
    .wb_free_i         (u_dut.gen_slice[0].u_slice.u_mem.wb_free_o),
    .arvalid_i         (u_dut.gen_slice[0].u_slice.m_axi_arvalid_o),
    .arready_i         (u_dut.gen_slice[0].u_slice.m_axi_arready_i),
    .ar_i              (u_dut.gen_slice[0].u_slice.m_axi_ar_o),
    .rvalid_i          (u_dut.gen_slice[0].u_slice.m_axi_rvalid_i),
    .rready_i          (u_dut.gen_slice[0].u_slice.m_axi_rready_o),
    .r_i               (u_dut.gen_slice[0].u_slice.m_axi_r_i),
    .wvalid_i          (u_dut.gen_slice[0].u_slice.m_axi_wvalid_o),
    .wready_i          (u_dut.gen_slice[0].u_slice.m_axi_wready_i)
  );

  // clock, cycle count and end-of-cycle checks
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(negedge clk) begin
    ref_model.end_of_cycle();
    cycle++;
  end

  // backdoor copies of the slice arrays, taken or written on request of the tests
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_bd
    for (genvar b = 0; b < BANKS; b++) begin : gen_bank
      always @(posedge clk) begin
        if (u_if.snap_arrays) begin
          for (int unsigned r = 0; r < TAG_ROWS; r++)
            arrays.tag_rows[s][b][r] = u_dut.gen_slice[s].u_slice.u_tagpipe.gen_bank[b].u_tag_ram.backdoor_read(r);
          for (int unsigned r = 0; r < DIR_ROWS; r++)
            arrays.dir_rows[s][b][r] = u_dut.gen_slice[s].u_slice.u_tagpipe.u_dir.gen_bank[b].u_dir_ram.backdoor_read(r);
        end
        if (u_if.snap_data) begin
          for (int unsigned r = 0; r < DATA_ROWS; r++)
            arrays.data_rows[s][b][r] = u_dut.gen_slice[s].u_slice.u_data.gen_bank[b].u_ram.backdoor_read(r);
        end
        if (u_if.poke && u_if.poke_slice == s && u_if.poke_bank == b) begin
          // an xor poke flips bits of the row as it is in this cycle
          case (u_if.poke_array)
            ARRAY_TAG:
            u_dut.gen_slice[s].u_slice.u_tagpipe.gen_bank[b].u_tag_ram.backdoor_write(u_if.poke_row,
                u_if.poke_value[TAG_ROW_W-1:0] ^
                (u_if.poke_xor ? u_dut.gen_slice[s].u_slice.u_tagpipe.gen_bank[b].u_tag_ram.backdoor_read(u_if.poke_row) :
                 '0));
            ARRAY_DIR:
            u_dut.gen_slice[s].u_slice.u_tagpipe.u_dir.gen_bank[b].u_dir_ram.backdoor_write(u_if.poke_row,
                u_if.poke_value[DIR_ROW_W-1:0] ^
                (u_if.poke_xor ? u_dut.gen_slice[s].u_slice.u_tagpipe.u_dir.gen_bank[b].u_dir_ram.backdoor_read(u_if.poke_row) :
                 '0));
            default:
            u_dut.gen_slice[s].u_slice.u_data.gen_bank[b].u_ram.backdoor_write(u_if.poke_row,
                u_if.poke_value[DATA_ROW_W-1:0] ^
                (u_if.poke_xor ? u_dut.gen_slice[s].u_slice.u_data.gen_bank[b].u_ram.backdoor_read(u_if.poke_row) : '0));
          endcase
        end
        // the tag row of one set and its directory row, copied every cycle
        if (u_if.watch && u_if.watch_slice == s) begin
          if (u_if.watch_set % BANKS == b)
            arrays.watch_tag = u_dut.gen_slice[s].u_slice.u_tagpipe.gen_bank[b].u_tag_ram.backdoor_read(u_if.watch_set / BANKS);
          if ((u_if.watch_set % DIR_SETS) % BANKS == b)
            arrays.watch_dir =
                u_dut.gen_slice[s].u_slice.u_tagpipe.u_dir.gen_bank[b].u_dir_ram.backdoor_read((u_if.watch_set % DIR_SETS) / BANKS);
        end
      end
    end
  end

  // ports stay quiet through reset and initialization
  bit init_phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_phase = 1'b1;
      foreach (first_ready[c]) first_ready[c] = 0;
      if (cycle > 2 && (u_if.pready !== 1'b0 || u_if.prdata !== '0)) fail("APB PREADY or PRDATA not low in reset");
    end else begin
      for (int c = 0; c < NUM_CORES; c++)
        if (core_req_ready[c] && first_ready[c] == 0) first_ready[c] = cycle;
      if (init_phase && core_req_ready != '0) init_phase = 1'b0;
    end
    // at power-up a synchronized reset that starts low has no falling edge, so the flops behind it take their
    // reset at the first clock edges and the first cycles show power-up values
    if (init_phase && cycle > 2) begin
      if (core_req_ready != '0 || core_wdata_ready != '0 || core_snprsp_ready != '0)
        fail($sformatf("core port ready during reset or initialization: req 0x%04h wdata 0x%04h snprsp 0x%04h",
                       core_req_ready, core_wdata_ready, core_snprsp_ready));
      if (core_rsp_valid != '0 || core_rdata_valid != '0 || core_snp_valid != '0)
        fail($sformatf("core port valid during reset or initialization: rsp 0x%04h rdata 0x%04h snp 0x%04h",
                       core_rsp_valid, core_rdata_valid, core_snp_valid));
      if (axi_arvalid != '0 || axi_awvalid != '0 || axi_wvalid != '0)
        fail("AXI master active during reset or initialization");
    end
  end

  string test_name;

  task automatic finish_test();
    int errors;
    ref_model.cov.report();
    errors = sol_tb_error_count();
    if (errors > 0) begin
      checks_failed += longint'(errors);
      $display("FAIL %0d assertion errors reported by the design", errors);
    end
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  initial begin : main
    longint unsigned limit;
    sol_tests tests;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 400000;
    if ($test$plusargs("VERBOSE")) verbose = 1'b1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    u_if.rst_n = 1'b1;
    u_if.snap_arrays = 1'b0;
    u_if.snap_data = 1'b0;
    u_if.poke = 1'b0;
    u_if.poke_xor = 1'b0;
    u_if.watch = 1'b0;
    // the flops behind the synchronized reset can show power-up values up to the first edge,
    // so the design's assertions skip that edge
    $assertoff(0, u_dut);
    #1;
    u_if.rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_dut);
    repeat (3) @(posedge clk);
    @(negedge clk);
    u_if.rst_n = 1'b1;
    tests = new(u_if);
    fork
      begin
        tests.wait_init();
        tests.run_test(test_name);
      end
      begin
        wait (cycle >= limit);
        fail($sformatf("test did not finish within %0d cycles", limit));
      end
    join_any
    disable fork;
    finish_test();
  end

endmodule

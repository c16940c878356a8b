module sol_pnr_slice
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // core ports
    input  logic         [NUM_CORES-1:0] core_req_valid_i,
    output logic         [NUM_CORES-1:0] core_req_ready_o,
    input  core_req_t    [NUM_CORES-1:0] core_req_i,
    input  logic         [NUM_CORES-1:0] core_wdata_valid_i,
    output logic         [NUM_CORES-1:0] core_wdata_ready_o,
    input  core_wdata_t  [NUM_CORES-1:0] core_wdata_i,
    output logic         [NUM_CORES-1:0] core_rsp_valid_o,
    input  logic         [NUM_CORES-1:0] core_rsp_ready_i,
    output core_rsp_t    [NUM_CORES-1:0] core_rsp_o,
    output logic         [NUM_CORES-1:0] core_rdata_valid_o,
    input  logic         [NUM_CORES-1:0] core_rdata_ready_i,
    output core_rdata_t  [NUM_CORES-1:0] core_rdata_o,
    output logic         [NUM_CORES-1:0] core_snp_valid_o,
    input  logic         [NUM_CORES-1:0] core_snp_ready_i,
    output core_snp_t    [NUM_CORES-1:0] core_snp_o,
    input  logic         [NUM_CORES-1:0] core_snprsp_valid_i,
    output logic         [NUM_CORES-1:0] core_snprsp_ready_o,
    input  core_snprsp_t [NUM_CORES-1:0] core_snprsp_i,

    // memory
    output logic    m_axi_awvalid_o,
    input  logic    m_axi_awready_i,
    output axi_ax_t m_axi_aw_o,
    output logic    m_axi_wvalid_o,
    input  logic    m_axi_wready_i,
    output axi_w_t  m_axi_w_o,
    input  logic    m_axi_bvalid_i,
    output logic    m_axi_bready_o,
    input  axi_b_t  m_axi_b_i,
    output logic    m_axi_arvalid_o,
    input  logic    m_axi_arready_i,
    output axi_ax_t m_axi_ar_o,
    input  logic    m_axi_rvalid_i,
    output logic    m_axi_rready_o,
    input  axi_r_t  m_axi_r_i,

    // configuration
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [  APB_DATA_W-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  logic                                            rst_n;

  cfg_t                                            cfg;
  logic                                            quiesce;
  logic          [NUM_SLICES-1:0]                  slice_idle;
  logic          [NUM_SLICES-1:0]                  slice_init_done;
  logic                                            init_done;
  slc_event_t    [NUM_SLICES-1:0]                  slice_event;
  err_rec_t      [NUM_SLICES-1:0][ERR_SOURCES-1:0] slice_err;

  logic          [NUM_SLICES-1:0]                  slc_req_valid;
  slc_req_t      [NUM_SLICES-1:0]                  slc_req;
  logic          [NUM_SLICES-1:0]                  slc_credit;
  logic          [NUM_SLICES-1:0]                  slc_evict_credit;
  logic          [NUM_SLICES-1:0]                  slc_wdata_valid;
  slc_wdata_t    [NUM_SLICES-1:0]                  slc_wdata;
  logic          [NUM_SLICES-1:0]                  slc_snprsp_valid;
  slc_snprsp_t   [NUM_SLICES-1:0]                  slc_snprsp;
  trk_vec_t      [NUM_SLICES-1:0]                  slc_deliver;

  core_vec_t     [NUM_SLICES-1:0]                  slc_rdata_offer;
  slc_grant_t    [NUM_SLICES-1:0]                  slc_rdata_grant;
  logic          [NUM_SLICES-1:0]                  slc_rdata_valid;
  slc_rdata_t    [NUM_SLICES-1:0]                  slc_rdata;
  core_vec_t     [NUM_SLICES-1:0]                  slc_rsp_offer;
  slc_grant_t    [NUM_SLICES-1:0]                  slc_rsp_grant;
  logic          [NUM_SLICES-1:0]                  slc_rsp_valid;
  slc_rsp_t      [NUM_SLICES-1:0]                  slc_rsp;
  core_vec_t     [NUM_SLICES-1:0]                  slc_snp_offer;
  slc_grant_t    [NUM_SLICES-1:0]                  slc_snp_grant;
  logic          [NUM_SLICES-1:0]                  slc_snp_valid;
  core_snp_t     [NUM_SLICES-1:0]                  slc_snp;

  logic                                            maint_cmd_valid;
  maint_req_t                                      maint_cmd;
  logic                                            maint_by_way;
  maint_target_t                                   maint_target;
  logic                                            maint_done;
  logic                                            maint_err;
  logic          [NUM_SLICES-1:0]                  slc_maint_valid;
  maint_req_t    [NUM_SLICES-1:0]                  slc_maint;
  logic          [NUM_SLICES-1:0]                  slc_maint_ready;
  logic          [NUM_SLICES-1:0]                  slc_maint_done;
  maint_count_t  [NUM_SLICES-1:0]                  slc_maint_count;
  logic          [NUM_SLICES-1:0]                  slc_maint_lend;
  logic          [NUM_SLICES-1:0]                  slc_maint_err;
  logic          [NUM_SLICES-1:0]                  slc_walk_valid;
  tp_op_t        [NUM_SLICES-1:0]                  slc_walk;
  logic          [NUM_SLICES-1:0]                  slc_walk_urgent;
  logic          [NUM_SLICES-1:0]                  slc_walk_grant;
  logic          [NUM_SLICES-1:0]                  slc_walk_res_valid;
  tp_res_t       [NUM_SLICES-1:0]                  slc_walk_res;
  logic          [NUM_SLICES-1:0][            1:0] slc_walk_spend;
  logic                                            retire_start;
  logic                                            retire_busy;

  logic                                            full_req;
  quiesce_jobs_t                                   full_jobs;
  logic                                            full_ready;
  logic                                            full_err;
  logic                                            hold;
  logic                                            ingress_idle;
  logic          [NUM_SLICES-1:0]                  slice_empty;
  logic          [NUM_SLICES-1:0]                  slice_marked;
  logic          [NUM_SLICES-1:0]                  slice_relocating;
  logic                                            job_start;
  walk_job_e                                       job;
  maint_op_e                                       job_op;
  slice_count_e                                    job_slices;
  logic                                            job_busy;
  logic                                            job_err;
  logic                                            job_cache;
  logic                                            marks_clear;

  // reset
  sol_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign init_done = &slice_init_done;

  // ingress crossbar
  sol_ingress u_ingress (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .init_done_i        (init_done),
      .hold_i             (hold),
      .idle_o             (ingress_idle),
      .core_req_valid_i   (core_req_valid_i),
      .core_req_ready_o   (core_req_ready_o),
      .core_req_i         (core_req_i),
      .core_wdata_valid_i (core_wdata_valid_i),
      .core_wdata_ready_o (core_wdata_ready_o),
      .core_wdata_i       (core_wdata_i),
      .core_rsp_valid_o   (core_rsp_valid_o),
      .core_rsp_ready_i   (core_rsp_ready_i),
      .core_rsp_o         (core_rsp_o),
      .core_rdata_valid_o (core_rdata_valid_o),
      .core_rdata_ready_i (core_rdata_ready_i),
      .core_rdata_o       (core_rdata_o),
      .core_snp_valid_o   (core_snp_valid_o),
      .core_snp_ready_i   (core_snp_ready_i),
      .core_snp_o         (core_snp_o),
      .core_snprsp_valid_i(core_snprsp_valid_i),
      .core_snprsp_ready_o(core_snprsp_ready_o),
      .core_snprsp_i      (core_snprsp_i),
      .slc_req_valid_o    (slc_req_valid),
      .slc_req_o          (slc_req),
      .slc_credit_i       (slc_credit),
      .slc_evict_credit_i (slc_evict_credit),
      .slc_wdata_valid_o  (slc_wdata_valid),
      .slc_wdata_o        (slc_wdata),
      .slc_snprsp_valid_o (slc_snprsp_valid),
      .slc_snprsp_o       (slc_snprsp),
      .slc_deliver_o      (slc_deliver),
      .slc_rdata_offer_i  (slc_rdata_offer),
      .slc_rdata_grant_o  (slc_rdata_grant),
      .slc_rdata_valid_i  (slc_rdata_valid),
      .slc_rdata_i        (slc_rdata),
      .slc_rsp_offer_i    (slc_rsp_offer),
      .slc_rsp_grant_o    (slc_rsp_grant),
      .slc_rsp_valid_i    (slc_rsp_valid),
      .slc_rsp_i          (slc_rsp),
      .slc_snp_offer_i    (slc_snp_offer),
      .slc_snp_grant_o    (slc_snp_grant),
      .slc_snp_valid_i    (slc_snp_valid),
      .slc_snp_i          (slc_snp)
  );

  // slice 0
  sol_slice u_slice (
      .clk_i           (clk_i),
      .slice_id_i      ('0),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .quiesce_i       (quiesce),
      .idle_o          (slice_idle[0]),
      .empty_o         (slice_empty[0]),
      .marked_o        (slice_marked[0]),
      .relocating_o    (slice_relocating[0]),
      .job_cache_i     (job_cache),
      .marks_clear_i   (marks_clear),
      .init_done_o     (slice_init_done[0]),
      .req_valid_i     (slc_req_valid[0]),
      .req_i           (slc_req[0]),
      .credit_o        (slc_credit[0]),
      .evict_credit_o  (slc_evict_credit[0]),
      .wdata_valid_i   (slc_wdata_valid[0]),
      .wdata_i         (slc_wdata[0]),
      .snprsp_valid_i  (slc_snprsp_valid[0]),
      .snprsp_i        (slc_snprsp[0]),
      .deliver_i       (slc_deliver[0]),
      .maint_valid_i   (slc_maint_valid[0]),
      .maint_i         (slc_maint[0]),
      .maint_lend_i    (slc_maint_lend[0]),
      .maint_ready_o   (slc_maint_ready[0]),
      .maint_done_o    (slc_maint_done[0]),
      .maint_count_o   (slc_maint_count[0]),
      .maint_err_o     (slc_maint_err[0]),
      .walk_valid_i    (slc_walk_valid[0]),
      .walk_i          (slc_walk[0]),
      .walk_urgent_i   (slc_walk_urgent[0]),
      .walk_grant_o    (slc_walk_grant[0]),
      .walk_res_valid_o(slc_walk_res_valid[0]),
      .walk_res_o      (slc_walk_res[0]),
      .walk_spend_o    (slc_walk_spend[0]),
      .rdata_offer_o   (slc_rdata_offer[0]),
      .rdata_grant_i   (slc_rdata_grant[0]),
      .rdata_valid_o   (slc_rdata_valid[0]),
      .rdata_o         (slc_rdata[0]),
      .rsp_offer_o     (slc_rsp_offer[0]),
      .rsp_grant_i     (slc_rsp_grant[0]),
      .rsp_valid_o     (slc_rsp_valid[0]),
      .rsp_o           (slc_rsp[0]),
      .snp_offer_o     (slc_snp_offer[0]),
      .snp_grant_i     (slc_snp_grant[0]),
      .snp_valid_o     (slc_snp_valid[0]),
      .snp_o           (slc_snp[0]),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_aw_o      (m_axi_aw_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_w_o       (m_axi_w_o),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_b_i       (m_axi_b_i),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_ar_o      (m_axi_ar_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .m_axi_r_i       (m_axi_r_i),
      .event_o         (slice_event[0]),
      .err_o           (slice_err[0])
  );

  // The other seven slices are absent. They never return a credit or accept a command, so
  // the ingress keeps what it routes to them, and synthesis removes their lanes.
  for (genvar s = 1; s < NUM_SLICES; s++) begin : gen_absent
    assign slice_idle[s]         = 1'b1;
    assign slice_empty[s]        = 1'b1;
    assign slice_marked[s]       = 1'b0;
    assign slice_relocating[s]   = 1'b0;
    assign slice_init_done[s]    = 1'b1;
    assign slice_event[s]        = '0;
    assign slice_err[s]          = '0;
    assign slc_credit[s]         = 1'b0;
    assign slc_evict_credit[s]   = 1'b0;
    assign slc_maint_ready[s]    = 1'b0;
    assign slc_maint_done[s]     = 1'b0;
    assign slc_maint_count[s]    = '0;
    assign slc_maint_err[s]      = 1'b0;
    assign slc_walk_grant[s]     = 1'b0;
    assign slc_walk_res_valid[s] = 1'b0;
    assign slc_walk_res[s]       = '0;
    assign slc_walk_spend[s]     = '0;
    assign slc_rdata_offer[s]    = '0;
    assign slc_rdata_valid[s]    = 1'b0;
    assign slc_rdata[s]          = '0;
    assign slc_rsp_offer[s]      = '0;
    assign slc_rsp_valid[s]      = 1'b0;
    assign slc_rsp[s]            = '0;
    assign slc_snp_offer[s]      = '0;
    assign slc_snp_valid[s]      = 1'b0;
    assign slc_snp[s]            = '0;
  end

  // maintenance
  sol_maint u_maint (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .slices_i        (cfg.slices),
      .cmd_valid_i     (maint_cmd_valid),
      .cmd_i           (maint_cmd),
      .cmd_by_way_i    (maint_by_way),
      .cmd_target_i    (maint_target),
      .done_o          (maint_done),
      .err_o           (maint_err),
      .req_valid_o     (slc_maint_valid),
      .req_o           (slc_maint),
      .req_ready_i     (slc_maint_ready),
      .done_i          (slc_maint_done),
      .count_i         (slc_maint_count),
      .err_i           (slc_maint_err),
      .walk_valid_o    (slc_walk_valid),
      .walk_o          (slc_walk),
      .walk_urgent_o   (slc_walk_urgent),
      .walk_grant_i    (slc_walk_grant),
      .walk_res_valid_i(slc_walk_res_valid),
      .walk_res_i      (slc_walk_res),
      .walk_spend_i    (slc_walk_spend),
      .retire_start_i  (retire_start),
      .retired_i       (cfg.retired),
      .retire_busy_o   (retire_busy),
      .job_start_i     (job_start),
      .job_i           (job),
      .job_op_i        (job_op),
      .job_slices_i    (job_slices),
      .job_busy_o      (job_busy),
      .job_err_o       (job_err),
      .lend_o          (slc_maint_lend)
  );

  // full quiesce
  sol_quiesce u_quiesce (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .req_i         (full_req),
      .jobs_i        (full_jobs),
      .ready_o       (full_ready),
      .err_o         (full_err),
      .hold_o        (hold),
      .ingress_idle_i(ingress_idle),
      .slice_empty_i (slice_empty),
      .internal_req_i(slc_maint_valid),
      .job_start_o   (job_start),
      .job_o         (job),
      .job_op_o      (job_op),
      .job_slices_o  (job_slices),
      .job_busy_i    (job_busy),
      .job_err_i     (job_err),
      .job_cache_o   (job_cache),
      .marks_clear_o (marks_clear)
  );

  // registers
  sol_csr u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_pready_o     (apb_pready_o),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .cfg_o            (cfg),
      .quiesce_o        (quiesce),
      .slice_idle_i     (slice_idle),
      .full_req_o       (full_req),
      .full_jobs_o      (full_jobs),
      .full_ready_i     (full_ready),
      .full_err_i       (full_err),
      .slice_marked_i   (slice_marked),
      .slice_relocating_i(slice_relocating),
      .slice_init_done_i(slice_init_done),
      .maint_cmd_valid_o(maint_cmd_valid),
      .maint_cmd_o      (maint_cmd),
      .maint_by_way_o   (maint_by_way),
      .maint_target_o   (maint_target),
      .maint_done_i     (maint_done),
      .maint_err_i      (maint_err),
      .retire_start_o   (retire_start),
      .retire_busy_i    (retire_busy),
      .slice_event_i    (slice_event),
      .slice_err_i      (slice_err),
      .irq_o            (irq_o)
  );

endmodule

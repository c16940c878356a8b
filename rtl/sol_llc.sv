`include "sol_assert.svh"

module sol_llc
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

    // memory, one AXI4 master per slice
    output logic    [NUM_SLICES-1:0] m_axi_awvalid_o,
    input  logic    [NUM_SLICES-1:0] m_axi_awready_i,
    output axi_ax_t [NUM_SLICES-1:0] m_axi_aw_o,
    output logic    [NUM_SLICES-1:0] m_axi_wvalid_o,
    input  logic    [NUM_SLICES-1:0] m_axi_wready_i,
    output axi_w_t  [NUM_SLICES-1:0] m_axi_w_o,
    input  logic    [NUM_SLICES-1:0] m_axi_bvalid_i,
    output logic    [NUM_SLICES-1:0] m_axi_bready_o,
    input  axi_b_t  [NUM_SLICES-1:0] m_axi_b_i,
    output logic    [NUM_SLICES-1:0] m_axi_arvalid_o,
    input  logic    [NUM_SLICES-1:0] m_axi_arready_i,
    output axi_ax_t [NUM_SLICES-1:0] m_axi_ar_o,
    input  logic    [NUM_SLICES-1:0] m_axi_rvalid_i,
    output logic    [NUM_SLICES-1:0] m_axi_rready_o,
    input  axi_r_t  [NUM_SLICES-1:0] m_axi_r_i,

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

  logic                                          rst_n;

  cfg_t                                          cfg;
  logic                                          quiesce;
  logic        [NUM_SLICES-1:0]                  slice_idle;
  logic        [NUM_SLICES-1:0]                  slice_init_done;
  logic                                          init_done;
  slc_event_t  [NUM_SLICES-1:0]                  slice_event;
  err_rec_t    [NUM_SLICES-1:0][ERR_SOURCES-1:0] slice_err;

  logic        [NUM_SLICES-1:0]                  slc_req_valid;
  slc_req_t    [NUM_SLICES-1:0]                  slc_req;
  logic        [NUM_SLICES-1:0]                  slc_credit;
  logic        [NUM_SLICES-1:0]                  slc_evict_credit;
  logic        [NUM_SLICES-1:0]                  slc_wdata_valid;
  slc_wdata_t  [NUM_SLICES-1:0]                  slc_wdata;
  logic        [NUM_SLICES-1:0]                  slc_snprsp_valid;
  slc_snprsp_t [NUM_SLICES-1:0]                  slc_snprsp;
  trk_vec_t    [NUM_SLICES-1:0]                  slc_deliver;

  core_vec_t   [NUM_SLICES-1:0]                  slc_rdata_offer;
  slc_grant_t  [NUM_SLICES-1:0]                  slc_rdata_grant;
  logic        [NUM_SLICES-1:0]                  slc_rdata_valid;
  slc_rdata_t  [NUM_SLICES-1:0]                  slc_rdata;
  core_vec_t   [NUM_SLICES-1:0]                  slc_rsp_offer;
  slc_grant_t  [NUM_SLICES-1:0]                  slc_rsp_grant;
  logic        [NUM_SLICES-1:0]                  slc_rsp_valid;
  slc_rsp_t    [NUM_SLICES-1:0]                  slc_rsp;
  core_vec_t   [NUM_SLICES-1:0]                  slc_snp_offer;
  slc_grant_t  [NUM_SLICES-1:0]                  slc_snp_grant;
  logic        [NUM_SLICES-1:0]                  slc_snp_valid;
  core_snp_t   [NUM_SLICES-1:0]                  slc_snp;

  logic                                          maint_cmd_valid;
  maint_req_t                                    maint_cmd;
  logic                                          maint_by_way;
  maint_target_t                                 maint_target;
  logic                                          maint_done;
  logic                                          maint_err;
  logic        [NUM_SLICES-1:0]                  slc_maint_valid;
  maint_req_t  [NUM_SLICES-1:0]                  slc_maint;
  logic        [NUM_SLICES-1:0]                  slc_maint_ready;
  logic        [NUM_SLICES-1:0]                  slc_maint_done;
  maint_count_t [NUM_SLICES-1:0]                 slc_maint_count;
  logic        [NUM_SLICES-1:0]                  slc_maint_lend;
  logic        [NUM_SLICES-1:0]                  slc_maint_err;
  logic        [NUM_SLICES-1:0]                  slc_walk_valid;
  tp_op_t      [NUM_SLICES-1:0]                  slc_walk;
  logic        [NUM_SLICES-1:0]                  slc_walk_urgent;
  logic        [NUM_SLICES-1:0]                  slc_walk_grant;
  logic        [NUM_SLICES-1:0]                  slc_walk_res_valid;
  tp_res_t     [NUM_SLICES-1:0]                  slc_walk_res;
  logic        [NUM_SLICES-1:0][1:0]             slc_walk_spend;
  logic                                          retire_start;
  logic                                          retire_busy;

  logic                                          full_req;
  quiesce_jobs_t                                 full_jobs;
  logic                                          full_ready;
  logic                                          full_err;
  logic                                          hold;
  logic                                          ingress_idle;
  logic        [NUM_SLICES-1:0]                  slice_empty;
  logic        [NUM_SLICES-1:0]                  slice_marked;
  logic        [NUM_SLICES-1:0]                  slice_relocating;
  logic                                          job_start;
  walk_job_e                                     job;
  maint_op_e                                     job_op;
  slice_count_e                                  job_slices;
  logic                                          job_busy;
  logic                                          job_err;
  logic                                          job_cache;
  logic                                          marks_clear;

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

  // slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
    sol_slice u_slice (
        .clk_i          (clk_i),
        .slice_id_i     (slice_id_t'(s)),
        .rst_ni         (rst_n),
        .cfg_i          (cfg),
        .quiesce_i      (quiesce),
        .idle_o         (slice_idle[s]),
        .empty_o        (slice_empty[s]),
        .marked_o       (slice_marked[s]),
        .relocating_o   (slice_relocating[s]),
        .job_cache_i    (job_cache),
        .marks_clear_i  (marks_clear),
        .init_done_o    (slice_init_done[s]),
        .req_valid_i    (slc_req_valid[s]),
        .req_i          (slc_req[s]),
        .credit_o       (slc_credit[s]),
        .evict_credit_o (slc_evict_credit[s]),
        .wdata_valid_i  (slc_wdata_valid[s]),
        .wdata_i        (slc_wdata[s]),
        .snprsp_valid_i (slc_snprsp_valid[s]),
        .snprsp_i       (slc_snprsp[s]),
        .deliver_i      (slc_deliver[s]),
        .maint_valid_i  (slc_maint_valid[s]),
        .maint_i        (slc_maint[s]),
        .maint_lend_i   (slc_maint_lend[s]),
        .maint_ready_o  (slc_maint_ready[s]),
        .maint_done_o   (slc_maint_done[s]),
        .maint_count_o  (slc_maint_count[s]),
        .maint_err_o    (slc_maint_err[s]),
        .walk_valid_i   (slc_walk_valid[s]),
        .walk_i         (slc_walk[s]),
        .walk_urgent_i  (slc_walk_urgent[s]),
        .walk_grant_o   (slc_walk_grant[s]),
        .walk_res_valid_o(slc_walk_res_valid[s]),
        .walk_res_o     (slc_walk_res[s]),
        .walk_spend_o   (slc_walk_spend[s]),
        .rdata_offer_o  (slc_rdata_offer[s]),
        .rdata_grant_i  (slc_rdata_grant[s]),
        .rdata_valid_o  (slc_rdata_valid[s]),
        .rdata_o        (slc_rdata[s]),
        .rsp_offer_o    (slc_rsp_offer[s]),
        .rsp_grant_i    (slc_rsp_grant[s]),
        .rsp_valid_o    (slc_rsp_valid[s]),
        .rsp_o          (slc_rsp[s]),
        .snp_offer_o    (slc_snp_offer[s]),
        .snp_grant_i    (slc_snp_grant[s]),
        .snp_valid_o    (slc_snp_valid[s]),
        .snp_o          (slc_snp[s]),
        .m_axi_awvalid_o(m_axi_awvalid_o[s]),
        .m_axi_awready_i(m_axi_awready_i[s]),
        .m_axi_aw_o     (m_axi_aw_o[s]),
        .m_axi_wvalid_o (m_axi_wvalid_o[s]),
        .m_axi_wready_i (m_axi_wready_i[s]),
        .m_axi_w_o      (m_axi_w_o[s]),
        .m_axi_bvalid_i (m_axi_bvalid_i[s]),
        .m_axi_bready_o (m_axi_bready_o[s]),
        .m_axi_b_i      (m_axi_b_i[s]),
        .m_axi_arvalid_o(m_axi_arvalid_o[s]),
        .m_axi_arready_i(m_axi_arready_i[s]),
        .m_axi_ar_o     (m_axi_ar_o[s]),
        .m_axi_rvalid_i (m_axi_rvalid_i[s]),
        .m_axi_rready_o (m_axi_rready_o[s]),
        .m_axi_r_i      (m_axi_r_i[s]),
        .event_o        (slice_event[s]),
        .err_o          (slice_err[s])
    );
  end

  // maintenance
  sol_maint u_maint (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .slices_i   (cfg.slices),
      .cmd_valid_i(maint_cmd_valid),
      .cmd_i      (maint_cmd),
      .cmd_by_way_i(maint_by_way),
      .cmd_target_i(maint_target),
      .done_o     (maint_done),
      .err_o      (maint_err),
      .req_valid_o(slc_maint_valid),
      .req_o      (slc_maint),
      .req_ready_i(slc_maint_ready),
      .done_i     (slc_maint_done),
      .count_i    (slc_maint_count),
      .err_i      (slc_maint_err),
      .walk_valid_o(slc_walk_valid),
      .walk_o     (slc_walk),
      .walk_urgent_o(slc_walk_urgent),
      .walk_grant_i(slc_walk_grant),
      .walk_res_valid_i(slc_walk_res_valid),
      .walk_res_i (slc_walk_res),
      .walk_spend_i(slc_walk_spend),
      .retire_start_i(retire_start),
      .retired_i  (cfg.retired),
      .retire_busy_o(retire_busy),
      .job_start_i(job_start),
      .job_i      (job),
      .job_op_i   (job_op),
      .job_slices_i(job_slices),
      .job_busy_o (job_busy),
      .job_err_o  (job_err),
      .lend_o     (slc_maint_lend)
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

  // core port handshakes
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_checks
    `SOL_ASSERT_KNOWN(req_handshake_known, {core_req_valid_i[c], core_req_ready_o[c]}, clk_i, rst_n)
    `SOL_ASSERT_KNOWN(req_payload_known, core_req_valid_i[c] ? core_req_i[c] : '0, clk_i, rst_n)
    `SOL_ASSERT(req_valid_held, core_req_valid_i[c] && !core_req_ready_o[c] |=> core_req_valid_i[c],
                clk_i, rst_n)
    `SOL_ASSERT(req_payload_held,
                core_req_valid_i[c] && !core_req_ready_o[c] |=> $stable(core_req_i[c]), clk_i,
                rst_n)

    `SOL_ASSERT_KNOWN(wdata_handshake_known, {core_wdata_valid_i[c], core_wdata_ready_o[c]}, clk_i,
                      rst_n)
    `SOL_ASSERT_KNOWN(wdata_payload_known, core_wdata_valid_i[c] ? core_wdata_i[c] : '0, clk_i,
                      rst_n)
    `SOL_ASSERT(wdata_valid_held,
                core_wdata_valid_i[c] && !core_wdata_ready_o[c] |=> core_wdata_valid_i[c], clk_i,
                rst_n)
    `SOL_ASSERT(wdata_payload_held,
                core_wdata_valid_i[c] && !core_wdata_ready_o[c] |=> $stable(core_wdata_i[c]), clk_i,
                rst_n)

    `SOL_ASSERT_KNOWN(snprsp_handshake_known, {core_snprsp_valid_i[c], core_snprsp_ready_o[c]},
                      clk_i, rst_n)
    `SOL_ASSERT_KNOWN(snprsp_payload_known, core_snprsp_valid_i[c] ? core_snprsp_i[c] : '0, clk_i,
                      rst_n)
    `SOL_ASSERT(snprsp_valid_held,
                core_snprsp_valid_i[c] && !core_snprsp_ready_o[c] |=> core_snprsp_valid_i[c], clk_i,
                rst_n)
    `SOL_ASSERT(snprsp_payload_held,
                core_snprsp_valid_i[c] && !core_snprsp_ready_o[c] |=> $stable(core_snprsp_i[c]),
                clk_i, rst_n)

    `SOL_ASSERT_KNOWN(rsp_handshake_known, {core_rsp_valid_o[c], core_rsp_ready_i[c]}, clk_i, rst_n)
    `SOL_ASSERT_KNOWN(rsp_payload_known, core_rsp_valid_o[c] ? core_rsp_o[c] : '0, clk_i, rst_n)
    `SOL_ASSERT(rsp_valid_held, core_rsp_valid_o[c] && !core_rsp_ready_i[c] |=> core_rsp_valid_o[c],
                clk_i, rst_n)
    `SOL_ASSERT(rsp_payload_held,
                core_rsp_valid_o[c] && !core_rsp_ready_i[c] |=> $stable(core_rsp_o[c]), clk_i,
                rst_n)

    `SOL_ASSERT_KNOWN(rdata_handshake_known, {core_rdata_valid_o[c], core_rdata_ready_i[c]}, clk_i,
                      rst_n)
    `SOL_ASSERT_KNOWN(rdata_payload_known, core_rdata_valid_o[c] ? core_rdata_o[c] : '0, clk_i,
                      rst_n)
    `SOL_ASSERT(rdata_valid_held,
                core_rdata_valid_o[c] && !core_rdata_ready_i[c] |=> core_rdata_valid_o[c], clk_i,
                rst_n)
    `SOL_ASSERT(rdata_payload_held,
                core_rdata_valid_o[c] && !core_rdata_ready_i[c] |=> $stable(core_rdata_o[c]), clk_i,
                rst_n)

    `SOL_ASSERT_KNOWN(snp_handshake_known, {core_snp_valid_o[c], core_snp_ready_i[c]}, clk_i, rst_n)
    `SOL_ASSERT_KNOWN(snp_payload_known, core_snp_valid_o[c] ? core_snp_o[c] : '0, clk_i, rst_n)
    `SOL_ASSERT(snp_valid_held, core_snp_valid_o[c] && !core_snp_ready_i[c] |=> core_snp_valid_o[c],
                clk_i, rst_n)
    `SOL_ASSERT(snp_payload_held,
                core_snp_valid_o[c] && !core_snp_ready_i[c] |=> $stable(core_snp_o[c]), clk_i,
                rst_n)
  end

  // axi handshakes
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_axi_checks
    `SOL_ASSERT_KNOWN(aw_handshake_known, {m_axi_awvalid_o[s], m_axi_awready_i[s]}, clk_i, rst_n)
    `SOL_ASSERT_KNOWN(aw_payload_known, m_axi_awvalid_o[s] ? m_axi_aw_o[s] : '0, clk_i, rst_n)
    `SOL_ASSERT(aw_valid_held, m_axi_awvalid_o[s] && !m_axi_awready_i[s] |=> m_axi_awvalid_o[s],
                clk_i, rst_n)
    `SOL_ASSERT(aw_payload_held,
                m_axi_awvalid_o[s] && !m_axi_awready_i[s] |=> $stable(m_axi_aw_o[s]), clk_i, rst_n)

    `SOL_ASSERT_KNOWN(w_handshake_known, {m_axi_wvalid_o[s], m_axi_wready_i[s]}, clk_i, rst_n)
    `SOL_ASSERT_KNOWN(w_payload_known, m_axi_wvalid_o[s] ? m_axi_w_o[s] : '0, clk_i, rst_n)
    `SOL_ASSERT(w_valid_held, m_axi_wvalid_o[s] && !m_axi_wready_i[s] |=> m_axi_wvalid_o[s], clk_i,
                rst_n)
    `SOL_ASSERT(w_payload_held, m_axi_wvalid_o[s] && !m_axi_wready_i[s] |=> $stable(m_axi_w_o[s]),
                clk_i, rst_n)

    `SOL_ASSERT_KNOWN(ar_handshake_known, {m_axi_arvalid_o[s], m_axi_arready_i[s]}, clk_i, rst_n)
    `SOL_ASSERT_KNOWN(ar_payload_known, m_axi_arvalid_o[s] ? m_axi_ar_o[s] : '0, clk_i, rst_n)
    `SOL_ASSERT(ar_valid_held, m_axi_arvalid_o[s] && !m_axi_arready_i[s] |=> m_axi_arvalid_o[s],
                clk_i, rst_n)
    `SOL_ASSERT(ar_payload_held,
                m_axi_arvalid_o[s] && !m_axi_arready_i[s] |=> $stable(m_axi_ar_o[s]), clk_i, rst_n)

    `SOL_ASSERT_KNOWN(b_handshake_known, {m_axi_bvalid_i[s], m_axi_bready_o[s]}, clk_i, rst_n)
    `SOL_ASSERT_KNOWN(b_payload_known, m_axi_bvalid_i[s] ? m_axi_b_i[s] : '0, clk_i, rst_n)
    `SOL_ASSERT(b_valid_held, m_axi_bvalid_i[s] && !m_axi_bready_o[s] |=> m_axi_bvalid_i[s], clk_i,
                rst_n)
    `SOL_ASSERT(b_payload_held, m_axi_bvalid_i[s] && !m_axi_bready_o[s] |=> $stable(m_axi_b_i[s]),
                clk_i, rst_n)

    `SOL_ASSERT_KNOWN(r_handshake_known, {m_axi_rvalid_i[s], m_axi_rready_o[s]}, clk_i, rst_n)
    `SOL_ASSERT_KNOWN(r_payload_known, m_axi_rvalid_i[s] ? m_axi_r_i[s] : '0, clk_i, rst_n)
    `SOL_ASSERT(r_valid_held, m_axi_rvalid_i[s] && !m_axi_rready_o[s] |=> m_axi_rvalid_i[s], clk_i,
                rst_n)
    `SOL_ASSERT(r_payload_held, m_axi_rvalid_i[s] && !m_axi_rready_o[s] |=> $stable(m_axi_r_i[s]),
                clk_i, rst_n)
  end

  // apb handshake
  `SOL_ASSERT_KNOWN(apb_select_known, {apb_psel_i, apb_penable_i}, clk_i, rst_n)
  `SOL_ASSERT_KNOWN(apb_request_known,
                    apb_psel_i ? {apb_pwrite_i, apb_paddr_i, apb_pstrb_i, apb_pprot_i} : '0, clk_i,
                    rst_n)
  `SOL_ASSERT_KNOWN(apb_ready_known, apb_pready_o, clk_i, rst_n)
  `SOL_ASSERT_KNOWN(apb_response_known, apb_pready_o ? {apb_prdata_o, apb_pslverr_o} : '0, clk_i,
                    rst_n)
  `SOL_ASSERT(apb_select_held, apb_psel_i && !apb_pready_o |=> apb_psel_i, clk_i, rst_n)
  `SOL_ASSERT(apb_request_held, apb_psel_i && !(apb_penable_i && apb_pready_o) |=> $stable
                                ({apb_pwrite_i, apb_paddr_i,
                                  apb_pwdata_i & {APB_DATA_W{apb_pwrite_i}}, apb_pstrb_i,
                                  apb_pprot_i}), clk_i, rst_n)

  // Quiet ports in reset and initialization. The reset checks take the cycle after a cycle in
  // reset, because at power-up the first edge shows values that no reset has cleared yet, and
  // their assertion reset is tied off because they watch the reset itself.
  `SOL_ASSERT(core_ready_low_in_reset,
              !rst_n |=> {core_req_ready_o, core_wdata_ready_o, core_snprsp_ready_o} == '0, clk_i,
              1'b1)
  `SOL_ASSERT(core_valid_low_in_reset,
              !rst_n |=> {core_rsp_valid_o, core_rdata_valid_o, core_snp_valid_o} == '0, clk_i,
              1'b1)
  `SOL_ASSERT(axi_quiet_in_reset,
              !rst_n |=> {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o} == '0, clk_i, 1'b1)
  `SOL_ASSERT(apb_quiet_in_reset, !rst_n |=> !apb_pready_o && !apb_pslverr_o, clk_i, 1'b1)
  `SOL_ASSERT(core_ready_low_in_init,
              !init_done |-> {core_req_ready_o, core_wdata_ready_o, core_snprsp_ready_o} == '0,
              clk_i, rst_n)
  `SOL_ASSERT(core_valid_low_in_init,
              !init_done |-> {core_rsp_valid_o, core_rdata_valid_o, core_snp_valid_o} == '0, clk_i,
              rst_n)
  `SOL_ASSERT(axi_quiet_in_init,
              !init_done |-> {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o} == '0, clk_i, rst_n)
  `SOL_ASSERT(lend_under_hold, slc_maint_lend != '0 |-> hold, clk_i, rst_n)

endmodule

`include "sol_assert.svh"

module sol_slice
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input slice_id_t slice_id_i,

    // configuration and status
    input  cfg_t cfg_i,
    input  logic quiesce_i,
    output logic idle_o,
    output logic empty_o,
    output logic marked_o,
    output logic relocating_o,
    input  logic job_cache_i,
    input  logic marks_clear_i,
    output logic init_done_o,

    // from the ingress
    input  logic        req_valid_i,
    input  slc_req_t    req_i,
    output logic        credit_o,
    output logic        evict_credit_o,
    input  logic        wdata_valid_i,
    input  slc_wdata_t  wdata_i,
    input  logic        snprsp_valid_i,
    input  slc_snprsp_t snprsp_i,
    input  trk_vec_t    deliver_i,

    // maintenance requests
    input  logic         maint_valid_i,
    input  maint_req_t   maint_i,
    input  logic         maint_lend_i,
    output logic         maint_ready_o,
    output logic         maint_done_o,
    output maint_count_t maint_count_o,
    output logic         maint_err_o,

    // maintenance walker
    input  logic    walk_valid_i,
    input  tp_op_t  walk_i,
    input  logic    walk_urgent_i,
    output logic    walk_grant_o,
    output logic    walk_res_valid_o,
    output tp_res_t walk_res_o,
    output logic [1:0] walk_spend_o,

    // to the ingress
    output core_vec_t  rdata_offer_o,
    input  slc_grant_t rdata_grant_i,
    output logic       rdata_valid_o,
    output slc_rdata_t rdata_o,
    output core_vec_t  rsp_offer_o,
    input  slc_grant_t rsp_grant_i,
    output logic       rsp_valid_o,
    output slc_rsp_t   rsp_o,
    output core_vec_t  snp_offer_o,
    input  slc_grant_t snp_grant_i,
    output logic       snp_valid_o,
    output core_snp_t  snp_o,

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

    // events and errors
    output slc_event_t                   event_o,
    output err_rec_t   [ERR_SOURCES-1:0] err_o
);

  // tracker and tag pipeline
  logic            [ TRACKERS-1:0] op_valid;
  tp_op_t          [ TRACKERS-1:0] op;
  logic            [ TRACKERS-1:0] op_grant;
  loc_rec_t        [ TRACKERS-1:0] loc;
  logic                            res_valid;
  tp_res_t                         res;
  logic                            cam_valid;
  line_t           [          1:0] cam_line;
  logic            [          1:0] cam_line_valid;
  logic                            cam_hit;
  logic                            pipe_idle;
  logic                            trk_empty;

  // data array
  logic                            data_rd_valid;
  data_rd_t                        data_rd;
  logic                            data_rsp_valid;
  data_rd_rsp_t                    data_rsp;
  logic                            data_next_valid;
  data_rd_t                        data_next;
  data_room_t                      data_rd_free;
  wb_mask_t                        data_wb_pend;
  logic            [    BANKS-1:0] data_wr_valid;
  data_wr_t        [    BANKS-1:0] data_wr;
  logic            [    BANKS-1:0] data_wr_ready;
  logic            [    BANKS-1:0] data_wr_wait;

  // memory interface
  logic                            ar_valid;
  mem_ar_t                         ar;
  logic                            ar_ready;
  logic                            fill_valid;
  mem_fill_t                       fill;
  logic            [       WB_W:0] wb_free;
  logic                            wb_alloc_valid;
  mem_wb_alloc_t                   wb_alloc;
  wb_id_t                          wb_alloc_id;
  mem_line_t       [MEM_LINES-1:0] mem_lines;
  logic                            wr_resp_valid;
  line_t                           wr_resp_line;
  logic                            wr_resp_err;

  // relocation
  logic            [RELOC_SLOTS-1:0] move_valid;
  tp_op_t          [RELOC_SLOTS-1:0] move;
  logic            [RELOC_SLOTS-1:0] move_grant;
  loc_rec_t        [RELOC_SLOTS-1:0] slot_loc;
  logic            [RELOC_SLOTS-1:0] slot_free;
  logic            [RELOC_SLOTS-1:0] slot_free_q;
  logic            [RELOC_SLOTS-1:0][1:0] slot_rec_q;
  logic                              slot_kick;
  mem_line_t       [RELOC_SLOTS-1:0] slot_lines;
  logic                              take_valid;
  logic            [   TRACKERS-1:0] owed;
  way_rec_t        [   TRACKERS-1:0] reserve;
  logic                              turn_kick;
  logic            [RELOC_SLOTS-1:0] skip_valid_q;
  logic                              slot_hold;
  reloc_skip_t     [RELOC_SLOTS-1:0] slot_skip;
  logic                              slot_relocating;
  reloc_take_t                       take;
  logic                              bit_valid;
  set_t                              bit_set;
  logic                              bit_value;
  logic                              reloc_idle;
  logic                              slot_wr_valid;
  logic                              slot_wr_ready;
  data_wr_t                          slot_wr;
  logic                              slot_wbdata_valid;
  mem_wbdata_t                       slot_wbdata;
  logic                              slot_release_valid;
  mem_wb_release_t                   slot_release;

  // tracker sides of the shared data and memory ports
  logic            [    BANKS-1:0] trk_wr_valid;
  data_wr_t        [    BANKS-1:0] trk_wr;
  logic            [    BANKS-1:0] trk_wr_ready;
  logic                            trk_wbdata_valid;
  mem_wbdata_t                     trk_wbdata;
  logic                            lbuf_wbdata_valid;
  mem_wbdata_t                     lbuf_wbdata;
  logic                            trk_release_valid;
  mem_wb_release_t                 trk_release;

  // snoops
  logic                            snp_req_valid;
  logic                            snp_req_ready;
  snp_op_e                         snp_req_op;
  line_t                           snp_req_line;
  trk_id_t                         snp_req_tracker;
  core_vec_t                       snp_req_targets;
  logic                            snp_done_valid;
  trk_id_t                         snp_done_tracker;
  core_vec_t                       snp_done_held;
  logic                            snp_done_dirty;
  logic                            snoop_idle;

  assign idle_o = pipe_idle;

  sol_tracker u_tracker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .init_done_i       (init_done_o),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .credit_o          (credit_o),
      .evict_credit_o    (evict_credit_o),
      .wdata_valid_i     (wdata_valid_i),
      .wdata_i           (wdata_i),
      .deliver_i         (deliver_i),
      .maint_valid_i     (maint_valid_i),
      .maint_i           (maint_i),
      .maint_lend_i      (maint_lend_i),
      .maint_ready_o     (maint_ready_o),
      .maint_done_o      (maint_done_o),
      .maint_count_o     (maint_count_o),
      .maint_err_o       (maint_err_o),
      .empty_o           (trk_empty),
      .rdata_offer_o     (rdata_offer_o),
      .rdata_grant_i     (rdata_grant_i),
      .rdata_valid_o     (rdata_valid_o),
      .rdata_o           (rdata_o),
      .rsp_offer_o       (rsp_offer_o),
      .rsp_grant_i       (rsp_grant_i),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_o             (rsp_o),
      .op_valid_o        (op_valid),
      .op_o              (op),
      .op_grant_i        (op_grant),
      .loc_o             (loc),
      .res_valid_i       (res_valid),
      .res_i             (res),
      .cam_valid_i       (cam_valid),
      .cam_line_i        (cam_line),
      .cam_line_valid_i  (cam_line_valid),
      .cam_hit_o         (cam_hit),
      .data_rsp_valid_i  (data_rsp_valid),
      .data_rsp_i        (data_rsp),
      .data_next_valid_i (data_next_valid),
      .data_next_dest_i  (data_next.dest),
      .data_next_id_i    (data_next.dest_id),
      .data_wr_valid_o   (trk_wr_valid),
      .data_wr_o         (trk_wr),
      .data_wr_ready_i   (trk_wr_ready),
      .ar_valid_o        (ar_valid),
      .ar_o              (ar),
      .ar_ready_i        (ar_ready),
      .fill_valid_i      (fill_valid),
      .fill_i            (fill),
      .wbdata_valid_o    (trk_wbdata_valid),
      .wbdata_o          (trk_wbdata),
      .lbuf_wbdata_valid_o(lbuf_wbdata_valid),
      .lbuf_wbdata_o     (lbuf_wbdata),
      .wb_release_valid_o(trk_release_valid),
      .wb_release_o      (trk_release),
      .mem_lines_i       (mem_lines),
      .slot_lines_i      (slot_lines),
      .slot_kick_i       (slot_kick),
      .hold_i            (slot_hold),
      .owed_o            (owed),
      .reserve_o         (reserve),
      .wr_resp_valid_i   (wr_resp_valid),
      .wr_resp_line_i    (wr_resp_line),
      .wr_resp_err_i     (wr_resp_err),
      .snp_req_valid_o   (snp_req_valid),
      .snp_req_ready_i   (snp_req_ready),
      .snp_req_op_o      (snp_req_op),
      .snp_req_line_o    (snp_req_line),
      .snp_req_tracker_o (snp_req_tracker),
      .snp_req_targets_o (snp_req_targets),
      .snp_done_valid_i  (snp_done_valid),
      .snp_done_tracker_i(snp_done_tracker),
      .snp_done_held_i   (snp_done_held),
      .snp_done_dirty_i  (snp_done_dirty)
  );

  assign walk_res_o = res;

  sol_tagpipe u_tagpipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .quiesce_i       (quiesce_i),
      .idle_o          (pipe_idle),
      .init_done_o     (init_done_o),
      .marked_o        (marked_o),
      .job_cache_i     (job_cache_i),
      .marks_clear_i   (marks_clear_i),
      .op_valid_i      (op_valid),
      .op_i            (op),
      .op_grant_o      (op_grant),
      .loc_i           (loc),
      .res_valid_o     (res_valid),
      .res_o           (res),
      .move_valid_i    (move_valid),
      .move_i          (move),
      .move_grant_o    (move_grant),
      .slot_loc_i      (slot_loc),
      .slot_skip_i     (slot_skip),
      .slot_hold_i     (slot_hold),
      .owed_i          (owed),
      .reserve_i       (reserve),
      .turn_kick_o     (turn_kick),
      .slot_free_i     (slot_free),
      .take_valid_o    (take_valid),
      .take_o          (take),
      .bit_valid_o     (bit_valid),
      .bit_set_o       (bit_set),
      .bit_value_o     (bit_value),
      .walk_valid_i    (walk_valid_i),
      .walk_i          (walk_i),
      .walk_urgent_i   (walk_urgent_i),
      .walk_grant_o    (walk_grant_o),
      .walk_res_valid_o(walk_res_valid_o),
      .walk_spend_o    (walk_spend_o),
      .cam_valid_o     (cam_valid),
      .cam_line_o      (cam_line),
      .cam_line_valid_o(cam_line_valid),
      .cam_hit_i       (cam_hit),
      .data_rd_valid_o (data_rd_valid),
      .data_rd_o       (data_rd),
      .data_wr_wait_i  (data_wr_wait),
      .data_rd_free_i  (data_rd_free),
      .wb_free_i       (wb_free),
      .wb_alloc_valid_o(wb_alloc_valid),
      .wb_alloc_o      (wb_alloc),
      .wb_alloc_id_i   (wb_alloc_id),
      .event_o         (event_o),
      .err_o           (err_o[ERR_SRC_TAGPIPE])
  );

  sol_reloc u_reloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .bit_valid_i       (bit_valid),
      .bit_set_i         (bit_set),
      .bit_value_i       (bit_value),
      .slot_free_o       (slot_free),
      .take_valid_i      (take_valid),
      .take_i            (take),
      .op_valid_o        (move_valid),
      .op_o              (move),
      .op_grant_i        (move_grant),
      .res_valid_i       (res_valid),
      .res_i             (res),
      .data_rsp_valid_i  (data_rsp_valid),
      .data_rsp_i        (data_rsp),
      .wr_valid_o        (slot_wr_valid),
      .wr_o              (slot_wr),
      .wr_ready_i        (slot_wr_ready),
      .wbdata_valid_o    (slot_wbdata_valid),
      .wbdata_o          (slot_wbdata),
      .wb_release_valid_o(slot_release_valid),
      .wb_release_o      (slot_release),
      .loc_o             (slot_loc),
      .lines_o           (slot_lines),
      .idle_o            (reloc_idle),
      .hold_o            (slot_hold),
      .skip_o            (slot_skip),
      .relocating_o      (slot_relocating)
  );

  // a relocation is decided from a home pass that clears a pointer until its line is placed
  assign relocating_o = slot_relocating || |owed || (take_valid && take.kind == MOVE_RELOCATE);

  // A slot that frees, drops a location or clears its skipped ways, or a new turn of the
  // relocating slot, lets replayed operations try again.
  always_comb begin
    slot_kick = turn_kick;
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      slot_kick |= skip_valid_q[s] && !slot_skip[s].valid;
      slot_kick |= slot_free[s] && !slot_free_q[s];
      slot_kick |= slot_rec_q[s][0] && !slot_loc[s].llc_valid;
      slot_kick |= slot_rec_q[s][1] && !slot_loc[s].dir_valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q  <= '1;
      slot_rec_q   <= '0;
      skip_valid_q <= '0;
    end else begin
      slot_free_q <= slot_free;
      for (int s = 0; s < RELOC_SLOTS; s++) begin
        slot_rec_q[s]   <= {slot_loc[s].dir_valid, slot_loc[s].llc_valid};
        skip_valid_q[s] <= slot_skip[s].valid;
      end
    end
  end

  // Array writes of the slots and the trackers take turns on the port of the write's sub-bank.
  // A refused write keeps its turn, because the data array needs it held until accepted.
  logic [BANKS-1:0] slot_here;
  logic [BANKS-1:0] slot_wins;
  logic [BANKS-1:0] wr_hold_q;
  logic [BANKS-1:0] wr_hold_slot_q;
  logic [BANKS-1:0] wr_last_slot_q;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      slot_here[bank] = slot_wr_valid && slot_wr.set[BANK_W-1:0] == BANK_W'(bank);
      if (wr_hold_q[bank]) begin
        slot_wins[bank] = wr_hold_slot_q[bank];
      end else if (slot_here[bank] && trk_wr_valid[bank]) begin
        slot_wins[bank] = !wr_last_slot_q[bank];
      end else begin
        slot_wins[bank] = slot_here[bank];
      end
      data_wr_valid[bank] = slot_here[bank] || trk_wr_valid[bank];
      data_wr[bank]       = slot_wins[bank] ? slot_wr : trk_wr[bank];
      trk_wr_ready[bank]  = data_wr_ready[bank] && !slot_wins[bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_hold_q      <= '0;
      wr_hold_slot_q <= '0;
      wr_last_slot_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        wr_hold_q[bank]      <= data_wr_valid[bank] && !data_wr_ready[bank];
        wr_hold_slot_q[bank] <= slot_wins[bank];
        if (data_wr_valid[bank] && data_wr_ready[bank]) begin
          wr_last_slot_q[bank] <= slot_wins[bank];
        end
      end
    end
  end

  assign slot_wr_ready = |(data_wr_ready & slot_wins & slot_here);

  sol_data u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (data_rd_valid),
      .rd_i       (data_rd),
      .rd_free_o  (data_rd_free),
      .rsp_next_valid_o(data_next_valid),
      .rsp_next_o (data_next),
      .rsp_valid_o(data_rsp_valid),
      .rsp_o      (data_rsp),
      .wb_pend_o  (data_wb_pend),
      .wr_valid_i (data_wr_valid),
      .wr_i       (data_wr),
      .wr_ready_o (data_wr_ready),
      .wr_wait_o  (data_wr_wait),
      .err_o      (err_o[ERR_SRC_DATA])
  );

  sol_mem u_mem (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .m_axi_awvalid_o     (m_axi_awvalid_o),
      .m_axi_awready_i     (m_axi_awready_i),
      .m_axi_aw_o          (m_axi_aw_o),
      .m_axi_wvalid_o      (m_axi_wvalid_o),
      .m_axi_wready_i      (m_axi_wready_i),
      .m_axi_w_o           (m_axi_w_o),
      .m_axi_bvalid_i      (m_axi_bvalid_i),
      .m_axi_bready_o      (m_axi_bready_o),
      .m_axi_b_i           (m_axi_b_i),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_ar_o          (m_axi_ar_o),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o),
      .m_axi_r_i           (m_axi_r_i),
      .ar_valid_i          (ar_valid),
      .ar_i                (ar),
      .ar_ready_o          (ar_ready),
      .fill_valid_o        (fill_valid),
      .fill_o              (fill),
      .wb_free_o           (wb_free),
      .wb_alloc_valid_i    (wb_alloc_valid),
      .wb_alloc_i          (wb_alloc),
      .wb_alloc_id_o       (wb_alloc_id),
      .data_rsp_valid_i    (data_rsp_valid),
      .data_rsp_i          (data_rsp),
      .wb_pend_i           (data_wb_pend),
      .wbdata_valid_i      (trk_wbdata_valid),
      .wbdata_i            (trk_wbdata),
      .lbuf_wbdata_valid_i (lbuf_wbdata_valid),
      .lbuf_wbdata_i       (lbuf_wbdata),
      .wb_release_valid_i  (trk_release_valid),
      .wb_release_i        (trk_release),
      .slot_wbdata_valid_i (slot_wbdata_valid),
      .slot_wbdata_i       (slot_wbdata),
      .slot_release_valid_i(slot_release_valid),
      .slot_release_i      (slot_release),
      .lines_o             (mem_lines),
      .wr_resp_valid_o     (wr_resp_valid),
      .wr_resp_line_o      (wr_resp_line),
      .wr_resp_err_o       (wr_resp_err),
      .err_o               (err_o[ERR_SRC_MEM])
  );

  sol_snoop u_snoop (
      .clk_i         (clk_i),
      .slice_id_i    (slice_id_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .req_valid_i   (snp_req_valid),
      .req_ready_o   (snp_req_ready),
      .req_op_i      (snp_req_op),
      .req_line_i    (snp_req_line),
      .req_tracker_i (snp_req_tracker),
      .req_targets_i (snp_req_targets),
      .snprsp_valid_i(snprsp_valid_i),
      .snprsp_i      (snprsp_i),
      .wdata_valid_i (wdata_valid_i),
      .wdata_i       (wdata_i),
      .done_valid_o  (snp_done_valid),
      .done_tracker_o(snp_done_tracker),
      .done_held_o   (snp_done_held),
      .done_dirty_o  (snp_done_dirty),
      .idle_o        (snoop_idle),
      .snp_offer_o   (snp_offer_o),
      .snp_grant_i   (snp_grant_i),
      .snp_valid_o   (snp_valid_o),
      .snp_o         (snp_o),
      .err_o         (err_o[ERR_SRC_SNOOP])
  );

  // empty of transactions
  logic mem_empty;
  logic empty_q;

  always_comb begin
    mem_empty = wb_free == (WB_W + 1)'(WB_ENTRIES);
    for (int index = 0; index < MEM_LINES; index++) begin
      mem_empty &= !mem_lines[index].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b0;
    end else begin
      empty_q <= trk_empty && snoop_idle && reloc_idle && mem_empty;
    end
  end

  assign empty_o = empty_q;

  // the trackers take only the destination of an announced beat
  logic unused_next;

  assign unused_next = ^{data_next.set, data_next.way};

  `SOL_ASSERT(slot_turn_on_own_bank, (slot_wins & ~slot_here) == '0, clk_i, rst_ni)
  `SOL_ASSERT(slot_beat_apart,
              slot_wbdata_valid && trk_wbdata_valid |-> slot_wbdata.entry != trk_wbdata.entry,
              clk_i, rst_ni)
  `SOL_ASSERT(slot_release_apart,
              slot_release_valid && trk_release_valid |-> slot_release.entry != trk_release.entry,
              clk_i, rst_ni)
  `SOL_ASSERT(array_beat_to_pending_entry,
              data_rsp_valid && data_rsp.dest == DEST_WB |-> data_wb_pend[data_rsp.dest_id[WB_W-1:0]],
              clk_i, rst_ni)

  // an owed relocation passes to the slot's own report without a gap
  for (genvar t = 0; t < TRACKERS; t++) begin : gen_owed_check
    `SOL_ASSERT(owed_until_slot_relocates, $fell(owed[t]) |-> slot_relocating, clk_i, rst_ni)
  end

endmodule

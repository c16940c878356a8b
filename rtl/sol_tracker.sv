`include "sol_assert.svh"

module sol_tracker
  import sol_pkg::*;
  import sol_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // only the inclusion policy is read, in an assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_done_i,

    // requests and write data
    input  logic       req_valid_i,
    input  slc_req_t   req_i,
    output logic       credit_o,
    output logic       evict_credit_o,
    input  logic       wdata_valid_i,
    input  slc_wdata_t wdata_i,
    input  trk_vec_t   deliver_i,

    // maintenance requests
    input  logic         maint_valid_i,
    input  maint_req_t   maint_i,
    input  logic         maint_lend_i,
    output logic         maint_ready_o,
    output logic         maint_done_o,
    output maint_count_t maint_count_o,
    output logic         maint_err_o,
    output logic         empty_o,

    // responses
    output core_vec_t  rdata_offer_o,
    input  slc_grant_t rdata_grant_i,
    output logic       rdata_valid_o,
    output slc_rdata_t rdata_o,
    output core_vec_t  rsp_offer_o,
    input  slc_grant_t rsp_grant_i,
    output logic       rsp_valid_o,
    output slc_rsp_t   rsp_o,

    // tag pipeline
    output logic     [TRACKERS-1:0] op_valid_o,
    output tp_op_t   [TRACKERS-1:0] op_o,
    input  logic     [TRACKERS-1:0] op_grant_i,
    output loc_rec_t [TRACKERS-1:0] loc_o,
    input  logic                    res_valid_i,
    input  tp_res_t                 res_i,
    input  logic                    cam_valid_i,
    input  line_t    [         1:0] cam_line_i,
    input  logic     [         1:0] cam_line_valid_i,
    output logic                    cam_hit_o,

    // data array
    input  logic                     data_rsp_valid_i,
    input  data_rd_rsp_t             data_rsp_i,
    input  logic                     data_next_valid_i,
    input  data_dest_e               data_next_dest_i,
    input  trk_id_t                  data_next_id_i,
    output logic         [BANKS-1:0] data_wr_valid_o,
    output data_wr_t     [BANKS-1:0] data_wr_o,
    input  logic         [BANKS-1:0] data_wr_ready_i,

    // memory
    output logic                            ar_valid_o,
    output mem_ar_t                         ar_o,
    input  logic                            ar_ready_i,
    input  logic                            fill_valid_i,
    input  mem_fill_t                       fill_i,
    output logic                            wbdata_valid_o,
    output mem_wbdata_t                     wbdata_o,
    output logic                            lbuf_wbdata_valid_o,
    output mem_wbdata_t                     lbuf_wbdata_o,
    output logic                            wb_release_valid_o,
    output mem_wb_release_t                 wb_release_o,
    input  mem_line_t       [MEM_LINES-1:0] mem_lines_i,
    input  logic                            wr_resp_valid_i,
    input  line_t                           wr_resp_line_i,
    input  logic                            wr_resp_err_i,

    // relocation slots
    input  mem_line_t [RELOC_SLOTS-1:0] slot_lines_i,
    input  logic                        slot_kick_i,
    input  logic                        hold_i,
    output logic      [   TRACKERS-1:0] owed_o,
    output way_rec_t  [   TRACKERS-1:0] reserve_o,

    // snoops
    output logic      snp_req_valid_o,
    input  logic      snp_req_ready_i,
    output snp_op_e   snp_req_op_o,
    output line_t     snp_req_line_o,
    output trk_id_t   snp_req_tracker_o,
    output core_vec_t snp_req_targets_o,
    input  logic      snp_done_valid_i,
    input  trk_id_t   snp_done_tracker_i,
    input  core_vec_t snp_done_held_i,
    input  logic      snp_done_dirty_i
);

  // allocation stage
  logic                                          alloc_valid;
  slc_req_t                                      alloc_req;
  trk_id_t                                       alloc_index;
  trk_vec_t                                      alloc;
  trk_vec_t                                      start;
  trk_vec_t                                      pending;
  logic                                          alloc_maint;
  maint_op_e                                     alloc_maint_op;
  logic                                          alloc_evacuate;
  trk_vec_t                                      maint_free;
  trk_vec_t                                      maint_err;

  // tracker state
  trk_vec_t                                      busy;
  trk_vec_t                                      waiting;
  slc_req_t        [    TRACKERS-1:0]            req;
  line_t           [    TRACKERS-1:0]            line;
  core_id_t        [    TRACKERS-1:0]            core;
  trk_vec_t                                      wb_lacking;
  trk_vec_t                                      free;
  trk_vec_t                                      sec_valid;
  line_t           [    TRACKERS-1:0]            sec_line;
  trk_vec_t                                      sec_set;
  trk_vec_t                                      sec_drop;
  trk_vec_t                                      loc_drop;
  sec_set_t                                      sec_bypass;
  logic                                          kick_q;
  trk_vec_t                                      lbuf_clear;
  logic            [    TRACKERS-1:0][BEATS-1:0] present;

  // requests of the trackers
  trk_vec_t                                      ar_req;
  trk_vec_t                                      ar_grant;
  trk_vec_t                                      rel_req;
  mem_wb_release_t [    TRACKERS-1:0]            rel;
  trk_vec_t                                      rel_grant;
  trk_vec_t                                      snp_to_wb;
  wb_id_t          [    TRACKERS-1:0]            vic_wb;
  logic            [    TRACKERS-1:0][BEATS-1:0] wr_req;
  trk_wr_t         [    TRACKERS-1:0]            wr;
  trk_vec_t                                      wr_grant;
  logic            [    TRACKERS-1:0]            wr_done_to;
  logic            [    TRACKERS-1:0]            wr_done_beat_to;
  trk_vec_t                                      snp_req;
  trk_snp_t        [    TRACKERS-1:0]            snp;
  trk_vec_t                                      snp_grant;
  trk_rsp_t        [    TRACKERS-1:0]            trk_rsp;
  trk_vec_t                                      sent;

  // acknowledgements of Evict and WriteBack
  trk_vec_t                                      ack_req;
  trk_vec_t                                      ack_grant;
  trk_id_t                                       ack_tracker;
  logic                                          ack_push;
  logic                                          ack_early;
  ack_t                                          ack;
  ack_count_t                                    ack_count;
  logic                                          ack_credit;
  logic                                          ack_evict_credit;
  ack_count_t                                    ack_held;
  ack_count_t                                    ack_evict_held;
  trk_vec_t                                      ack_late_free;

  // results of tracker operations, and a line handed to a slot by one of them
  logic                                          res_valid;
  logic                                          hand_valid;
  mem_line_t       [  HELD_LINES-1:0]            held_lines;

  // registered fill beat
  mem_fill_t                                     fill_q;
  logic            [    TRACKERS-1:0][BEATS-1:0] fill_write_q;
  trk_vec_t                                      fill_row;

  // write data routing
  logic                                          wdata_wb;
  logic                                          wdata_snoop;
  trk_vec_t                                      wb_match;
  trk_vec_t                                      core_write;

  // line buffer read ports
  trk_id_t         [  LBUF_PORTS-1:0]            lbuf_rd_index;
  logic            [  LBUF_PORTS-1:0]            lbuf_rd_beat;
  beat_data_t      [  LBUF_PORTS-1:0]            lbuf_rd_data;
  poison_t         [  LBUF_PORTS-1:0]            lbuf_rd_poison;

  // requests out and array writes
  logic                                          ar_sent;
  logic            [WRITE_STAGES-1:0]            wr_beat;
  trk_id_t         [WRITE_STAGES-1:0]            write_lbuf_index;
  logic            [WRITE_STAGES-1:0]            write_lbuf_beat;
  beat_data_t      [WRITE_STAGES-1:0]            write_lbuf_data;
  poison_t         [WRITE_STAGES-1:0]            write_lbuf_poison;
  logic                                          wbdata_valid_q;
  mem_wbdata_t                                   wbdata_q;

  // allocation and credits
  sol_tracker_alloc u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_i),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .credit_o          (credit_o),
      .evict_credit_o    (evict_credit_o),
      .maint_valid_i     (maint_valid_i),
      .maint_i           (maint_i),
      .maint_lend_i      (maint_lend_i),
      .maint_ready_o     (maint_ready_o),
      .maint_done_o      (maint_done_o),
      .maint_count_o     (maint_count_o),
      .maint_err_o       (maint_err_o),
      .busy_i            (busy),
      .free_i            (free),
      .maint_free_i      (maint_free),
      .maint_err_i       (maint_err),
      .ack_late_free_i   (ack_late_free),
      .ack_credit_i      (ack_credit),
      .ack_evict_credit_i(ack_evict_credit),
      .ack_held_i        (ack_held),
      .ack_evict_held_i  (ack_evict_held),
      .alloc_valid_o     (alloc_valid),
      .alloc_req_o       (alloc_req),
      .alloc_index_o     (alloc_index),
      .alloc_o           (alloc),
      .alloc_maint_o     (alloc_maint),
      .alloc_maint_op_o  (alloc_maint_op),
      .alloc_evacuate_o  (alloc_evacuate)
  );

  // line compare, wait chains, age order
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      line[t] = req[t].line;
      core[t] = req[t].core;
    end
  end

  assign res_valid = res_valid_i && res_i.src == SRC_TRACKER;
  assign hand_valid = res_valid && res_i.status == RES_DONE && res_i.rel_valid;
  assign held_lines = {slot_lines_i, mem_lines_i};

  // decoded from the result itself, so that the victim check does not wait for the trackers
  assign sec_bypass.valid = res_valid && (res_i.status inside {RES_DIR_VICTIM, RES_MOVE_ON} ||
      (res_i.status == RES_DONE && res_i.vic_valid));
  assign sec_bypass.tracker = res_i.tracker;
  assign sec_bypass.line = res_i.status inside {RES_DIR_VICTIM, RES_MOVE_ON} ? res_i.dvic_line :
      res_i.vic_line;

  assign wdata_wb = wdata_valid_i && wdata_i.kind == WDATA_WRITEBACK;
  assign wdata_snoop = wdata_valid_i && wdata_i.kind == WDATA_SNOOP;

  sol_tracker_cam u_cam (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .busy_i          (busy),
      .line_i          (line),
      .core_i          (core),
      .sec_valid_i     (sec_valid),
      .sec_line_i      (sec_line),
      .sec_set_i       (sec_bypass),
      .free_i          (free),
      .sec_drop_i      (sec_drop),
      .arrive_valid_i  (req_valid_i),
      .arrive_line_i   (req_i.line),
      .alloc_valid_i   (alloc_valid),
      .alloc_index_i   (alloc_index),
      .alloc_line_i    (alloc_req.line),
      .alloc_wb_i      (alloc_req.op == REQ_WRITEBACK),
      .alloc_core_i    (alloc_req.core),
      .start_o         (start),
      .pending_o       (pending),
      .mem_lines_i     (held_lines),
      .slot_lines_i    (slot_lines_i),
      .hand_valid_i    (hand_valid),
      .hand_line_i     (res_i.vic_line),
      .cam_valid_i     (cam_valid_i),
      .cam_line_i      (cam_line_i),
      .cam_line_valid_i(cam_line_valid_i),
      .cam_hit_o       (cam_hit_o),
      .wb_valid_i      (wdata_wb),
      .wb_core_i       (wdata_i.core),
      .wb_lacking_i    (wb_lacking),
      .wb_match_o      (wb_match)
  );

  // any released lock or line lets replayed operations try again
  // The kick is registered to keep the result off the issue logic of every tracker. A replay
  // that returns in the cycle after a release then waits one cycle for the kick.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_q <= 1'b0;
    end else begin
      kick_q <= |free || |sec_drop || |loc_drop || slot_kick_i;
    end
  end

  // fill beats
  // A fill beat is registered with its row decoded before the line buffer and the trackers see
  // it, because the tracker index does not reach every row's write enable within one cycle. The
  // beat comes from sol_mem unregistered, so a miss gains no cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_write_q <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        for (int b = 0; b < BEATS; b++) begin
          fill_write_q[t][b] <= fill_valid_i && fill_i.tracker == trk_id_t'(t) &&
              fill_i.beat == 1'(b);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      fill_q <= fill_i;
    end
  end

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      fill_row[t] = |fill_write_q[t];
    end
  end

  // trackers
  for (genvar t = 0; t < TRACKERS; t++) begin : gen_entry
    sol_tracker_entry #(
        .INDEX(t)
    ) u_entry (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .alloc_i(alloc[t]),
        .alloc_req_i(alloc_req),
        .alloc_maint_i(alloc_maint),
        .alloc_maint_op_i(alloc_maint_op),
        .alloc_evacuate_i(alloc_evacuate),
        .start_i(start[t]),
        .busy_o(busy[t]),
        .waiting_o(waiting[t]),
        .req_o(req[t]),
        .wb_lacking_o(wb_lacking[t]),
        .free_o(free[t]),
        .maint_o(maint_free[t]),
        .maint_err_o(maint_err[t]),
        .wr_resp_valid_i(wr_resp_valid_i && wr_resp_line_i == line[t]),
        .wr_resp_err_i(wr_resp_err_i),
        .sec_valid_o(sec_valid[t]),
        .sec_line_o(sec_line[t]),
        .sec_set_o(sec_set[t]),
        .sec_drop_o(sec_drop[t]),
        .loc_drop_o(loc_drop[t]),
        .op_valid_o(op_valid_o[t]),
        .op_o(op_o[t]),
        .op_grant_i(op_grant_i[t]),
        .kick_i(kick_q),
        .res_valid_i(res_valid && res_i.tracker == trk_id_t'(t)),
        .res_i(res_i),
        .loc_o(loc_o[t]),
        .hold_i(hold_i),
        .owed_o(owed_o[t]),
        .reserve_o(reserve_o[t]),
        .lbuf_clear_o(lbuf_clear[t]),
        .present_i(present[t]),
        .array_valid_i(data_rsp_valid_i && data_rsp_i.dest == DEST_TRACKER &&
                     data_rsp_i.dest_id == trk_id_t'(t)),
        .array_beat_i(data_rsp_i.beat),
        .array_next_i(data_next_valid_i && data_next_dest_i == DEST_TRACKER &&
                      data_next_id_i == trk_id_t'(t)),
        .fill_valid_i(fill_row[t]),
        .fill_beat_i(fill_q.beat),
        .fill_err_i(fill_q.err),
        .ar_req_o(ar_req[t]),
        .ar_grant_i(ar_grant[t]),
        .ar_sent_i(ar_sent),
        .rel_req_o(rel_req[t]),
        .rel_o(rel[t]),
        .rel_grant_i(rel_grant[t]),
        .snp_to_wb_o(snp_to_wb[t]),
        .vic_wb_o(vic_wb[t]),
        .wr_req_o(wr_req[t]),
        .wr_o(wr[t]),
        .wr_grant_i(wr_grant[t]),
        .wr_beat_i(wr_beat[wr[t].set[0]]),
        .wr_done_i(wr_done_to[t]),
        .wr_done_beat_i(wr_done_beat_to[t]),
        .snp_req_o(snp_req[t]),
        .snp_o(snp[t]),
        .snp_grant_i(snp_grant[t]),
        .snp_done_i(snp_done_valid_i && snp_done_tracker_i == trk_id_t'(t)),
        .snp_dirty_i(snp_done_dirty_i),
        .snp_held_i(snp_done_held_i),
        .rsp_o(trk_rsp[t]),
        .sent_i(sent[t]),
        .deliver_i(deliver_i[t]),
        .ack_req_o(ack_req[t]),
        .ack_grant_i(ack_grant[t])
    );
  end

  // line buffers, written through a one-hot select
  // snoop data of an inclusion victim bypasses the line buffer into its writeback entry
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      core_write[t] = wdata_wb ? wb_match[t] :
          wdata_snoop && wdata_i.tracker == trk_id_t'(t) && !snp_to_wb[t];
    end
  end

  sol_tracker_lbuf u_lbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (lbuf_clear),
      .array_valid_i (data_rsp_valid_i && data_rsp_i.dest == DEST_TRACKER),
      .array_index_i (data_rsp_i.dest_id),
      .array_beat_i  (data_rsp_i.beat),
      .array_data_i  (data_rsp_i.data),
      .array_poison_i(data_rsp_i.poison),
      .fill_write_i  (fill_write_q),
      .fill_data_i   (fill_q.data),
      .fill_poison_i (fill_q.poison),
      .core_write_i  (core_write),
      .core_beat_i   (wdata_i.beat),
      .core_data_i   (wdata_i.data),
      .core_snoop_i  (wdata_snoop),
      .rd_index_i    (lbuf_rd_index),
      .rd_beat_i     (lbuf_rd_beat),
      .rd_data_o     (lbuf_rd_data),
      .rd_poison_o   (lbuf_rd_poison),
      .present_o     (present)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbdata_valid_q <= 1'b0;
      wbdata_q       <= '0;
    end else begin
      wbdata_valid_q <= wdata_snoop && snp_to_wb[wdata_i.tracker];
      if (wdata_snoop) begin
        wbdata_q.entry  <= vic_wb[wdata_i.tracker];
        wbdata_q.beat   <= wdata_i.beat;
        wbdata_q.data   <= wdata_i.data;
        wbdata_q.poison <= '0;
      end
    end
  end

  assign wbdata_valid_o = wbdata_valid_q;
  assign wbdata_o = wbdata_q;

  // responses
  sol_tracker_out u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .trk_i             (trk_rsp),
      .present_i         (present),
      .lbuf_index_o      (lbuf_rd_index[LBUF_PORT_RDATA]),
      .lbuf_beat_o       (lbuf_rd_beat[LBUF_PORT_RDATA]),
      .lbuf_data_i       (lbuf_rd_data[LBUF_PORT_RDATA]),
      .lbuf_poison_i     (lbuf_rd_poison[LBUF_PORT_RDATA]),
      .stage_index_o     (lbuf_rd_index[LBUF_PORT_STAGE]),
      .stage_data_i      (lbuf_rd_data[LBUF_PORT_STAGE]),
      .stage_poison_i    (lbuf_rd_poison[LBUF_PORT_STAGE]),
      .array_next_i      (data_next_valid_i && data_next_dest_i == DEST_TRACKER),
      .array_next_index_i(data_next_id_i),
      .array_valid_i     (data_rsp_valid_i && data_rsp_i.dest == DEST_TRACKER),
      .array_index_i     (data_rsp_i.dest_id),
      .array_beat_i      (data_rsp_i.beat),
      .array_data_i      (data_rsp_i.data),
      .array_poison_i    (data_rsp_i.poison),
      .rdata_offer_o     (rdata_offer_o),
      .rdata_grant_i     (rdata_grant_i),
      .rdata_valid_o     (rdata_valid_o),
      .rdata_o           (rdata_o),
      .rsp_offer_o       (rsp_offer_o),
      .rsp_grant_i       (rsp_grant_i),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_o             (rsp_o),
      .sent_o            (sent),
      .ack_push_i        (ack_push),
      .ack_i             (ack),
      .ack_count_o       (ack_count),
      .ack_credit_o      (ack_credit),
      .ack_evict_credit_o(ack_evict_credit),
      .ack_held_o        (ack_held),
      .ack_evict_held_o  (ack_evict_held)
  );

  assign lbuf_rd_beat[LBUF_PORT_STAGE] = 1'b0;

  // acknowledgement pushes, one per cycle
  // The pushed tracker frees in the same cycle. While the queue is short its credit returns at
  // once, otherwise the acknowledgement keeps the credit until it is sent, which bounds the
  // queue by the credits.
  sol_rr_arb #(
      .N(TRACKERS)
  ) u_ack_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ack_req),
      .advance_i  (1'b1),
      .gnt_o      (ack_grant),
      .gnt_idx_o  (ack_tracker),
      .gnt_valid_o(ack_push)
  );

  assign ack_early = ack_count < ACK_COUNT_W'(ACK_EARLY);
  assign empty_o = busy == '0 && !alloc_valid && ack_count == '0;
  assign ack_late_free = ack_early ? '0 : ack_grant;
  assign ack.credit = !ack_early;
  assign ack.evict = ack_tracker >= trk_id_t'(GENERAL_TRACKERS);
  assign ack.core = trk_rsp[ack_tracker].core;
  assign ack.txn = trk_rsp[ack_tracker].txn;
  assign ack.kind = trk_rsp[ack_tracker].kind;

  // fill, snoop and release requests
  sol_tracker_request u_request (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .miss_valid_i      (res_valid && res_i.status == RES_DONE && res_i.fill),
      .miss_tracker_i    (res_i.tracker),
      .line_i            (line),
      .ar_req_i          (ar_req),
      .ar_grant_o        (ar_grant),
      .ar_sent_o         (ar_sent),
      .ar_valid_o        (ar_valid_o),
      .ar_o              (ar_o),
      .ar_ready_i        (ar_ready_i),
      .snp_req_i         (snp_req),
      .snp_i             (snp),
      .snp_grant_o       (snp_grant),
      .snp_req_valid_o   (snp_req_valid_o),
      .snp_req_ready_i   (snp_req_ready_i),
      .snp_req_op_o      (snp_req_op_o),
      .snp_req_line_o    (snp_req_line_o),
      .snp_req_tracker_o (snp_req_tracker_o),
      .snp_req_targets_o (snp_req_targets_o),
      .rel_req_i         (rel_req),
      .rel_i             (rel),
      .rel_grant_o       (rel_grant),
      .wb_release_valid_o(wb_release_valid_o),
      .wb_release_o      (wb_release_o)
  );

  // array writes
  sol_tracker_write u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_req_i       (wr_req),
      .wr_i           (wr),
      .wr_grant_o     (wr_grant),
      .wr_beat_o      (wr_beat),
      .wr_done_o      (wr_done_to),
      .wr_done_beat_o (wr_done_beat_to),
      .lbuf_index_o   (write_lbuf_index),
      .lbuf_beat_o    (write_lbuf_beat),
      .lbuf_data_i    (write_lbuf_data),
      .lbuf_poison_i  (write_lbuf_poison),
      .data_wr_valid_o(data_wr_valid_o),
      .data_wr_o      (data_wr_o),
      .data_wr_ready_i(data_wr_ready_i),
      .mem_valid_o    (lbuf_wbdata_valid_o),
      .mem_o          (lbuf_wbdata_o)
  );

  for (genvar stage = 0; stage < WRITE_STAGES; stage++) begin : gen_write_port
    localparam int unsigned LBUF_PORT = stage == 0 ? LBUF_PORT_ARRAY : LBUF_PORT_ARRAY_ODD;

    assign lbuf_rd_index[LBUF_PORT] = write_lbuf_index[stage];
    assign lbuf_rd_beat[LBUF_PORT]  = write_lbuf_beat[stage];
    assign write_lbuf_data[stage]   = lbuf_rd_data[LBUF_PORT];
    assign write_lbuf_poison[stage] = lbuf_rd_poison[LBUF_PORT];
  end

  // assertions
  for (genvar t = GENERAL_TRACKERS; t < TRACKERS; t++) begin : gen_evict_check
    `SOL_ASSERT(evict_tracker_holds_eviction,
                busy[t] |-> req[t].op inside {REQ_EVICT, REQ_WRITEBACK}, clk_i, rst_ni)
  end

  `SOL_ASSERT(
      policy_built,
      init_done_i |-> cfg_i.incl inside {POLICY_RELOCATING, POLICY_CLASSIC, POLICY_NON_INCLUSIVE},
      clk_i, rst_ni)
  `SOL_ASSERT(deliver_to_busy, (deliver_i & ~busy) == '0, clk_i, rst_ni)
  `SOL_ASSERT(ack_push_frees, (ack_grant & ~free) == '0, clk_i, rst_ni)
  `SOL_ASSERT(ack_queue_bounded,
              int'(ack_count) - int'(ack_held) - int'(ack_evict_held) <= int'(ACK_EARLY), clk_i,
              rst_ni)
  `SOL_ASSERT(op_grant_onehot, $onehot0(op_grant_i), clk_i, rst_ni)
  `SOL_ASSERT(op_grant_to_valid, (op_grant_i & ~op_valid_o) == '0, clk_i, rst_ni)
  `SOL_ASSERT(op_valid_drops_after_grant, |op_grant_i |=> (op_valid_o & $past(op_grant_i)) == '0,
              clk_i, rst_ni)
  `SOL_ASSERT(result_to_busy, res_valid |-> busy[res_i.tracker], clk_i, rst_ni)
  `SOL_ASSERT(fill_to_busy, (fill_row & ~busy) == '0, clk_i, rst_ni)
  `SOL_ASSERT(fill_write_onehot, $onehot0(fill_write_q), clk_i, rst_ni)
  `SOL_ASSERT(fill_row_named, fill_row != '0 |-> fill_row[fill_q.tracker], clk_i, rst_ni)
  `SOL_ASSERT(snoop_done_to_busy, snp_done_valid_i |-> busy[snp_done_tracker_i], clk_i, rst_ni)
  `SOL_ASSERT(snoop_data_to_busy, wdata_snoop |-> busy[wdata_i.tracker], clk_i, rst_ni)
  `SOL_ASSERT(array_data_to_busy,
              data_rsp_valid_i && data_rsp_i.dest == DEST_TRACKER |-> busy[data_rsp_i.dest_id],
              clk_i, rst_ni)
  `SOL_ASSERT(waiters_issue_nothing, (waiting & op_valid_o) == '0, clk_i, rst_ni)
  `SOL_ASSERT(pending_waits, (pending & ~waiting) == '0, clk_i, rst_ni)
  `SOL_ASSERT(write_done_to_busy, (wr_done_to & ~busy) == '0, clk_i, rst_ni)
  `SOL_ASSERT(ar_bypass_to_miss, ar_sent |-> busy[res_i.tracker], clk_i, rst_ni)
  `SOL_ASSERT(secondary_bypass_exact, sec_bypass.valid == |sec_set, clk_i, rst_ni)
  `SOL_ASSERT(one_line_buffer_writer, $onehot0(core_write), clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(req_valid_known, req_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(wdata_valid_known, wdata_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(res_valid_known, res_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(fill_valid_known, fill_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(deliver_known, deliver_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(op_grant_known, op_grant_i, clk_i, rst_ni)

endmodule

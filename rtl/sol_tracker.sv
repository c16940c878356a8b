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
    output logic       empty_o,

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
    input  logic         data_rsp_valid_i,
    input  data_rd_rsp_t data_rsp_i,
    input  logic         data_next_valid_i,
    input  data_dest_e   data_next_dest_i,
    input  trk_id_t      data_next_id_i,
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
    output logic                            wb_release_valid_o,
    output mem_wb_release_t                 wb_release_o,
    input  mem_line_t       [MEM_LINES-1:0] mem_lines_i,
    input  logic                            wr_resp_valid_i,
    input  line_t                           wr_resp_line_i,
    input  logic                            wr_resp_err_i,

    // relocation slots
    input mem_line_t [RELOC_SLOTS-1:0] slot_lines_i,
    input logic                        slot_kick_i,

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
  logic                                        alloc_valid_q;
  slc_req_t                                    alloc_req_q;
  trk_id_t                                     alloc_index;
  trk_vec_t                                    alloc;
  trk_vec_t                                    start;
  trk_vec_t                                    pending;
  logic                                        alloc_maint_q;
  maint_op_e                                   alloc_maint_op_q;
  logic                                        alloc_evacuate_q;
  logic                                        maint_take;
  trk_vec_t                                    maint_free;
  trk_vec_t                                    maint_err;
  maint_count_t                                maint_done_q;
  maint_count_t                                maint_done_d;
  logic                                        maint_err_q;

  // tracker state
  trk_vec_t                                    busy;
  trk_vec_t                                    waiting;
  slc_req_t        [  TRACKERS-1:0]            req;
  line_t           [  TRACKERS-1:0]            line;
  core_id_t        [  TRACKERS-1:0]            core;
  trk_vec_t                                    wb_lacking;
  trk_vec_t                                    free;
  trk_vec_t                                    sec_valid;
  line_t           [  TRACKERS-1:0]            sec_line;
  trk_vec_t                                    sec_set;
  trk_vec_t                                    sec_drop;
  trk_vec_t                                    loc_drop;
  sec_set_t                                    sec_bypass;
  logic                                        kick_q;
  trk_vec_t                                    lbuf_clear;
  logic            [  TRACKERS-1:0][BEATS-1:0] present;

  // requests of the trackers
  trk_vec_t                                    ar_req;
  trk_vec_t                                    ar_grant;
  trk_vec_t                                    rel_req;
  mem_wb_release_t [  TRACKERS-1:0]            rel;
  trk_vec_t                                    rel_grant;
  trk_vec_t                                    snp_to_wb;
  wb_id_t          [  TRACKERS-1:0]            vic_wb;
  logic            [  TRACKERS-1:0][BEATS-1:0] wr_req;
  trk_wr_t         [  TRACKERS-1:0]            wr;
  trk_vec_t                                    wr_grant;
  logic            [  TRACKERS-1:0]            wr_done_to;
  logic            [  TRACKERS-1:0]            wr_done_beat_to;
  trk_vec_t                                    snp_req;
  trk_snp_t        [  TRACKERS-1:0]            snp;
  trk_vec_t                                    snp_grant;
  trk_rsp_t        [  TRACKERS-1:0]            trk_rsp;
  trk_vec_t                                    sent;

  // acknowledgements of Evict and WriteBack
  trk_vec_t                                    ack_req;
  trk_vec_t                                    ack_grant;
  trk_id_t                                     ack_tracker;
  logic                                        ack_push;
  logic                                        ack_early;
  ack_t                                        ack;
  ack_count_t                                  ack_count;
  logic                                        ack_credit;
  logic                                        ack_evict_credit;
  ack_count_t                                  ack_held;
  ack_count_t                                  ack_evict_held;
  trk_vec_t                                    ack_late_free;

  // results of tracker operations, and a line handed to a slot by one of them
  logic                                        res_valid;
  logic                                        hand_valid;
  mem_line_t       [HELD_LINES-1:0]            held_lines;

  // registered fill beat
  mem_fill_t                                   fill_q;
  logic            [  TRACKERS-1:0][BEATS-1:0] fill_write_q;
  trk_vec_t                                    fill_row;

  // write data routing
  logic                                        wdata_wb;
  logic                                        wdata_snoop;
  trk_vec_t                                    wb_match;
  trk_vec_t                                    core_write;

  // line buffer read ports
  trk_id_t         [LBUF_PORTS-1:0]            lbuf_rd_index;
  logic            [LBUF_PORTS-1:0]            lbuf_rd_beat;
  beat_data_t      [LBUF_PORTS-1:0]            lbuf_rd_data;
  poison_t         [LBUF_PORTS-1:0]            lbuf_rd_poison;

  // output arbiters
  trk_vec_t                                    ar_gnt;
  trk_id_t                                     ar_index;
  logic                                        ar_any;
  logic                                        ar_room;
  logic                                        ar_bypass;
  logic                                        ar_load;
  trk_id_t                                     ar_in_index;
  mem_ar_t                                     ar_in;
  logic            [           1:0]            ar_count;
  trk_vec_t                                    snp_gnt;
  trk_id_t                                     snp_index;
  logic                                        snp_any;
  logic                                        snp_load;
  logic                                        snp_valid_q;
  snp_op_e                                     snp_op_q;
  line_t                                       snp_line_q;
  trk_id_t                                     snp_tracker_q;
  core_vec_t                                   snp_targets_q;
  logic            [     BANKS-1:0]            wr_room;
  trk_vec_t        [WRITE_STAGES-1:0]          wr_stage_req;
  trk_vec_t        [WRITE_STAGES-1:0]          wr_gnt;
  trk_id_t         [WRITE_STAGES-1:0]          wr_index;
  logic            [WRITE_STAGES-1:0]          wr_any;
  logic            [WRITE_STAGES-1:0]          wr_beat;
  trk_wr_out_t     [WRITE_STAGES-1:0]          wr_in;
  logic            [     BANKS-1:0]            wr_push;
  trk_wr_out_t     [     BANKS-1:0]            wr_out;
  logic            [     BANKS-1:0]            wr_done;
  logic            [     BANKS-1:0][1:0]       wr_count;
  trk_vec_t                                    rel_gnt;
  trk_id_t                                     rel_index;
  logic                                        rel_any;
  logic                                        rel_valid_q;
  mem_wb_release_t                             rel_q;
  logic                                        wbdata_valid_q;
  mem_wbdata_t                                 wbdata_q;

  // credits
  logic                                        init_seen_q;
  logic            [  CREDIT_W-1:0]            owed_q;
  logic            [  CREDIT_W-1:0]            owed_d;
  logic            [  CREDIT_W-1:0]            free_count;
  logic            [  CREDIT_W-1:0]            evict_owed_q;
  logic            [  CREDIT_W-1:0]            evict_owed_d;
  logic            [  CREDIT_W-1:0]            evict_free_count;
  logic                                        init_rise;
  logic                                        credit_d;
  logic                                        credit_q;
  logic                                        evict_credit_d;
  logic                                        evict_credit_q;
  trk_vec_t                                    core_free;

  // allocation in the cycle after arrival, into the lowest free tracker of the request's credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q    <= 1'b0;
      alloc_req_q      <= '0;
      alloc_maint_q    <= 1'b0;
      alloc_maint_op_q <= MAINT_NONE;
      alloc_evacuate_q <= 1'b0;
    end else begin
      alloc_valid_q    <= req_valid_i || maint_take;
      alloc_maint_q    <= maint_take;
      alloc_maint_op_q <= maint_i.op;
      alloc_evacuate_q <= maint_i.evacuate;
      if (req_valid_i) begin
        alloc_req_q <= req_i;
      end else if (maint_take) begin
        alloc_req_q      <= '0;
        alloc_req_q.line <= maint_i.line;
      end
    end
  end

  always_comb begin
    alloc_index = '0;
    if (alloc_req_q.evict_credit) begin
      for (int t = TRACKERS - 1; t >= GENERAL_TRACKERS; t--) begin
        if (!busy[t]) begin
          alloc_index = trk_id_t'(t);
        end
      end
    end else begin
      for (int t = GENERAL_TRACKERS - 1; t >= 0; t--) begin
        if (!busy[t]) begin
          alloc_index = trk_id_t'(t);
        end
      end
    end
    alloc = '0;
    alloc[alloc_index] = alloc_valid_q;
  end

  // credits, one of each kind per cycle from a register
  // One general tracker is never offered as a credit, because in an idle slice the ingress holds
  // every credit and no tracker frees. An internal request takes it. A waiting internal request
  // holds both kinds of credit back, so the ingress runs dry and the request finds the
  // allocation stage free.
  assign maint_take = maint_valid_i && !req_valid_i && init_seen_q;
  assign maint_ready_o = maint_take;
  assign core_free = free & ~maint_free & ~ack_late_free;

  always_comb begin
    free_count = '0;
    evict_free_count = '0;
    for (int t = 0; t < GENERAL_TRACKERS; t++) begin
      free_count += CREDIT_W'(core_free[t]);
    end
    for (int t = GENERAL_TRACKERS; t < TRACKERS; t++) begin
      evict_free_count += CREDIT_W'(core_free[t]);
    end
    init_rise = init_done_i && !init_seen_q;
    credit_d = (owed_q != '0 || free_count != '0 || ack_credit || init_rise) && !maint_valid_i;
    owed_d = owed_q + free_count + CREDIT_W'(ack_credit) - CREDIT_W'(credit_d);
    evict_credit_d = (evict_owed_q != '0 || evict_free_count != '0 || ack_evict_credit ||
                      init_rise) && !maint_valid_i;
    evict_owed_d = evict_owed_q + evict_free_count + CREDIT_W'(ack_evict_credit) -
        CREDIT_W'(evict_credit_d);
    if (init_rise) begin
      owed_d = owed_d + CREDIT_W'(GENERAL_TRACKERS - 1);
      evict_owed_d = evict_owed_d + CREDIT_W'(EVICT_TRACKERS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q    <= 1'b0;
      owed_q         <= '0;
      credit_q       <= 1'b0;
      evict_owed_q   <= '0;
      evict_credit_q <= 1'b0;
    end else begin
      init_seen_q    <= init_seen_q || init_done_i;
      owed_q         <= owed_d;
      credit_q       <= credit_d;
      evict_owed_q   <= evict_owed_d;
      evict_credit_q <= evict_credit_d;
    end
  end

  assign credit_o = credit_q;
  assign evict_credit_o = evict_credit_q;

  // Internal requests complete as a registered count, because a walker job can free several
  // trackers in one cycle.
  always_comb begin
    maint_done_d = '0;
    for (int t = 0; t < GENERAL_TRACKERS; t++) begin
      maint_done_d += maint_count_t'(free[t] && maint_free[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_q <= '0;
      maint_err_q  <= 1'b0;
    end else begin
      maint_done_q <= maint_done_d;
      maint_err_q  <= |(free & maint_free & maint_err);
    end
  end

  assign maint_done_o  = maint_done_q != '0;
  assign maint_count_o = maint_done_q;
  assign maint_err_o  = maint_err_q;

  // line compare, wait chains, age order
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      line[t] = req[t].line;
      core[t] = req[t].core;
    end
  end

  assign res_valid  = res_valid_i && res_i.src == SRC_TRACKER;
  assign hand_valid = res_valid && res_i.status == RES_DONE && res_i.rel_valid;
  assign held_lines = {slot_lines_i, mem_lines_i};

  // decoded from the result itself, so that the victim check does not wait for the trackers
  assign sec_bypass.valid = res_valid && (res_i.status == RES_DIR_VICTIM ||
      (res_i.status == RES_DONE && res_i.vic_valid));
  assign sec_bypass.tracker = res_i.tracker;
  assign sec_bypass.line = res_i.status == RES_DIR_VICTIM ? res_i.dvic_line : res_i.vic_line;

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
      .alloc_valid_i   (alloc_valid_q),
      .alloc_index_i   (alloc_index),
      .alloc_line_i    (alloc_req_q.line),
      .alloc_wb_i      (alloc_req_q.op == REQ_WRITEBACK),
      .alloc_core_i    (alloc_req_q.core),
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
        .alloc_req_i(alloc_req_q),
        .alloc_maint_i(alloc_maint_q),
        .alloc_maint_op_i(alloc_maint_op_q),
        .alloc_evacuate_i(alloc_evacuate_q),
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
        .ar_sent_i(ar_bypass),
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
  assign empty_o = busy == '0 && !alloc_valid_q && ack_count == '0;
  assign ack_late_free = ack_early ? '0 : ack_grant;
  assign ack.credit = !ack_early;
  assign ack.evict = ack_tracker >= trk_id_t'(GENERAL_TRACKERS);
  assign ack.core = trk_rsp[ack_tracker].core;
  assign ack.txn = trk_rsp[ack_tracker].txn;
  assign ack.kind = trk_rsp[ack_tracker].kind;

  // fill requests
  // A miss result goes straight into the queue when there is room, one cycle ahead of the
  // arbiter. The queue takes ar_ready_i off the arbiter.
  assign ar_bypass = res_valid && res_i.status == RES_DONE && res_i.fill && ar_room;
  assign ar_load   = ar_room && !ar_bypass;

  sol_rr_arb #(
      .N(TRACKERS)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ar_req),
      .advance_i  (ar_load),
      .gnt_o      (ar_gnt),
      .gnt_idx_o  (ar_index),
      .gnt_valid_o(ar_any)
  );

  assign ar_grant = ar_load ? ar_gnt : '0;
  assign ar_in_index = ar_bypass ? res_i.tracker : ar_index;
  assign ar_in.tracker = ar_in_index;
  assign ar_in.line = line[ar_in_index];

  sol_fifo #(
      .T    (mem_ar_t),
      .DEPTH(2)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_bypass || (ar_load && ar_any)),
      .in_ready_o (ar_room),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_o),
      .count_o    (ar_count)
  );

  // snoop requests
  assign snp_load = !snp_valid_q || snp_req_ready_i;

  sol_rr_arb #(
      .N(TRACKERS)
  ) u_snp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (snp_req),
      .advance_i  (snp_load),
      .gnt_o      (snp_gnt),
      .gnt_idx_o  (snp_index),
      .gnt_valid_o(snp_any)
  );

  assign snp_grant = snp_load ? snp_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q   <= 1'b0;
      snp_op_q      <= SNP_INVALIDATE;
      snp_line_q    <= '0;
      snp_tracker_q <= '0;
      snp_targets_q <= '0;
    end else if (snp_load) begin
      snp_valid_q   <= snp_any;
      snp_op_q      <= snp[snp_index].op;
      snp_line_q    <= snp[snp_index].line;
      snp_tracker_q <= snp_index;
      snp_targets_q <= snp[snp_index].targets;
    end
  end

  assign snp_req_valid_o = snp_valid_q;
  assign snp_req_op_o = snp_op_q;
  assign snp_req_line_o = snp_line_q;
  assign snp_req_tracker_o = snp_tracker_q;
  assign snp_req_targets_o = snp_targets_q;

  // array writes, beat 0 of a line first
  // Stage s takes the trackers whose write goes to an odd (s = 1) or even sub-bank and loads
  // the queue of that sub-bank, one queue per data array write port. A tracker competes only
  // while its queue has room, so a sub-bank held back by reads never stops the other one. The
  // tracker keeps its write pending until the data unit accepts it, so the line stays held
  // until the array has it.
  always_comb begin
    for (int unsigned stage = 0; stage < WRITE_STAGES; stage++) begin
      for (int t = 0; t < TRACKERS; t++) begin
        wr_stage_req[stage][t] = |wr_req[t] && wr[t].set[0] == 1'(stage) &&
            wr_room[wr[t].set[BANK_W-1:0]];
      end
    end
  end

  for (genvar stage = 0; stage < WRITE_STAGES; stage++) begin : gen_write_stage
    localparam int unsigned LBUF_PORT = stage == 0 ? LBUF_PORT_ARRAY : LBUF_PORT_ARRAY_ODD;

    sol_rr_arb #(
        .N(TRACKERS)
    ) u_wr_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (wr_stage_req[stage]),
        .advance_i  (1'b1),
        .gnt_o      (wr_gnt[stage]),
        .gnt_idx_o  (wr_index[stage]),
        .gnt_valid_o(wr_any[stage])
    );

    assign wr_beat[stage] = !wr_req[wr_index[stage]][0];
    assign lbuf_rd_index[LBUF_PORT] = wr_index[stage];
    assign lbuf_rd_beat[LBUF_PORT] = wr_beat[stage];

    assign wr_in[stage].tracker = wr_index[stage];
    assign wr_in[stage].wr.set = wr[wr_index[stage]].set;
    assign wr_in[stage].wr.way = wr[wr_index[stage]].way;
    assign wr_in[stage].wr.beat = wr_beat[stage];
    assign wr_in[stage].wr.data = lbuf_rd_data[LBUF_PORT];
    assign wr_in[stage].wr.poison = lbuf_rd_poison[LBUF_PORT];
  end

  always_comb begin
    wr_grant = '0;
    for (int unsigned stage = 0; stage < WRITE_STAGES; stage++) begin
      wr_grant |= wr_gnt[stage];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_write_queue
    assign wr_push[bank] = wr_any[bank%WRITE_STAGES] &&
        wr_in[bank%WRITE_STAGES].wr.set[BANK_W-1:0] == BANK_W'(bank);

    sol_fifo #(
        .T    (trk_wr_out_t),
        .DEPTH(WRITE_QUEUE)
    ) u_wr_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_push[bank]),
        .in_ready_o (wr_room[bank]),
        .in_data_i  (wr_in[bank%WRITE_STAGES]),
        .out_valid_o(data_wr_valid_o[bank]),
        .out_ready_i(data_wr_ready_i[bank]),
        .out_data_o (wr_out[bank]),
        .count_o    (wr_count[bank])
    );

    assign wr_done[bank]   = data_wr_valid_o[bank] && data_wr_ready_i[bank];
    assign data_wr_o[bank] = wr_out[bank].wr;
  end

  // accepted writes back to their trackers, at most one per tracker
  always_comb begin
    wr_done_to = '0;
    wr_done_beat_to = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (wr_done[bank]) begin
        wr_done_to[wr_out[bank].tracker] = 1'b1;
        wr_done_beat_to[wr_out[bank].tracker] = wr_out[bank].wr.beat;
      end
    end
  end

  // writeback entry releases
  sol_rr_arb #(
      .N(TRACKERS)
  ) u_rel_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rel_req),
      .advance_i  (1'b1),
      .gnt_o      (rel_gnt),
      .gnt_idx_o  (rel_index),
      .gnt_valid_o(rel_any)
  );

  assign rel_grant = rel_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_q       <= '0;
    end else begin
      rel_valid_q <= rel_any;
      rel_q       <= rel[rel_index];
    end
  end

  assign wb_release_valid_o = rel_valid_q;
  assign wb_release_o = rel_q;

  // assertions
`ifndef SYNTHESIS
  // credits handed out and not yet used by a request
  logic [CREDIT_W-1:0] outstanding_q;
  logic [CREDIT_W-1:0] evict_outstanding_q;
  logic [CREDIT_W-1:0] idle_count;
  logic [CREDIT_W-1:0] evict_idle_count;
  logic                reserve_idle;
  logic                alloc_general;
  logic                alloc_evict;
  logic [CREDIT_W-1:0] maint_count;
  logic [CREDIT_W-1:0] borrowed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q       <= '0;
      evict_outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CREDIT_W'(credit_o) -
          CREDIT_W'(req_valid_i && !req_i.evict_credit);
      evict_outstanding_q <= evict_outstanding_q + CREDIT_W'(evict_credit_o) -
          CREDIT_W'(req_valid_i && req_i.evict_credit);
    end
  end

  always_comb begin
    idle_count = '0;
    evict_idle_count = '0;
    for (int t = 0; t < GENERAL_TRACKERS; t++) begin
      idle_count += CREDIT_W'(!busy[t]);
    end
    for (int t = GENERAL_TRACKERS; t < TRACKERS; t++) begin
      evict_idle_count += CREDIT_W'(!busy[t]);
    end
  end

  // A walker job lends the credited trackers, so every internal request beyond the first holds a
  // tracker whose credit the ingress keeps.
  always_comb begin
    maint_count = CREDIT_W'(alloc_maint_q);
    for (int t = 0; t < GENERAL_TRACKERS; t++) begin
      maint_count += CREDIT_W'(maint_free[t]);
    end
    borrowed = maint_count == '0 ? '0 : maint_count - 1'b1;
  end

  assign reserve_idle  = !alloc_maint_q && maint_free == '0;
  assign alloc_general = alloc_valid_q && !alloc_req_q.evict_credit;
  assign alloc_evict   = alloc_valid_q && alloc_req_q.evict_credit;

  `SOL_ASSERT(request_has_credit,
              req_valid_i |-> (req_i.evict_credit ? evict_outstanding_q : outstanding_q) != '0,
              clk_i, rst_ni)
  `SOL_ASSERT(credits_bounded,
              int'(outstanding_q) + int'(owed_q) + int'(credit_q) +
              int'(alloc_general && !alloc_maint_q) + int'(ack_held) <= GENERAL_TRACKERS - 1,
              clk_i, rst_ni)
  `SOL_ASSERT(credits_match_free_trackers,
              init_seen_q |-> int'(idle_count) + int'(borrowed) ==
              int'(outstanding_q) + int'(owed_q) + int'(credit_q) + int'(alloc_general) +
              int'(reserve_idle) + int'(ack_held),
              clk_i, rst_ni)
  `SOL_ASSERT(evict_credits_match_free_trackers,
              init_seen_q |-> int'(evict_idle_count) ==
              int'(evict_outstanding_q) + int'(evict_owed_q) + int'(evict_credit_q) +
              int'(alloc_evict) + int'(ack_evict_held),
              clk_i, rst_ni)
  `SOL_ASSERT(borrow_only_when_lent, borrowed != '0 |-> maint_lend_i, clk_i, rst_ni)
  `SOL_ASSERT(maint_finds_tracker, maint_take |-> int'(idle_count) > int'(alloc_general), clk_i, rst_ni)
`endif

  for (genvar t = GENERAL_TRACKERS; t < TRACKERS; t++) begin : gen_evict_check
    `SOL_ASSERT(evict_tracker_holds_eviction,
                busy[t] |-> req[t].op inside {REQ_EVICT, REQ_WRITEBACK}, clk_i, rst_ni)
  end

  `SOL_ASSERT(policy_built,
              init_done_i |-> cfg_i.incl inside {POLICY_RELOCATING, POLICY_CLASSIC, POLICY_NON_INCLUSIVE},
              clk_i, rst_ni)
  `SOL_ASSERT(no_credit_before_init, !init_seen_q |-> !credit_o, clk_i, rst_ni)
  `SOL_ASSERT(alloc_finds_tracker, alloc_valid_q |-> !busy[alloc_index], clk_i, rst_ni)
  `SOL_ASSERT(evict_credit_for_eviction,
              req_valid_i && req_i.evict_credit |-> req_i.op inside {REQ_EVICT, REQ_WRITEBACK},
              clk_i, rst_ni)
  `SOL_ASSERT(no_credit_before_init_evict, !init_seen_q |-> !evict_credit_o, clk_i, rst_ni)
  `SOL_ASSERT(one_maint_request, maint_take && !maint_lend_i |-> maint_free == '0 && !alloc_maint_q, clk_i,
              rst_ni)
  `SOL_ASSERT(maint_held, maint_valid_i && !maint_ready_o |=> maint_valid_i && $stable(maint_i),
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
  `SOL_ASSERT(ar_queue_valid, ar_valid_o == (ar_count != '0), clk_i, rst_ni)
  `SOL_ASSERT(write_done_to_busy, (wr_done_to & ~busy) == '0, clk_i, rst_ni)
  `SOL_ASSERT(ar_bypass_to_miss, ar_bypass |-> busy[res_i.tracker], clk_i, rst_ni)
  `SOL_ASSERT(secondary_bypass_exact, sec_bypass.valid == |sec_set, clk_i, rst_ni)
  `SOL_ASSERT(one_line_buffer_writer, $onehot0(core_write), clk_i, rst_ni)
  `SOL_ASSERT(ar_held, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o), clk_i, rst_ni)
  `SOL_ASSERT(snoop_held, snp_req_valid_o && !snp_req_ready_i |=> snp_req_valid_o && $stable
                          (snp_req_line_o) && $stable(snp_req_tracker_o), clk_i, rst_ni)
  `SOL_ASSERT(snoop_has_targets, snp_req_valid_o |-> |snp_req_targets_o, clk_i, rst_ni)
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_write_check
    `SOL_ASSERT(write_queue_valid, data_wr_valid_o[bank] == (wr_count[bank] != '0), clk_i, rst_ni)
    `SOL_ASSERT(write_to_own_bank,
                data_wr_valid_o[bank] |-> data_wr_o[bank].set[BANK_W-1:0] == BANK_W'(bank), clk_i,
                rst_ni)
    `SOL_ASSERT(write_held, data_wr_valid_o[bank] && !data_wr_ready_i[bank] |=> data_wr_valid_o
                [bank] && $stable(data_wr_o[bank]), clk_i, rst_ni)
    for (genvar other = bank + 1; other < BANKS; other++) begin : gen_pair
      `SOL_ASSERT(one_done_per_tracker,
                  !(wr_done[bank] && wr_done[other] && wr_out[bank].tracker == wr_out[other].tracker),
                  clk_i, rst_ni)
    end
  end
  `SOL_ASSERT(write_stages_apart, (wr_gnt[0] & wr_gnt[1]) == '0, clk_i, rst_ni)
  `SOL_COVER(two_write_stages, wr_any == '1, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(req_valid_known, req_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(wdata_valid_known, wdata_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(res_valid_known, res_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(fill_valid_known, fill_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(deliver_known, deliver_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(op_grant_known, op_grant_i, clk_i, rst_ni)

endmodule

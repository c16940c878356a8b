`include "sol_assert.svh"

module sol_tagpipe
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // configuration and status
    input  cfg_t cfg_i,
    input  logic quiesce_i,
    output logic idle_o,
    output logic init_done_o,
    output logic marked_o,
    input  logic job_cache_i,
    input  logic marks_clear_i,

    // tracker operations
    input  logic     [TRACKERS-1:0] op_valid_i,
    input  tp_op_t   [TRACKERS-1:0] op_i,
    output logic     [TRACKERS-1:0] op_grant_o,
    input  loc_rec_t [TRACKERS-1:0] loc_i,
    output logic                    res_valid_o,
    output tp_res_t                 res_o,

    // relocation slots
    input  logic        [RELOC_SLOTS-1:0] move_valid_i,
    input  tp_op_t      [RELOC_SLOTS-1:0] move_i,
    output logic        [RELOC_SLOTS-1:0] move_grant_o,
    input  loc_rec_t    [RELOC_SLOTS-1:0] slot_loc_i,
    input  reloc_skip_t [RELOC_SLOTS-1:0] slot_skip_i,
    input  logic                          slot_hold_i,
    input  logic        [   TRACKERS-1:0] owed_i,
    input  way_rec_t    [   TRACKERS-1:0] reserve_i,
    output logic                          turn_kick_o,
    input  logic        [RELOC_SLOTS-1:0] slot_free_i,
    output logic                          take_valid_o,
    output reloc_take_t                   take_o,
    output logic                          bit_valid_o,
    output set_t                          bit_set_o,
    output logic                          bit_value_o,

    // maintenance walker, its result on res_o
    input  logic   walk_valid_i,
    input  tp_op_t walk_i,
    input  logic   walk_urgent_i,
    output logic   walk_grant_o,
    output logic   walk_res_valid_o,
    output logic [1:0] walk_spend_o,

    // victim line compare
    output logic        cam_valid_o,
    output line_t [1:0] cam_line_o,
    output logic  [1:0] cam_line_valid_o,
    input  logic        cam_hit_i,

    // data array and writeback buffer
    output logic                      data_rd_valid_o,
    output data_rd_t                  data_rd_o,
    input  logic          [BANKS-1:0] data_wr_wait_i,
    input  data_room_t                data_rd_free_i,
    input  logic          [   WB_W:0] wb_free_i,
    output logic                      wb_alloc_valid_o,
    output mem_wb_alloc_t             wb_alloc_o,
    input  wb_id_t                    wb_alloc_id_i,

    // events and errors
    output slc_event_t event_o,
    output err_rec_t   err_o
);

  typedef struct packed {
    tp_op_t    op;
    tag_look_t tag;
    dir_look_t dir;
  } look_stage_t;

  typedef struct packed {
    tp_op_t    op;
    decision_t decision;
    logic      slot_wait;
  } check_stage_t;

  // initialization walks every row of every bank at once
  logic          init_busy_q;
  tag_row_addr_t init_row_q;
  logic          init_last;

  assign init_last = init_row_q == tag_row_addr_t'(TAG_ROWS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= !init_last;
      init_row_q  <= init_row_q + 1'b1;
    end
  end

  assign init_done_o = !init_busy_q;

  // issue
  logic   grant_valid;
  tp_op_t grant_op;
  logic   grant_spend;

  sol_tagpipe_issue u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (init_done_o && !quiesce_i),
      .incl_i        (cfg_i.incl),
      .move_valid_i  (move_valid_i),
      .move_i        (move_i),
      .move_grant_o  (move_grant_o),
      .op_valid_i    (op_valid_i),
      .op_i          (op_i),
      .data_wr_wait_i(data_wr_wait_i),
      .data_rd_free_i(data_rd_free_i),
      .wb_free_i     (wb_free_i),
      .walk_valid_i  (walk_valid_i),
      .walk_i        (walk_i),
      .walk_urgent_i (walk_urgent_i),
      .grant_o       (op_grant_o),
      .walk_grant_o  (walk_grant_o),
      .grant_valid_o (grant_valid),
      .grant_op_o    (grant_op),
      .grant_spend_o (grant_spend)
  );

  // stage registers, named by the cycle in which they hold the operation
  logic         read_valid_q;
  logic         out_valid_q;
  logic         cmp_valid_q;
  logic         dec_valid_q;
  logic         chk_valid_q;
  tp_op_t       read_op_q;
  tp_op_t       out_op_q;
  tp_op_t       cmp_op_q;
  look_stage_t  dec_q;
  check_stage_t chk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
      cmp_valid_q  <= 1'b0;
      dec_valid_q  <= 1'b0;
      chk_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= grant_valid;
      out_valid_q  <= read_valid_q;
      cmp_valid_q  <= out_valid_q;
      dec_valid_q  <= cmp_valid_q;
      chk_valid_q  <= dec_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_op_q <= grant_op;
    out_op_q  <= read_op_q;
    cmp_op_q  <= out_op_q;
  end

  set_t     read_set;
  set_t     cmp_set;
  dir_set_t cmp_dir_set;

  assign read_set    = line_set(row_line(read_op_q));
  assign cmp_set     = line_set(row_line(cmp_op_q));
  assign cmp_dir_set = line_dir_set(row_line(cmp_op_q));

  // Locked ways, built from the records over the read and output cycles. A slot loads its
  // record a cycle after the result that hands it a line or a way, so the result itself
  // stands in as a record for that cycle.
  localparam int unsigned RECORDS = TRACKERS + RELOC_SLOTS + 1;

  way_vec_t     record_llc_lock;
  dir_way_vec_t record_dir_lock;
  loc_rec_t     result_loc;
  loc_rec_t [RECORDS-1:0] records;

  assign records = {result_loc, slot_loc_i, loc_i};

  // The write register of a tracker's take stands in for its reservation in the result cycle,
  // so a tracker may load the reservation a cycle after the result.
  localparam int unsigned RESERVES = TRACKERS + 1;

  claim_t wr_q;
  claim_t hist_q;
  way_rec_t write_reserve;
  way_rec_t [RESERVES-1:0] reserve_records;

  assign write_reserve.valid = wr_q.valid && wr_q.reserve;
  assign write_reserve.set   = wr_q.set;
  assign write_reserve.way   = wr_q.way;
  assign reserve_records = {write_reserve, reserve_i};

  sol_tagpipe_lock #(
      .RECORDS (RECORDS),
      .RESERVES(RESERVES),
      .SKIPS   (RELOC_SLOTS)
  ) u_lock (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .loc_i      (records),
      .reserve_i  (reserve_records),
      .skip_i     (slot_skip_i),
      .set_i      (read_set),
      .op_i       (read_op_q.op),
      .src_i      (read_op_q.src),
      .place_i    (read_op_q.place),
      .slot_hold_i(slot_hold_i),
      .llc_lock_o (record_llc_lock),
      .dir_lock_o (record_dir_lock)
  );

  // write register and its one-cycle-old copy
  tag_row_t wr_row_q;
  tag_row_t hist_row_q;
  tag_dec_row_t wr_dec_q;
  tag_dec_row_t hist_dec_q;

  // tag banks
  tag_row_t init_tag_row;
  tag_entry_t invalid_entry;
  logic [TAG_CODE_W-1:0] invalid_code;

  assign invalid_entry = '0;

  sol_tag_ecc_enc u_init_enc (
      .entry_i     (invalid_entry),
      .quarantine_i(1'b0),
      .code_o      (invalid_code)
  );

  always_comb begin
    init_tag_row = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      init_tag_row[w*TAG_CODE_W+:TAG_CODE_W] = invalid_code;
    end
  end

  tag_row_t [BANKS-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    logic          write;
    logic          read;
    tag_row_addr_t addr;

    assign write = wr_q.valid && set_bank(wr_q.set) == bank_t'(b);
    assign read = read_valid_q && set_bank(read_set) == bank_t'(b);
    assign addr  = init_busy_q ? init_row_q : write ? wr_q.set[LLC_SET_BITS-1:BANK_W] : read_set[LLC_SET_BITS-1:BANK_W];

    sol_ram_1p #(
        .WIDTH  (TAG_ROW_W),
        .DEPTH  (TAG_ROWS),
        .OUT_REG(1'b0)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (init_busy_q || write || read),
        .we_i   (init_busy_q || write),
        .addr_i (addr),
        .wdata_i(init_busy_q ? init_tag_row : wr_row_q),
        .rdata_o(bank_rdata[b])
    );

    `SOL_ASSERT(no_read_while_written, !(read && (write || init_busy_q)), clk_i, rst_ni)
  end

  // The bank read is selected with a one-hot register and decoded in the output stage, so the
  // lookup starts from registered entries.
  logic         [BANKS-1:0] bank_select_q;
  tag_row_t                 ram_row;
  tag_dec_row_t             ram_dec;
  tag_dec_row_t             ram_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_select_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        bank_select_q[b] <= read_valid_q && set_bank(read_set) == bank_t'(b);
      end
    end
  end

  always_comb begin
    ram_row = '0;
    for (int b = 0; b < BANKS; b++) begin
      ram_row |= bank_select_q[b] ? bank_rdata[b] : '0;
    end
  end

  sol_tag_row_dec u_row_dec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_valid_q),
      .row_i  (ram_row),
      .row_o  (ram_dec)
  );

  always_ff @(posedge clk_i) begin
    ram_dec_q <= ram_dec;
  end

  // Matches against the write register and its copy, compared a cycle early against the
  // operations that will be there during the lookup
  logic fwd_wr_q;
  logic fwd_hist_q;
  logic fwd_dir_wr_q;
  logic fwd_dir_hist_q;
  logic fwd_reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_wr_q       <= 1'b0;
      fwd_hist_q     <= 1'b0;
      fwd_dir_wr_q   <= 1'b0;
      fwd_dir_hist_q <= 1'b0;
      fwd_reserved_q <= 1'b0;
    end else begin
      fwd_reserved_q <= out_op_q.op == TP_MOVE_PLACE && out_op_q.src == SRC_SLOT &&
                        out_op_q.place inside {PLACE_MASK, PLACE_ANY} && !slot_hold_i;
      fwd_wr_q <= line_set(row_line(chk_q.op)) == line_set(row_line(out_op_q));
      fwd_hist_q <= wr_q.valid && wr_q.set == line_set(row_line(out_op_q));
      fwd_dir_wr_q <= line_dir_set(row_line(chk_q.op)) == line_dir_set(row_line(out_op_q));
      fwd_dir_hist_q <= wr_q.valid && line_dir_set(
          line_t'(wr_q.set)
      ) == line_dir_set(
          row_line(out_op_q)
      );
    end
  end

  // lookup, with the rows written after this one was read forwarded in
  tag_dec_row_t look_row;
  way_vec_t     claim_llc_lock;
  dir_way_vec_t claim_dir_lock;
  way_vec_t     alloc_mask;
  tag_look_t    tag_look;
  dir_look_t    dir_look;

  always_comb begin
    if (wr_q.valid && fwd_wr_q) begin
      look_row = wr_dec_q;
    end else if (fwd_hist_q) begin
      look_row = hist_dec_q;
    end else begin
      look_row = ram_dec_q;
    end
  end

  // Ways claimed by the two older operations on this row whose records may not be
  // visible yet. These are exactly the operations that forwarding covers.
  always_comb begin
    claim_llc_lock = '0;
    claim_dir_lock = '0;
    if (wr_q.valid && wr_q.llc_valid && fwd_wr_q) begin
      claim_llc_lock[wr_q.way] = 1'b1;
    end
    if (hist_q.llc_valid && fwd_hist_q) begin
      claim_llc_lock[hist_q.way] = 1'b1;
    end
    if (wr_q.valid && wr_q.dir_valid && fwd_dir_wr_q) begin
      claim_dir_lock[wr_q.dir_way] = 1'b1;
    end
    if (hist_q.dir_valid && fwd_dir_hist_q) begin
      claim_dir_lock[hist_q.dir_way] = 1'b1;
    end
    if (wr_q.valid && wr_q.hold_dir_valid && fwd_dir_wr_q) begin
      claim_dir_lock[wr_q.hold_dir_way] = 1'b1;
    end
    if (hist_q.hold_dir_valid && fwd_dir_hist_q) begin
      claim_dir_lock[hist_q.hold_dir_way] = 1'b1;
    end

    // the way a tracker's take freed, reserved from relocation placements as in the lock merge
    if (wr_q.valid && wr_q.reserve && fwd_wr_q && fwd_reserved_q) begin
      claim_llc_lock[wr_q.way] = 1'b1;
    end
    if (hist_q.reserve && fwd_hist_q && fwd_reserved_q) begin
      claim_llc_lock[hist_q.way] = 1'b1;
    end
  end

  // A placement past its search limit may take any way of the set, the last usable way of a
  // partition included. So may a WriteBack of an LLC-absent line, which has no holders
  // afterwards and must not wait on a retired mask.
  always_comb begin
    if (cmp_op_q.op == TP_MOVE_PLACE && cmp_op_q.place == PLACE_ANY ||
        cmp_op_q.op == TP_WRITEBACK) begin
      alloc_mask = ~cfg_i.retired;
    end else begin
      alloc_mask = cfg_i.part_mask[cmp_op_q.part] & ~cfg_i.retired;
    end
  end

  sol_tagpipe_lookup u_lookup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (cmp_valid_q),
      .row_i       (look_row),
      .line_i      (row_line(cmp_op_q)),
      .lock_i      (record_llc_lock | claim_llc_lock),
      .alloc_mask_i(alloc_mask),
      .nonheld_first_i(cmp_op_q.op == TP_WRITEBACK || cmp_op_q.op == TP_READ && cfg_i.incl != POLICY_CLASSIC),
      .nonheld_only_i(cmp_op_q.op == TP_MOVE_PLACE),
      .guard_i     (cmp_op_q.op == TP_MOVE_PLACE && cmp_op_q.place == PLACE_MASK),
      .part_mask_i (cfg_i.part_mask),
      .retired_i   (cfg_i.retired),
      .repl_i      (cfg_i.repl),
      .look_o      (tag_look)
  );

  // directory
  logic commit;

  // The marks are kept in the non-inclusive policy, where a held line may have lost its absent
  // entry and has no tag that a scan could find. A slot that dropped a line whose entry was lost
  // on the move leaves the same kind of line, so after that the slice keeps them until reset.
  logic cache_walk;
  logic lost_set;
  logic lost_entry_quarantined;
  logic lost_q;

  assign lost_set = commit && (chk_q.op.op == TP_MOVE_POINTER && chk_q.decision.res.stale ||
                               chk_q.decision.move_lost);
  assign lost_entry_quarantined = chk_q.decision.dir_quarantine[chk_q.op.dir_way];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if (lost_set) begin
      lost_q <= 1'b1;
    end
  end

  assign cache_walk = job_cache_i && cfg_i.incl != POLICY_NON_INCLUSIVE && !lost_q;

  sol_dir u_dir (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_valid_i      (init_busy_q && 32'(init_row_q) < DIR_ROWS),
      .init_row_i        (dir_row_addr_t'(init_row_q)),
      .read_valid_i      (read_valid_q),
      .read_dir_set_i    (line_dir_set(row_line(read_op_q))),
      .next_line_i       (row_line(out_op_q)),
      .look_valid_i      (cmp_valid_q),
      .look_line_i       (row_line(cmp_op_q)),
      .lock_i            (record_dir_lock | claim_dir_lock),
      .look_o            (dir_look),
      .write_valid_i     (commit),
      .write_dir_set_i   (line_dir_set(row_line(chk_q.op))),
      .write_entries_i   (chk_q.decision.dir_entries),
      .write_quarantine_i(chk_q.decision.dir_quarantine),
      .write_plru_i      (chk_q.decision.plru),
      .write_mark_i      (chk_q.decision.mark_set),
      .job_cache_i       (cache_walk),
      .marks_clear_i     (marks_clear_i && cache_walk),
      .marked_o          (marked_o)
  );

  always_ff @(posedge clk_i) begin
    dec_q.op  <= cmp_op_q;
    dec_q.tag <= tag_look;
    dec_q.dir <= dir_look;
  end

  // Relocation slots as the decision sees them. A slot handed a line is claimed from the
  // decision until its own free bit falls, two cycles later, and a cancel gives it back.
  logic [RELOC_SLOTS-1:0] slot_claim_chk_q;
  logic [RELOC_SLOTS-1:0] slot_claim_res_q;
  logic [RELOC_SLOTS-1:0] slot_view;

  assign slot_view = slot_free_i & ~slot_claim_chk_q & ~slot_claim_res_q;

  // Turn of the relocating slot. A tracker asks for it while it owes a relocation or while its
  // last result replayed for want of the slot. The holder is the first asking tracker at or
  // after the pointer, and the pointer rests on the holder until it stops asking.
  trk_vec_t wait_q;
  trk_vec_t turn_request;
  trk_vec_t turn_from_q;
  trk_vec_t turn_after;
  trk_vec_t turn_after_above;
  trk_vec_t turn_request_above;
  trk_vec_t turn_from_d;
  trk_vec_t turn_next;
  trk_id_t  turn_next_id;
  logic     turn_valid_q;
  trk_id_t  turn_q;
  logic     turn_kick_q;
  logic     res_wait_q;

  // The prefix OR of the search gives both the holder's bit and the next pointer mask.
  assign turn_request       = owed_i | wait_q;
  assign turn_after         = turn_request & turn_from_q;
  assign turn_after_above   = tracker_and_above(turn_after);
  assign turn_request_above = tracker_and_above(turn_request);
  assign turn_from_d = turn_after_above[TRACKERS-1] ? turn_after_above : turn_request_above;
  assign turn_next   = turn_from_d & ~(turn_from_d << 1);

  always_comb begin
    turn_next_id = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      turn_next_id |= turn_next[t] ? trk_id_t'(t) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q <= 1'b0;
      turn_q       <= '0;
      turn_from_q  <= '1;
      turn_kick_q  <= 1'b0;
    end else begin
      turn_valid_q <= |turn_request;
      turn_kick_q  <= |turn_request && (!turn_valid_q || turn_next_id != turn_q);
      if (|turn_request) begin
        turn_q      <= turn_next_id;
        turn_from_q <= turn_from_d;
      end else if (turn_valid_q) begin
        turn_from_q <= turn_from_q << 1;
      end
    end
  end

  assign turn_kick_o = turn_kick_q;

  // wait flags, from each tracker result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (res_valid_o && res_o.src == SRC_TRACKER) begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (res_o.tracker == trk_id_t'(t)) begin
          wait_q[t] <= res_wait_q && res_o.status == RES_REPLAY;
        end
      end
    end
  end

  // decision
  decision_t decision;
  logic      slot_wait;

  sol_tagpipe_decide u_decide (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (dec_valid_q),
      .op_i      (dec_q.op),
      .tag_i     (dec_q.tag),
      .dir_i     (dec_q.dir),
      .repl_i    (cfg_i.repl),
      .incl_i    (cfg_i.incl),
      .retired_i (cfg_i.retired),
      .cache_walk_i(cache_walk),
      .slot_free_i(slot_view),
      .turn_valid_i(turn_valid_q),
      .turn_tracker_i(turn_q),
      .decision_o(decision),
      .slot_wait_o(slot_wait)
  );

  always_ff @(posedge clk_i) begin
    chk_q.op        <= dec_q.op;
    chk_q.decision  <= decision;
    chk_q.slot_wait <= slot_wait;
  end

  // Slots that a walk may cause: walker and internal-request operations, moves, and writeback
  // entries of internal requests. The walker charges them while a walk runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_spend_o <= '0;
    end else begin
      walk_spend_o <= 2'(grant_valid && grant_spend) + 2'(wb_alloc_valid_o && chk_q.op.op == TP_MAINT);
    end
  end

  // victim line compare, cancel on a match
  logic cancel;
  logic victim_read;

  assign cam_valid_o = chk_valid_q && (chk_q.decision.cam_llc || chk_q.decision.cam_dir);
  assign cam_line_o[0] = chk_q.decision.victim_line;
  assign cam_line_o[1] = chk_q.decision.res.dvic_line;
  assign cam_line_valid_o[0] = chk_q.decision.cam_llc;
  assign cam_line_valid_o[1] = chk_q.decision.cam_dir;

  // a hit through a pointer also gives way to a write waiting on the pointer's sub-bank
  logic write_first;

  assign write_first = chk_q.decision.ptr_read &&
                       data_wr_wait_i[chk_q.decision.res.data_set[BANK_W-1:0]];
  assign cancel = (cam_valid_o && cam_hit_i) || (chk_valid_q && write_first);
  assign commit = chk_valid_q && !cancel;
  assign victim_read = chk_q.decision.victim_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_claim_chk_q <= '0;
      slot_claim_res_q <= '0;
    end else begin
      slot_claim_chk_q <= '0;
      if (dec_valid_q && decision.take_valid) begin
        slot_claim_chk_q[decision.take.slot] <= 1'b1;
      end
      slot_claim_res_q <= commit ? slot_claim_chk_q : '0;
    end
  end

  // Data read and writeback entry. A victim read into an entry comes from the row's own set,
  // a hit or a take from the set in the result, which differs for a relocated line.
  assign data_rd_valid_o = commit && (chk_q.decision.res.data_read || victim_read ||
                                      chk_q.decision.reloc_read);
  assign data_rd_o.set = victim_read && chk_q.op.op != TP_MAINT ? line_set(row_line(chk_q.op)) :
      chk_q.decision.res.data_set;
  assign data_rd_o.way = chk_q.decision.res.way;
  always_comb begin
    if (victim_read) begin
      data_rd_o.dest    = DEST_WB;
      data_rd_o.dest_id = trk_id_t'(wb_alloc_id_i);
    end else if (chk_q.decision.reloc_read) begin
      data_rd_o.dest    = DEST_RELOC;
      data_rd_o.dest_id = trk_id_t'(chk_q.decision.take.slot);
    end else begin
      data_rd_o.dest    = DEST_TRACKER;
      data_rd_o.dest_id = chk_q.op.tracker;
    end
  end

  assign wb_alloc_valid_o = commit && (victim_read || chk_q.decision.wb_only);
  assign wb_alloc_o.line = chk_q.decision.victim_line;
  assign wb_alloc_o.auto_release = chk_q.decision.victim_release;

  // result
  tp_res_t res_d;

  always_comb begin
    res_d = chk_q.decision.res;
    if (chk_q.decision.res.vic_valid || chk_q.decision.wb_only) begin
      res_d.vic_wb = wb_alloc_id_i;
    end
    // A cancelled placement names the way it chose, without way_valid, so that a holding slot
    // can skip that way.
    if (cancel) begin
      res_d         = '0;
      res_d.src     = chk_q.op.src;
      res_d.tracker = chk_q.op.tracker;
      res_d.status  = RES_REPLAY;
      res_d.cancel  = 1'b1;
      if (chk_q.op.op == TP_MOVE_PLACE) begin
        res_d.way = chk_q.decision.res.way;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o      <= 1'b0;
      walk_res_valid_o <= 1'b0;
      res_wait_q       <= 1'b0;
    end else begin
      res_valid_o      <= chk_valid_q && chk_q.op.op != TP_WALK;
      walk_res_valid_o <= chk_valid_q && chk_q.op.op == TP_WALK;
      res_wait_q       <= chk_valid_q && chk_q.slot_wait;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_valid_q) begin
      res_o <= res_d;
    end
  end

  // hand-over to a slot, in the result cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_o <= 1'b0;
      take_o       <= '0;
    end else begin
      take_valid_o <= commit && chk_q.decision.take_valid;
      take_o       <= chk_q.decision.take;
    end
  end

  always_comb begin
    result_loc           = '0;
    result_loc.llc_valid = res_valid_o && res_o.src == SRC_SLOT && res_o.way_valid;
    result_loc.set       = res_o.data_set;
    result_loc.way       = res_o.way;
    result_loc.dir_valid = take_valid_o && take_o.kind == MOVE_RELOCATE;
    result_loc.dir_set   = line_dir_set(take_o.line);
    result_loc.dir_way   = take_o.dir_way;
  end

  // row write, and the set's relocation bit from the same row
  tag_row_t write_row;
  way_vec_t target_ways;

  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      target_ways[w] = !cfg_i.retired[w] && !chk_q.decision.tag_quarantine[w] &&
                       (!chk_q.decision.tag_entries[w].valid ||
                        (!chk_q.decision.tag_entries[w].priv &&
                         !chk_q.decision.tag_entries[w].relocated));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_valid_o <= 1'b0;
      bit_set_o   <= '0;
      bit_value_o <= 1'b0;
    end else begin
      bit_valid_o <= commit;
      bit_set_o   <= line_set(row_line(chk_q.op));
      bit_value_o <= |target_ways;
    end
  end

  for (genvar w = 0; w < LLC_WAYS; w++) begin : gen_encode
    sol_tag_ecc_enc u_enc (
        .entry_i     (chk_q.decision.tag_entries[w]),
        .quarantine_i(chk_q.decision.tag_quarantine[w]),
        .code_o      (write_row[w*TAG_CODE_W+:TAG_CODE_W])
    );
  end

  assign write_row[LLC_WAYS*TAG_CODE_W+:TAG_REPL_W] = chk_q.decision.repl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q   <= '0;
      hist_q <= '0;
    end else begin
      wr_q.valid     <= commit;
      wr_q.set       <= line_set(row_line(chk_q.op));
      wr_q.llc_valid <= chk_q.decision.res.way_valid &&
                        chk_q.decision.res.data_set == line_set(row_line(chk_q.op));
      wr_q.way       <= chk_q.decision.res.way;
      wr_q.dir_valid <= chk_q.decision.res.dir_valid;
      wr_q.dir_way   <= chk_q.decision.res.dir_way;
      wr_q.hold_dir_valid <= chk_q.decision.hold_dir_valid;
      wr_q.hold_dir_way   <= chk_q.decision.hold_dir_way;
      wr_q.reserve   <= chk_q.op.op == TP_MOVE_TAKE && chk_q.op.src == SRC_TRACKER &&
                        chk_q.decision.res.status == RES_DONE;
      hist_q         <= wr_q;
    end
  end

  // The written row is also kept decoded for forwarding. It was encoded from these entries, so
  // it holds no error.
  always_ff @(posedge clk_i) begin
    if (commit) begin
      wr_row_q            <= write_row;
      wr_dec_q.entries    <= chk_q.decision.tag_entries;
      wr_dec_q.quarantine <= chk_q.decision.tag_quarantine;
      wr_dec_q.repl       <= chk_q.decision.repl;
      wr_dec_q.err        <= '0;
    end
    hist_row_q <= wr_row_q;
    hist_dec_q <= wr_dec_q;
  end

  // events and errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
      err_o   <= '0;
    end else begin
      event_o.hit         <= commit && chk_q.decision.count_hit;
      event_o.miss        <= commit && chk_q.decision.count_miss;
      event_o.relocation  <= commit && chk_q.decision.count_relocation;
      event_o.incl_victim <= commit && chk_q.decision.count_incl_victim;
      event_o.dir_victim  <= commit && chk_q.decision.count_dir_victim;
      err_o               <= commit ? chk_q.decision.err : '0;
    end
  end

  assign idle_o = init_done_o &&
                  !(read_valid_q || out_valid_q || cmp_valid_q || dec_valid_q || chk_valid_q ||
                    res_valid_o || walk_res_valid_o);

  // configuration fields that belong to other units
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.slices, cfg_i.reloc_limit, cfg_i.snoop_timeout};

  // checks
  `SOL_ASSERT(policy_known,
              init_done_o |-> cfg_i.incl inside {POLICY_RELOCATING, POLICY_CLASSIC, POLICY_NON_INCLUSIVE},
              clk_i, rst_ni)
  `SOL_ASSERT(take_into_free_slot, take_valid_o |-> slot_free_i[take_o.slot], clk_i, rst_ni)
  `SOL_ASSERT(one_claim_per_slot, $onehot0(slot_claim_chk_q) && (slot_claim_chk_q & slot_claim_res_q) == '0,
              clk_i, rst_ni)
  `SOL_ASSERT(init_done_stays, init_done_o |=> init_done_o, clk_i, rst_ni)
  `SOL_ASSERT(lost_only_from_quarantined_pointer,
              lost_set && chk_q.op.op == TP_MOVE_POINTER |-> lost_entry_quarantined, clk_i, rst_ni)
  `SOL_ASSERT(no_issue_during_init, !init_done_o |-> !grant_valid, clk_i, rst_ni)
  `SOL_ASSERT(forward_sources_exclusive,
              cmp_valid_q |-> !(wr_q.valid && hist_q.valid && line_dir_set(line_t'(wr_q.set)
              ) == cmp_dir_set && line_dir_set(line_t'(hist_q.set)) == cmp_dir_set), clk_i, rst_ni)
  `SOL_ASSERT(
      forward_match_early,
      cmp_valid_q |-> fwd_wr_q == (wr_q.set == cmp_set) && fwd_hist_q == (hist_q.valid && hist_q.set == cmp_set) && fwd_dir_wr_q == (line_dir_set(
      line_t'(wr_q.set)) == cmp_dir_set) && fwd_dir_hist_q == (hist_q.valid && line_dir_set(
      line_t'(hist_q.set)) == cmp_dir_set), clk_i, rst_ni)
  `SOL_ASSERT(cam_hit_known, cam_valid_o |-> !$isunknown(cam_hit_i), clk_i, rst_ni)
  `SOL_ASSERT(wb_entry_free, wb_alloc_valid_o |-> wb_free_i != '0, clk_i, rst_ni)
  `SOL_ASSERT(victim_in_alloc_mask,
              commit && chk_q.decision.res.fill |->
                  $past(alloc_mask, 2) [chk_q.decision.res.way], clk_i, rst_ni)
  `SOL_ASSERT(err_only_array_kinds,
              err_o.valid |-> err_o.kind inside {ERR_TAG_CE, ERR_TAG_UE, ERR_DIR_CE, ERR_DIR_UE},
              clk_i, rst_ni)
  `SOL_ASSERT_INIT(tag_rows_cover_dir_rows, TAG_ROWS >= DIR_ROWS)
  `SOL_ASSERT(turn_holder_in_range, turn_valid_q |-> 32'(turn_q) < TRACKERS, clk_i, rst_ni)
  `SOL_ASSERT(turn_holder_kept,
              turn_valid_q && turn_request[turn_q] |=> turn_valid_q && turn_q == $past(turn_q),
              clk_i, rst_ni)
  `SOL_ASSERT(turn_holder_leaves,
              turn_valid_q && !turn_request[turn_q] |=> !turn_valid_q || turn_q != $past(turn_q),
              clk_i, rst_ni)
  `SOL_ASSERT(turn_kick_on_change,
              turn_kick_o == (turn_valid_q && (!$past(turn_valid_q) || turn_q != $past(turn_q))),
              clk_i, rst_ni)
  `SOL_ASSERT(cancel_without_way,
              res_valid_o && res_o.cancel |-> res_o.status == RES_REPLAY && !res_o.way_valid, clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // the turn holder asked for the turn when it was chosen
  trk_vec_t turn_request_q;

  always_ff @(posedge clk_i) begin
    turn_request_q <= turn_request;
  end

  `SOL_ASSERT(turn_holder_flagged, turn_valid_q |-> turn_request_q[turn_q], clk_i, rst_ni)

  // the decoded copy of the write register must be the decode of its encoded row
  tag_dec_row_t wr_check;

  sol_tag_row_dec u_wr_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr_q.valid),
      .row_i  (wr_row_q),
      .row_o  (wr_check)
  );

  `SOL_ASSERT(forwarded_copy_decodes,
              wr_q.valid |-> wr_check.entries == wr_dec_q.entries &&
                  wr_check.quarantine == wr_dec_q.quarantine && wr_check.repl == wr_dec_q.repl &&
                  !wr_check.err.valid,
              clk_i, rst_ni)

  // a forwarded row must be exactly what the bank now holds
  for (genvar b = 0; b < BANKS; b++) begin : gen_forward_check
    `SOL_ASSERT(forwarded_row_in_ram,
                hist_q.valid && set_bank(
                    hist_q.set
                ) == bank_t'(b) |-> gen_bank[b].u_tag_ram.backdoor_read(
                    32'(hist_q.set[LLC_SET_BITS-1:BANK_W])
                ) == hist_row_q,
                clk_i, rst_ni)
  end
`endif

endmodule

`include "sol_assert.svh"

module sol_tracker_out
  import sol_pkg::*;
  import sol_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input trk_rsp_t [TRACKERS-1:0]            trk_i,
    input logic     [TRACKERS-1:0][BEATS-1:0] present_i,

    // line buffer reads, beat 1 of the sent response and beat 0 into a stage
    output trk_id_t    lbuf_index_o,
    output logic       lbuf_beat_o,
    input  beat_data_t lbuf_data_i,
    input  poison_t    lbuf_poison_i,
    output trk_id_t    stage_index_o,
    input  beat_data_t stage_data_i,
    input  poison_t    stage_poison_i,

    // data array reads for the trackers and their announcement
    input logic       array_next_i,
    input trk_id_t    array_next_index_i,
    input logic       array_valid_i,
    input trk_id_t    array_index_i,
    input logic       array_beat_i,
    input beat_data_t array_data_i,
    input poison_t    array_poison_i,

    // data responses
    output core_vec_t  rdata_offer_o,
    input  slc_grant_t rdata_grant_i,
    output logic       rdata_valid_o,
    output slc_rdata_t rdata_o,

    // dataless responses
    output core_vec_t  rsp_offer_o,
    input  slc_grant_t rsp_grant_i,
    output logic       rsp_valid_o,
    output slc_rsp_t   rsp_o,

    output trk_vec_t sent_o,

    // acknowledgement queue
    input  logic       ack_push_i,
    input  ack_t       ack_i,
    output ack_count_t ack_count_o,
    output logic       ack_credit_o,
    output logic       ack_evict_credit_o,
    output ack_count_t ack_held_o,
    output ack_count_t ack_evict_held_o
);

  // beat 0 of every core's next data response, registered ahead of its grant
  core_vec_t                                     stage_valid_q;
  trk_id_t      [ NUM_CORES-1:0]                 stage_tracker_q;
  txn_t         [ NUM_CORES-1:0]                 stage_txn_q;
  grant_e       [ NUM_CORES-1:0]                 stage_grant_q;
  core_vec_t                                     stage_err_q;
  poison_t      [ NUM_CORES-1:0]                 stage_poison_q;
  beat_data_t   [ NUM_CORES-1:0]                 stage_data_q;
  core_vec_t                                     stage_busy;
  core_vec_t                                     stage_free;
  trk_vec_t                                      held_q;
  trk_vec_t                                      held_d;

  // stage loads, one from the line buffer and one from the data array per cycle
  trk_vec_t     [ NUM_CORES-1:0]                 rdata_cand;
  trk_id_t      [ NUM_CORES-1:0]                 rdata_pick;
  logic         [ NUM_CORES-1:0]                 rdata_pick_valid;
  // only the index of each pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t     [ NUM_CORES-1:0]                 rdata_pick_vec;
  core_vec_t                                     load_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  core_vec_t                                     load_want;
  core_id_t                                      load_core;
  logic                                          load_any;
  logic                                          load_valid_q;
  core_id_t                                      load_core_q;
  trk_id_t                                       load_tracker_q;
  logic                                          early_take;
  core_id_t                                      early_core;
  logic                                          early_valid_q;
  core_id_t                                      early_core_q;
  trk_id_t                                       early_tracker_q;

  // dataless responses, staged per core from registered candidates
  general_vec_t [ NUM_CORES-1:0]                 rsp_cand_q;
  general_vec_t [ NUM_CORES-1:0]                 rsp_cand_d;
  general_id_t  [ NUM_CORES-1:0]                 rsp_pick;
  logic         [ NUM_CORES-1:0]                 rsp_pick_valid;
  general_vec_t [ NUM_CORES-1:0]                 rsp_pick_vec;
  general_vec_t                                  rsp_held_q;
  general_vec_t                                  rsp_held_d;
  general_vec_t                                  rsp_loaded;
  core_vec_t                                     rsp_stage_valid_q;
  rsp_stage_t   [ NUM_CORES-1:0]                 rsp_stage_q;
  core_vec_t                                     rsp_stage_ack;
  core_vec_t                                     rsp_stage_free;
  core_vec_t                                     take_ack;
  core_vec_t                                     take_rsp;
  rsp_stage_t   [ NUM_CORES-1:0]                 ack_record;
  rsp_stage_t   [ NUM_CORES-1:0]                 rsp_record;
  rsp_stage_t                                    rsp_sent;

  logic                                          rdata_send;
  trk_id_t                                       rdata_index;
  logic                                          rsp_send;
  logic                                          beat1_q;
  trk_id_t                                       beat1_index_q;
  txn_t                                          beat1_txn_q;
  grant_e                                        beat1_grant_q;
  logic                                          beat1_err_q;
  trk_id_t                                       beat_index;
  logic                                          beat_err;

  // acknowledgement slots
  logic         [ ACK_SLOTS-1:0]                 slot_valid_q;
  ack_t         [ ACK_SLOTS-1:0]                 slot_q;
  ack_count_t                                    ack_count_q;
  logic         [ACK_SLOT_W-1:0]                 push_slot;
  logic         [ ACK_SLOTS-1:0]                 load_slot;
  logic         [ NUM_CORES-1:0][ ACK_SLOTS-1:0] ack_cand_q;
  logic         [ NUM_CORES-1:0][ ACK_SLOTS-1:0] ack_cand_d;
  logic         [ NUM_CORES-1:0][ ACK_SLOTS-1:0] ack_next_vec;
  // only the one-hot pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ NUM_CORES-1:0][ACK_SLOT_W-1:0] ack_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ NUM_CORES-1:0]                 ack_next_valid;
  core_vec_t                                     ack_turn_q;
  logic                                          ack_send;

  // data response candidates per core
  // A response is loaded into its core's stage once its beat 0 is in the line buffer, or is an
  // error response that sends no data.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int t = 0; t < TRACKERS; t++) begin
        rdata_cand[c][t] = trk_i[t].rdata_offer && (present_i[t][0] || trk_i[t].err) &&
            !held_q[t] && trk_i[t].core == core_id_t'(c);
      end
    end
  end

  // A stage is busy while it holds a response or one is loading into it, and free for a load
  // when it will be empty in the next cycle.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      stage_busy[c] = stage_valid_q[c] || (load_valid_q && load_core_q == core_id_t'(c)) ||
          (early_valid_q && early_core_q == core_id_t'(c));
      stage_free[c] = !stage_busy[c] ||
          (rdata_grant_i.valid && rdata_grant_i.core == core_id_t'(c));
    end
  end

  // The unloaded hit is loaded from the data array in the cycle its beat 0 returns, which is
  // the cycle after the announcement, so it is offered as early as without the stage.
  assign early_core = trk_i[array_next_index_i].core;
  assign early_take = array_next_i && trk_i[array_next_index_i].rdata_early &&
      stage_free[early_core];

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    sol_rr_arb #(
        .N(TRACKERS)
    ) u_rdata_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (rdata_cand[c]),
        .advance_i  (load_any && load_core == core_id_t'(c)),
        .gnt_o      (rdata_pick_vec[c]),
        .gnt_idx_o  (rdata_pick[c]),
        .gnt_valid_o(rdata_pick_valid[c])
    );

    assign load_want[c] = rdata_pick_valid[c] && stage_free[c] &&
        !(early_take && early_core == core_id_t'(c));
  end

  sol_rr_arb #(
      .N(NUM_CORES)
  ) u_load_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (load_want),
      .advance_i  (1'b1),
      .gnt_o      (load_gnt),
      .gnt_idx_o  (load_core),
      .gnt_valid_o(load_any)
  );

  always_comb begin
    held_d = held_q;
    if (rdata_send) begin
      held_d[rdata_index] = 1'b0;
    end
    if (load_any) begin
      held_d[rdata_pick[load_core]] = 1'b1;
    end
    if (early_take) begin
      held_d[array_next_index_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= '0;
      load_valid_q    <= 1'b0;
      load_core_q     <= '0;
      load_tracker_q  <= '0;
      early_valid_q   <= 1'b0;
      early_core_q    <= '0;
      early_tracker_q <= '0;
    end else begin
      held_q          <= held_d;
      load_valid_q    <= load_any;
      load_core_q     <= load_core;
      load_tracker_q  <= rdata_pick[load_core];
      early_valid_q   <= early_take;
      early_core_q    <= early_core;
      early_tracker_q <= array_next_index_i;
    end
  end

  assign stage_index_o = load_tracker_q;

  // stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q   <= '0;
      stage_tracker_q <= '0;
      stage_txn_q     <= '0;
      stage_grant_q   <= '{default: GRANT_S};
      stage_err_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (load_valid_q && load_core_q == core_id_t'(c)) begin
          stage_valid_q[c]   <= 1'b1;
          stage_tracker_q[c] <= load_tracker_q;
          stage_txn_q[c]     <= trk_i[load_tracker_q].txn;
          stage_grant_q[c]   <= trk_i[load_tracker_q].grant;
          stage_err_q[c]     <= trk_i[load_tracker_q].err;
        end else if (early_valid_q && early_core_q == core_id_t'(c)) begin
          stage_valid_q[c]   <= 1'b1;
          stage_tracker_q[c] <= early_tracker_q;
          stage_txn_q[c]     <= trk_i[early_tracker_q].txn;
          stage_grant_q[c]   <= trk_i[early_tracker_q].grant;
          stage_err_q[c]     <= trk_i[early_tracker_q].err;
        end else if (rdata_grant_i.valid && rdata_grant_i.core == core_id_t'(c)) begin
          stage_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  // stage data, without reset like the line buffer
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (load_valid_q && load_core_q == core_id_t'(c)) begin
        stage_data_q[c]   <= trk_i[load_tracker_q].err ? '0 : stage_data_i;
        stage_poison_q[c] <= trk_i[load_tracker_q].err ? '1 : stage_poison_i;
      end else if (early_valid_q && early_core_q == core_id_t'(c)) begin
        stage_data_q[c]   <= trk_i[early_tracker_q].err ? '0 : array_data_i;
        stage_poison_q[c] <= trk_i[early_tracker_q].err ? '1 : array_poison_i;
      end
    end
  end

  // the offer promises a full stage in the next cycle
  always_comb begin
    rdata_offer_o = stage_busy;
    if (rdata_grant_i.valid) begin
      rdata_offer_o[rdata_grant_i.core] = 1'b0;
    end
  end

  // beat 0 from the stage in the grant cycle, beat 1 from the line buffer in the next
  assign rdata_send  = rdata_grant_i.valid && stage_valid_q[rdata_grant_i.core];
  assign rdata_index = stage_tracker_q[rdata_grant_i.core];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat1_q       <= 1'b0;
      beat1_index_q <= '0;
      beat1_txn_q   <= '0;
      beat1_grant_q <= GRANT_S;
      beat1_err_q   <= 1'b0;
    end else begin
      beat1_q       <= rdata_send;
      beat1_index_q <= rdata_index;
      beat1_txn_q   <= stage_txn_q[rdata_grant_i.core];
      beat1_grant_q <= stage_grant_q[rdata_grant_i.core];
      beat1_err_q   <= stage_err_q[rdata_grant_i.core];
    end
  end

  assign lbuf_index_o  = beat1_index_q;
  assign lbuf_beat_o   = 1'b1;
  assign beat_index    = beat1_q ? beat1_index_q : rdata_index;
  assign beat_err      = beat1_q ? beat1_err_q : stage_err_q[rdata_grant_i.core];

  assign rdata_valid_o = rdata_send || beat1_q;
  always_comb begin
    rdata_o           = '0;
    rdata_o.tracker   = beat_index;
    rdata_o.beat.beat = beat1_q;
    rdata_o.beat.err  = beat_err;
    if (beat1_q) begin
      rdata_o.beat.txn    = beat1_txn_q;
      rdata_o.beat.state  = beat1_grant_q;
      rdata_o.beat.poison = beat1_err_q ? '1 : lbuf_poison_i;
      rdata_o.beat.data   = beat1_err_q ? '0 : lbuf_data_i;
    end else begin
      rdata_o.beat.txn    = stage_txn_q[rdata_grant_i.core];
      rdata_o.beat.state  = stage_grant_q[rdata_grant_i.core];
      rdata_o.beat.poison = stage_poison_q[rdata_grant_i.core];
      rdata_o.beat.data   = stage_data_q[rdata_grant_i.core];
    end
  end

  // dataless response candidates
  // Eviction trackers acknowledge only through the queue, so only general trackers are
  // candidates. A tracker leaves OUT_OFFER only when its staged response is sent, so a
  // registered candidate that is neither staged nor loaded in this cycle still offers in the
  // next. A slot becomes a candidate in the cycle after its push, from its own registers.
  always_comb begin
    rsp_loaded = '0;
    load_slot  = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      rsp_loaded |= take_rsp[c] ? rsp_pick_vec[c] : '0;
      load_slot |= take_ack[c] ? ack_next_vec[c] : '0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int t = 0; t < GENERAL_TRACKERS; t++) begin
        rsp_cand_d[c][t] = trk_i[t].rsp_offer && trk_i[t].core == core_id_t'(c) &&
            !rsp_held_q[t] && !rsp_loaded[t];
      end
      for (int s = 0; s < ACK_SLOTS; s++) begin
        ack_cand_d[c][s] = slot_valid_q[s] && !load_slot[s] && slot_q[s].core == core_id_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_cand_q <= '0;
      ack_cand_q <= '0;
    end else begin
      rsp_cand_q <= rsp_cand_d;
      ack_cand_q <= ack_cand_d;
    end
  end

  // per-core picks and records
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_rsp_core
    sol_rr_arb #(
        .N(GENERAL_TRACKERS)
    ) u_rsp_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (rsp_cand_q[c]),
        .advance_i  (take_rsp[c]),
        .gnt_o      (rsp_pick_vec[c]),
        .gnt_idx_o  (rsp_pick[c]),
        .gnt_valid_o(rsp_pick_valid[c])
    );

    sol_rr_arb #(
        .N(ACK_SLOTS)
    ) u_ack_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (ack_cand_q[c]),
        .advance_i  (take_ack[c]),
        .gnt_o      (ack_next_vec[c]),
        .gnt_idx_o  (ack_next[c]),
        .gnt_valid_o(ack_next_valid[c])
    );

    // one-hot selects, the pick is never a multiplexer index
    always_comb begin
      logic [$bits(rsp_kind_e)-1:0] rsp_kind;
      logic [$bits(rsp_kind_e)-1:0] ack_kind;

      rsp_record[c]         = '0;
      rsp_record[c].tracker = trk_id_t'(rsp_pick[c]);
      rsp_kind              = '0;
      for (int t = 0; t < GENERAL_TRACKERS; t++) begin
        rsp_record[c].txn |= rsp_pick_vec[c][t] ? trk_i[t].txn : '0;
        rsp_kind |= rsp_pick_vec[c][t] ? trk_i[t].kind : '0;
      end
      rsp_record[c].kind    = rsp_kind_e'(rsp_kind);

      ack_record[c]         = '0;
      ack_record[c].ack     = 1'b1;
      ack_record[c].tracker = ACK_TRACKER;
      ack_kind              = '0;
      for (int s = 0; s < ACK_SLOTS; s++) begin
        ack_record[c].credit |= ack_next_vec[c][s] && slot_q[s].credit;
        ack_record[c].evict |= ack_next_vec[c][s] && slot_q[s].evict;
        ack_record[c].txn |= ack_next_vec[c][s] ? slot_q[s].txn : '0;
        ack_kind |= ack_next_vec[c][s] ? slot_q[s].kind : '0;
      end
      ack_record[c].kind = rsp_kind_e'(ack_kind);
    end
  end

  // stage loads
  // A stage is free when empty or sent in this cycle. A core with both kinds waiting takes a
  // tracker response and a queued acknowledgement in turn, so neither holds the other's
  // credits back.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      rsp_stage_free[c] = !rsp_stage_valid_q[c] ||
          (rsp_grant_i.valid && rsp_grant_i.core == core_id_t'(c));
      take_ack[c] = rsp_stage_free[c] && ack_next_valid[c] && (!rsp_pick_valid[c] || ack_turn_q[c]);
      take_rsp[c] = rsp_stage_free[c] && rsp_pick_valid[c] && !take_ack[c];
      rsp_stage_ack[c] = rsp_stage_valid_q[c] && rsp_stage_q[c].ack;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_stage_valid_q <= '0;
      rsp_stage_q       <= '0;
      ack_turn_q        <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (take_ack[c]) begin
          rsp_stage_valid_q[c] <= 1'b1;
          rsp_stage_q[c]       <= ack_record[c];
          ack_turn_q[c]        <= 1'b0;
        end else if (take_rsp[c]) begin
          rsp_stage_valid_q[c] <= 1'b1;
          rsp_stage_q[c]       <= rsp_record[c];
          ack_turn_q[c]        <= 1'b1;
        end else if (rsp_stage_free[c]) begin
          rsp_stage_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  // the offer promises a full stage in the next cycle, the granted core is masked as for rdata
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      rsp_offer_o[c] = rsp_stage_valid_q[c] || rsp_pick_valid[c] || ack_next_valid[c];
    end
    if (rsp_grant_i.valid) begin
      rsp_offer_o[rsp_grant_i.core] = 1'b0;
    end
  end

  // send from the stage of the granted core
  assign rsp_sent    = rsp_stage_q[rsp_grant_i.core];
  assign ack_send    = rsp_grant_i.valid && rsp_stage_valid_q[rsp_grant_i.core] && rsp_sent.ack;
  assign rsp_send    = rsp_grant_i.valid && rsp_stage_valid_q[rsp_grant_i.core] && !rsp_sent.ack;
  assign rsp_valid_o = ack_send || rsp_send;

  always_comb begin
    rsp_o          = '0;
    rsp_o.tracker  = rsp_sent.tracker;
    rsp_o.rsp.kind = rsp_sent.kind;
    rsp_o.rsp.txn  = rsp_sent.txn;
    rsp_o.rsp.err  = 1'b0;
  end

  always_comb begin
    rsp_held_d = rsp_held_q | rsp_loaded;
    if (rsp_send) begin
      rsp_held_d[rsp_sent.tracker] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_held_q <= '0;
    end else begin
      rsp_held_q <= rsp_held_d;
    end
  end

  // acknowledgement queue, pushed into the lowest free slot
  // A slot is freed when its acknowledgement moves into a stage. The count keeps every
  // acknowledgement not yet sent, those in stages included.
  always_comb begin
    push_slot = '0;
    for (int s = ACK_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        push_slot = ACK_SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_q       <= '0;
      ack_count_q  <= '0;
    end else begin
      slot_valid_q <= slot_valid_q & ~load_slot;
      if (ack_push_i) begin
        slot_valid_q[push_slot] <= 1'b1;
        slot_q[push_slot]       <= ack_i;
      end
      ack_count_q <= ack_count_q + ACK_COUNT_W'(ack_push_i) - ACK_COUNT_W'(ack_send);
    end
  end

  assign ack_count_o = ack_count_q;
  assign ack_credit_o = ack_send && rsp_sent.credit && !rsp_sent.evict;
  assign ack_evict_credit_o = ack_send && rsp_sent.credit && rsp_sent.evict;

  always_comb begin
    sent_o = '0;
    if (rdata_send) begin
      sent_o[rdata_index] = 1'b1;
    end
    if (rsp_send) begin
      sent_o[rsp_sent.tracker] = 1'b1;
    end
  end

  // assertions
`ifndef SYNTHESIS
  always_comb begin
    ack_held_o = '0;
    ack_evict_held_o = '0;
    for (int s = 0; s < ACK_SLOTS; s++) begin
      ack_held_o += ACK_COUNT_W'(slot_valid_q[s] && slot_q[s].credit && !slot_q[s].evict);
      ack_evict_held_o += ACK_COUNT_W'(slot_valid_q[s] && slot_q[s].credit && slot_q[s].evict);
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      ack_held_o += ACK_COUNT_W'(rsp_stage_ack[c] && rsp_stage_q[c].credit &&
                                 !rsp_stage_q[c].evict);
      ack_evict_held_o += ACK_COUNT_W'(rsp_stage_ack[c] && rsp_stage_q[c].credit &&
                                       rsp_stage_q[c].evict);
    end
  end
`else
  assign ack_held_o = '0;
  assign ack_evict_held_o = '0;
`endif

  `SOL_ASSERT(ack_slot_free, ack_push_i |-> !slot_valid_q[push_slot], clk_i, rst_ni)
  `SOL_ASSERT(ack_count_matches, ack_count_q == ACK_COUNT_W'($countones(slot_valid_q) + $countones
              (rsp_stage_ack)), clk_i, rst_ni)
  `SOL_ASSERT_INIT(ack_tracker_outside, TRACKERS < (1 << $bits(trk_id_t)))
  `SOL_ASSERT(rdata_grant_offered, rdata_grant_i.valid |-> stage_valid_q[rdata_grant_i.core],
              clk_i, rst_ni)
  `SOL_ASSERT(stage_load_present,
              load_valid_q |-> present_i[load_tracker_q][0] || trk_i[load_tracker_q].err, clk_i,
              rst_ni)
  `SOL_ASSERT(early_load_returns,
              early_valid_q |-> array_valid_i && array_index_i == early_tracker_q && !array_beat_i,
              clk_i, rst_ni)
  `SOL_ASSERT(loads_to_two_cores, load_valid_q && early_valid_q |-> load_core_q != early_core_q,
              clk_i, rst_ni)
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_stage_check
    `SOL_ASSERT(stage_offered,
                stage_valid_q[c] |-> trk_i[stage_tracker_q[c]].rdata_offer &&
                trk_i[stage_tracker_q[c]].core == core_id_t'(c) && held_q[stage_tracker_q[c]],
                clk_i, rst_ni)
    `SOL_ASSERT(stage_header_stable,
                stage_valid_q[c] |-> stage_txn_q[c] == trk_i[stage_tracker_q[c]].txn &&
                stage_grant_q[c] == trk_i[stage_tracker_q[c]].grant &&
                stage_err_q[c] == trk_i[stage_tracker_q[c]].err,
                clk_i, rst_ni)
    `SOL_ASSERT(stage_loads_when_empty,
                (load_valid_q && load_core_q == core_id_t'(c)) ||
                (early_valid_q && early_core_q == core_id_t'(c)) |-> !stage_valid_q[c],
                clk_i, rst_ni)
  end
  `SOL_ASSERT(rsp_grant_offered, rsp_grant_i.valid |-> rsp_stage_valid_q[rsp_grant_i.core], clk_i,
              rst_ni)
  `SOL_ASSERT(rsp_held_staged, $countones(rsp_held_q) == $countones
              (rsp_stage_valid_q & ~rsp_stage_ack), clk_i, rst_ni)
  for (genvar t = GENERAL_TRACKERS; t < TRACKERS; t++) begin : gen_evict_check
    `SOL_ASSERT(evict_tracker_no_rsp, !trk_i[t].rsp_offer, clk_i, rst_ni)
  end
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_rsp_stage_check
    `SOL_ASSERT(rsp_stage_offered,
                rsp_stage_valid_q[c] && !rsp_stage_q[c].ack |->
                trk_i[rsp_stage_q[c].tracker].rsp_offer &&
                trk_i[rsp_stage_q[c].tracker].core == core_id_t'(c) &&
                rsp_held_q[rsp_stage_q[c].tracker] &&
                rsp_stage_q[c].txn == trk_i[rsp_stage_q[c].tracker].txn &&
                rsp_stage_q[c].kind == trk_i[rsp_stage_q[c].tracker].kind,
                clk_i, rst_ni)
    `SOL_ASSERT(rsp_stage_general,
                rsp_stage_valid_q[c] && !rsp_stage_q[c].ack |->
                rsp_stage_q[c].tracker < trk_id_t'(GENERAL_TRACKERS),
                clk_i, rst_ni)
    `SOL_ASSERT(
        rsp_stage_ack_tracker,
        rsp_stage_valid_q[c] && rsp_stage_q[c].ack |-> rsp_stage_q[c].tracker == ACK_TRACKER, clk_i,
        rst_ni)
  end
  `SOL_ASSERT(rdata_beats_back_to_back, beat1_q |-> !rdata_grant_i.valid, clk_i, rst_ni)
  `SOL_ASSERT(rdata_beat_present, rdata_valid_o && !beat_err |-> present_i[beat_index][beat1_q],
              clk_i, rst_ni)
  `SOL_ASSERT(one_channel_per_tracker,
              !(rdata_send && rsp_send && rdata_index == rsp_sent.tracker), clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rdata_grant_known, rdata_grant_i.valid, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rsp_grant_known, rsp_grant_i.valid, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_tracker_out
  import sol_pkg::*;
  import sol_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input trk_rsp_t [TRACKERS-1:0]            trk_i,
    input logic     [TRACKERS-1:0][BEATS-1:0] present_i,

    // line buffer read
    output trk_id_t    lbuf_index_o,
    output logic       lbuf_beat_o,
    input  beat_data_t lbuf_data_i,
    input  poison_t    lbuf_poison_i,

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

  core_vec_t                                   rdata_core_offer;
  trk_vec_t                                    rdata_offered_q;
  core_vec_t                                   rsp_core_offer;
  trk_vec_t   [ NUM_CORES-1:0]                 rdata_cand;
  trk_vec_t   [ NUM_CORES-1:0]                 rsp_cand;
  trk_id_t    [ NUM_CORES-1:0]                 rdata_pick;
  trk_id_t    [ NUM_CORES-1:0]                 rsp_pick;
  logic       [ NUM_CORES-1:0]                 rdata_pick_valid;
  logic       [ NUM_CORES-1:0]                 rsp_pick_valid;
  trk_vec_t   [ NUM_CORES-1:0]                 rdata_pick_vec;
  trk_vec_t   [ NUM_CORES-1:0]                 rsp_pick_vec;

  logic                                        rdata_send;
  trk_id_t                                     rdata_index;
  logic                                        rsp_send;
  trk_id_t                                     rsp_index;
  logic                                        beat1_q;
  trk_id_t                                     beat1_index_q;
  trk_id_t                                     beat_index;
  txn_t                                        beat_txn;
  grant_e                                      beat_grant;
  logic                                        beat_err;

  // acknowledgement slots
  logic       [ ACK_SLOTS-1:0]                 slot_valid_q;
  ack_t       [ ACK_SLOTS-1:0]                 slot_q;
  ack_count_t                                  ack_count_q;
  logic       [ACK_SLOT_W-1:0]                 push_slot;
  logic       [ ACK_SLOTS-1:0]                 send_slot;
  logic       [ NUM_CORES-1:0][ ACK_SLOTS-1:0] ack_cand;
  // only the index of each pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ NUM_CORES-1:0][ ACK_SLOTS-1:0] ack_next_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ NUM_CORES-1:0][ACK_SLOT_W-1:0] ack_next;
  logic       [ NUM_CORES-1:0]                 ack_next_valid;
  logic       [ NUM_CORES-1:0][ACK_SLOT_W-1:0] ack_pick_q;
  core_vec_t                                   ack_pick_valid_q;
  core_vec_t                                   ack_turn_q;
  logic                                        ack_send;
  logic       [ACK_SLOT_W-1:0]                 ack_index;

  // A data response offered early, before its beats are in the line buffer, becomes a candidate
  // one cycle later. A grant won by another response of the same core must not pick it up in
  // the cycle in which its beat 0 is still on the way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_offered_q <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        rdata_offered_q[t] <= trk_i[t].rdata_offer;
      end
    end
  end

  // candidates per core
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int t = 0; t < TRACKERS; t++) begin
        rdata_cand[c][t] = trk_i[t].rdata_offer && rdata_offered_q[t] &&
            trk_i[t].core == core_id_t'(c);
        rsp_cand[c][t] = trk_i[t].rsp_offer && trk_i[t].core == core_id_t'(c);
      end
    end
    rdata_core_offer = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_i[t].rdata_offer) begin
        rdata_core_offer[trk_i[t].core] = 1'b1;
      end
    end
  end

  // one pick per core ready before the grant arrives
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    sol_rr_arb #(
        .N(TRACKERS)
    ) u_rdata_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (rdata_cand[c]),
        .advance_i  (rdata_grant_i.valid && rdata_grant_i.core == core_id_t'(c)),
        .gnt_o      (rdata_pick_vec[c]),
        .gnt_idx_o  (rdata_pick[c]),
        .gnt_valid_o(rdata_pick_valid[c])
    );

    sol_rr_arb #(
        .N(TRACKERS)
    ) u_rsp_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (rsp_cand[c]),
        .advance_i  (rsp_grant_i.valid && rsp_grant_i.core == core_id_t'(c)),
        .gnt_o      (rsp_pick_vec[c]),
        .gnt_idx_o  (rsp_pick[c]),
        .gnt_valid_o(rsp_pick_valid[c])
    );

    assign rsp_core_offer[c] = rsp_pick_valid[c] || ack_pick_valid_q[c];
  end

  // the granted core leaves the offer in the grant cycle
  always_comb begin
    rdata_offer_o = rdata_core_offer;
    rsp_offer_o   = rsp_core_offer;
    if (rdata_grant_i.valid) begin
      rdata_offer_o[rdata_grant_i.core] = 1'b0;
    end
    if (rsp_grant_i.valid) begin
      rsp_offer_o[rsp_grant_i.core] = 1'b0;
    end
  end

  // beat 0 in the grant cycle, beat 1 in the next
  assign rdata_send  = rdata_grant_i.valid && rdata_pick_valid[rdata_grant_i.core];
  assign rdata_index = rdata_pick[rdata_grant_i.core];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat1_q       <= 1'b0;
      beat1_index_q <= '0;
    end else begin
      beat1_q       <= rdata_send;
      beat1_index_q <= rdata_index;
    end
  end

  assign beat_index    = beat1_q ? beat1_index_q : rdata_index;
  assign beat_txn      = trk_i[beat_index].txn;
  assign beat_grant    = trk_i[beat_index].grant;
  assign beat_err      = trk_i[beat_index].err;
  assign lbuf_index_o  = beat_index;
  assign lbuf_beat_o   = beat1_q;

  assign rdata_valid_o = rdata_send || beat1_q;
  always_comb begin
    rdata_o             = '0;
    rdata_o.tracker     = beat_index;
    rdata_o.beat.txn    = beat_txn;
    rdata_o.beat.state  = beat_grant;
    rdata_o.beat.beat   = beat1_q;
    rdata_o.beat.err    = beat_err;
    rdata_o.beat.poison = beat_err ? '1 : lbuf_poison_i;
    rdata_o.beat.data   = beat_err ? '0 : lbuf_data_i;
  end

  // dataless responses
  // A core with both kinds waiting takes a tracker response and a queued acknowledgement in
  // turn, so neither holds the other's credits back.
  assign ack_send = rsp_grant_i.valid && ack_pick_valid_q[rsp_grant_i.core] &&
      (!rsp_pick_valid[rsp_grant_i.core] || ack_turn_q[rsp_grant_i.core]);
  assign rsp_send = rsp_grant_i.valid && rsp_pick_valid[rsp_grant_i.core] && !ack_send;
  assign rsp_index = rsp_pick[rsp_grant_i.core];
  assign ack_index = ack_pick_q[rsp_grant_i.core];

  assign rsp_valid_o = rsp_send || ack_send;
  always_comb begin
    rsp_o         = '0;
    rsp_o.rsp.err = 1'b0;
    if (ack_send) begin
      rsp_o.tracker  = ACK_TRACKER;
      rsp_o.rsp.kind = slot_q[ack_index].kind;
      rsp_o.rsp.txn  = slot_q[ack_index].txn;
    end else begin
      rsp_o.tracker  = rsp_index;
      rsp_o.rsp.kind = trk_i[rsp_index].kind;
      rsp_o.rsp.txn  = trk_i[rsp_index].txn;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_turn_q <= '0;
    end else if (rsp_grant_i.valid) begin
      ack_turn_q[rsp_grant_i.core] <= rsp_send;
    end
  end

  // acknowledgement queue, pushed into the lowest free slot
  always_comb begin
    push_slot = '0;
    for (int s = ACK_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        push_slot = ACK_SLOT_W'(s);
      end
    end
    send_slot = '0;
    send_slot[ack_index] = ack_send;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_q       <= '0;
      ack_count_q  <= '0;
    end else begin
      slot_valid_q <= slot_valid_q & ~send_slot;
      if (ack_push_i) begin
        slot_valid_q[push_slot] <= 1'b1;
        slot_q[push_slot]       <= ack_i;
      end
      ack_count_q <= ack_count_q + ACK_COUNT_W'(ack_push_i) - ACK_COUNT_W'(ack_send);
    end
  end

  assign ack_count_o = ack_count_q;
  assign ack_credit_o = ack_send && slot_q[ack_index].credit && !slot_q[ack_index].evict;
  assign ack_evict_credit_o = ack_send && slot_q[ack_index].credit && slot_q[ack_index].evict;

  // each core's next acknowledgement is picked a cycle ahead of its grant, leaving out the one
  // sent in this cycle
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < ACK_SLOTS; s++) begin
        ack_cand[c][s] = slot_valid_q[s] && !send_slot[s] && slot_q[s].core == core_id_t'(c);
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_ack_core
    sol_rr_arb #(
        .N(ACK_SLOTS)
    ) u_ack_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (ack_cand[c]),
        .advance_i  (ack_send && rsp_grant_i.core == core_id_t'(c)),
        .gnt_o      (ack_next_vec[c]),
        .gnt_idx_o  (ack_next[c]),
        .gnt_valid_o(ack_next_valid[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_pick_q       <= '0;
      ack_pick_valid_q <= '0;
    end else begin
      ack_pick_q       <= ack_next;
      ack_pick_valid_q <= ack_next_valid;
    end
  end

  always_comb begin
    sent_o = '0;
    if (rdata_send) begin
      sent_o |= rdata_pick_vec[rdata_grant_i.core];
    end
    if (rsp_send) begin
      sent_o |= rsp_pick_vec[rsp_grant_i.core];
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
  end
`else
  assign ack_held_o = '0;
  assign ack_evict_held_o = '0;
`endif

  `SOL_ASSERT(ack_slot_free, ack_push_i |-> !slot_valid_q[push_slot], clk_i, rst_ni)
  `SOL_ASSERT(ack_count_matches, ack_count_q == ACK_COUNT_W'($countones(slot_valid_q)), clk_i,
              rst_ni)
  `SOL_ASSERT(
      ack_pick_queued,
      ack_pick_valid_q[rsp_grant_i.core] |-> slot_valid_q[ack_pick_q[rsp_grant_i.core]] && slot_q[ack_pick_q[rsp_grant_i.core]].core == rsp_grant_i.core,
      clk_i, rst_ni)
  `SOL_ASSERT_INIT(ack_tracker_outside, TRACKERS < (1 << $bits(trk_id_t)))
  `SOL_ASSERT(rdata_grant_offered, rdata_grant_i.valid |-> rdata_pick_valid[rdata_grant_i.core],
              clk_i, rst_ni)
  `SOL_ASSERT(
      rsp_grant_offered,
      rsp_grant_i.valid |-> rsp_pick_valid[rsp_grant_i.core] || ack_pick_valid_q[rsp_grant_i.core],
      clk_i, rst_ni)
  `SOL_ASSERT(rdata_beats_back_to_back, beat1_q |-> !rdata_grant_i.valid, clk_i, rst_ni)
  `SOL_ASSERT(rdata_beat_present, rdata_valid_o && !beat_err |-> present_i[beat_index][beat1_q],
              clk_i, rst_ni)
  `SOL_ASSERT(one_channel_per_tracker, !(rdata_send && rsp_send && rdata_index == rsp_index),
              clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rdata_grant_known, rdata_grant_i.valid, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rsp_grant_known, rsp_grant_i.valid, clk_i, rst_ni)

endmodule

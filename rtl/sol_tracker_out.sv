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

    output trk_vec_t sent_o
);

  core_vec_t                 rdata_core_offer;
  trk_vec_t                  rdata_offered_q;
  core_vec_t                 rsp_core_offer;
  trk_vec_t  [NUM_CORES-1:0] rdata_cand;
  trk_vec_t  [NUM_CORES-1:0] rsp_cand;
  trk_id_t   [NUM_CORES-1:0] rdata_pick;
  trk_id_t   [NUM_CORES-1:0] rsp_pick;
  logic      [NUM_CORES-1:0] rdata_pick_valid;
  logic      [NUM_CORES-1:0] rsp_pick_valid;
  trk_vec_t  [NUM_CORES-1:0] rdata_pick_vec;
  trk_vec_t  [NUM_CORES-1:0] rsp_pick_vec;

  logic                      rdata_send;
  trk_id_t                   rdata_index;
  logic                      rsp_send;
  trk_id_t                   rsp_index;
  logic                      beat1_q;
  trk_id_t                   beat1_index_q;
  trk_id_t                   beat_index;
  txn_t                      beat_txn;
  grant_e                    beat_grant;
  logic                      beat_err;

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

    assign rsp_core_offer[c] = rsp_pick_valid[c];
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
  assign rsp_send = rsp_grant_i.valid && rsp_pick_valid[rsp_grant_i.core];
  assign rsp_index = rsp_pick[rsp_grant_i.core];

  assign rsp_valid_o = rsp_send;
  always_comb begin
    rsp_o          = '0;
    rsp_o.tracker  = rsp_index;
    rsp_o.rsp.kind = trk_i[rsp_index].kind;
    rsp_o.rsp.txn  = trk_i[rsp_index].txn;
    rsp_o.rsp.err  = 1'b0;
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
  `SOL_ASSERT(rdata_grant_offered, rdata_grant_i.valid |-> rdata_pick_valid[rdata_grant_i.core],
              clk_i, rst_ni)
  `SOL_ASSERT(rsp_grant_offered, rsp_grant_i.valid |-> rsp_pick_valid[rsp_grant_i.core], clk_i,
              rst_ni)
  `SOL_ASSERT(rdata_beats_back_to_back, beat1_q |-> !rdata_grant_i.valid, clk_i, rst_ni)
  `SOL_ASSERT(rdata_beat_present, rdata_valid_o && !beat_err |-> present_i[beat_index][beat1_q],
              clk_i, rst_ni)
  `SOL_ASSERT(one_channel_per_tracker, !(rdata_send && rsp_send && rdata_index == rsp_index),
              clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rdata_grant_known, rdata_grant_i.valid, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rsp_grant_known, rsp_grant_i.valid, clk_i, rst_ni)

endmodule

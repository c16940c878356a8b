`include "sol_assert.svh"

module sol_tracker_alloc
  import sol_pkg::*;
  import sol_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // requests and credits
    input  logic     req_valid_i,
    input  slc_req_t req_i,
    output logic     credit_o,
    output logic     evict_credit_o,

    // maintenance requests
    input  logic         maint_valid_i,
    input  maint_req_t   maint_i,
    input  logic         maint_lend_i,
    output logic         maint_ready_o,
    output logic         maint_done_o,
    output maint_count_t maint_count_o,
    output logic         maint_err_o,

    // tracker state
    input trk_vec_t busy_i,
    input trk_vec_t free_i,
    input trk_vec_t maint_free_i,
    input trk_vec_t maint_err_i,

    // acknowledgement credits
    input trk_vec_t   ack_late_free_i,
    input logic       ack_credit_i,
    input logic       ack_evict_credit_i,
    input ack_count_t ack_held_i,
    input ack_count_t ack_evict_held_i,

    // allocation
    output logic      alloc_valid_o,
    output slc_req_t  alloc_req_o,
    output trk_id_t   alloc_index_o,
    output trk_vec_t  alloc_o,
    output logic      alloc_maint_o,
    output maint_op_e alloc_maint_op_o,
    output logic      alloc_evacuate_o
);

  logic                        alloc_valid_q;
  slc_req_t                    alloc_req_q;
  trk_id_t                     alloc_index;
  trk_vec_t                    alloc;
  logic                        alloc_maint_q;
  maint_op_e                   alloc_maint_op_q;
  logic                        alloc_evacuate_q;
  logic                        maint_take;
  maint_count_t                maint_done_q;
  maint_count_t                maint_done_d;
  logic                        maint_err_q;

  logic                        init_seen_q;
  logic         [CREDIT_W-1:0] owed_q;
  logic         [CREDIT_W-1:0] owed_d;
  logic         [CREDIT_W-1:0] free_count;
  logic         [CREDIT_W-1:0] evict_owed_q;
  logic         [CREDIT_W-1:0] evict_owed_d;
  logic         [CREDIT_W-1:0] evict_free_count;
  logic                        init_rise;
  logic                        credit_d;
  logic                        credit_q;
  logic                        evict_credit_d;
  logic                        evict_credit_q;
  trk_vec_t                    core_free;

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
        if (!busy_i[t]) begin
          alloc_index = trk_id_t'(t);
        end
      end
    end else begin
      for (int t = GENERAL_TRACKERS - 1; t >= 0; t--) begin
        if (!busy_i[t]) begin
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
  assign core_free = free_i & ~maint_free_i & ~ack_late_free_i;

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
    credit_d = (owed_q != '0 || free_count != '0 || ack_credit_i || init_rise) && !maint_valid_i;
    owed_d = owed_q + free_count + CREDIT_W'(ack_credit_i) - CREDIT_W'(credit_d);
    evict_credit_d = (evict_owed_q != '0 || evict_free_count != '0 || ack_evict_credit_i ||
                      init_rise) && !maint_valid_i;
    evict_owed_d = evict_owed_q + evict_free_count + CREDIT_W'(ack_evict_credit_i) -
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
      maint_done_d += maint_count_t'(free_i[t] && maint_free_i[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_q <= '0;
      maint_err_q  <= 1'b0;
    end else begin
      maint_done_q <= maint_done_d;
      maint_err_q  <= |(free_i & maint_free_i & maint_err_i);
    end
  end

  assign maint_done_o     = maint_done_q != '0;
  assign maint_count_o    = maint_done_q;
  assign maint_err_o      = maint_err_q;

  assign alloc_valid_o    = alloc_valid_q;
  assign alloc_req_o      = alloc_req_q;
  assign alloc_index_o    = alloc_index;
  assign alloc_o          = alloc;
  assign alloc_maint_o    = alloc_maint_q;
  assign alloc_maint_op_o = alloc_maint_op_q;
  assign alloc_evacuate_o = alloc_evacuate_q;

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
      idle_count += CREDIT_W'(!busy_i[t]);
    end
    for (int t = GENERAL_TRACKERS; t < TRACKERS; t++) begin
      evict_idle_count += CREDIT_W'(!busy_i[t]);
    end
  end

  // A walker job lends the credited trackers, so every internal request beyond the first holds a
  // tracker whose credit the ingress keeps.
  always_comb begin
    maint_count = CREDIT_W'(alloc_maint_q);
    for (int t = 0; t < GENERAL_TRACKERS; t++) begin
      maint_count += CREDIT_W'(maint_free_i[t]);
    end
    borrowed = maint_count == '0 ? '0 : maint_count - 1'b1;
  end

  assign reserve_idle  = !alloc_maint_q && maint_free_i == '0;
  assign alloc_general = alloc_valid_q && !alloc_req_q.evict_credit;
  assign alloc_evict   = alloc_valid_q && alloc_req_q.evict_credit;

  `SOL_ASSERT(request_has_credit,
              req_valid_i |-> (req_i.evict_credit ? evict_outstanding_q : outstanding_q) != '0,
              clk_i, rst_ni)
  `SOL_ASSERT(
      credits_bounded,
      int'(outstanding_q) + int'(owed_q) + int'(credit_q) + int'(alloc_general && !alloc_maint_q) + int'(ack_held_i) <= GENERAL_TRACKERS - 1,
      clk_i, rst_ni)
  `SOL_ASSERT(
      credits_match_free_trackers,
      init_seen_q |-> int'(idle_count) + int'(borrowed) == int'(outstanding_q) + int'(owed_q) + int'(credit_q) + int'(alloc_general) + int'(reserve_idle) + int'(ack_held_i),
      clk_i, rst_ni)
  `SOL_ASSERT(
      evict_credits_match_free_trackers,
      init_seen_q |-> int'(evict_idle_count) == int'(evict_outstanding_q) + int'(evict_owed_q) + int'(evict_credit_q) + int'(alloc_evict) + int'(ack_evict_held_i),
      clk_i, rst_ni)
  `SOL_ASSERT(borrow_only_when_lent, borrowed != '0 |-> maint_lend_i, clk_i, rst_ni)
  `SOL_ASSERT(maint_finds_tracker, maint_take |-> int'(idle_count) > int'(alloc_general), clk_i,
              rst_ni)
`endif

  `SOL_ASSERT(no_credit_before_init, !init_seen_q |-> !credit_o, clk_i, rst_ni)
  `SOL_ASSERT(no_credit_before_init_evict, !init_seen_q |-> !evict_credit_o, clk_i, rst_ni)
  `SOL_ASSERT(alloc_finds_tracker, alloc_valid_q |-> !busy_i[alloc_index], clk_i, rst_ni)
  `SOL_ASSERT(evict_credit_for_eviction,
              req_valid_i && req_i.evict_credit |-> req_i.op inside {REQ_EVICT, REQ_WRITEBACK},
              clk_i, rst_ni)
  `SOL_ASSERT(one_maint_request,
              maint_take && !maint_lend_i |-> maint_free_i == '0 && !alloc_maint_q, clk_i, rst_ni)
  `SOL_ASSERT(maint_held, maint_valid_i && !maint_ready_o |=> maint_valid_i && $stable(maint_i),
              clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_ingress
  import sol_pkg::*;
  import sol_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // only the active slice count is used here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic init_done_i,
    input logic hold_i,
    output logic idle_o,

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

    // requests, write data and snoop responses to the slices
    output logic        [NUM_SLICES-1:0] slc_req_valid_o,
    output slc_req_t    [NUM_SLICES-1:0] slc_req_o,
    input  logic        [NUM_SLICES-1:0] slc_credit_i,
    input  logic        [NUM_SLICES-1:0] slc_evict_credit_i,
    output logic        [NUM_SLICES-1:0] slc_wdata_valid_o,
    output slc_wdata_t  [NUM_SLICES-1:0] slc_wdata_o,
    output logic        [NUM_SLICES-1:0] slc_snprsp_valid_o,
    output slc_snprsp_t [NUM_SLICES-1:0] slc_snprsp_o,
    output trk_vec_t    [NUM_SLICES-1:0] slc_deliver_o,

    // return channels from the slices
    input  core_vec_t  [NUM_SLICES-1:0] slc_rdata_offer_i,
    output slc_grant_t [NUM_SLICES-1:0] slc_rdata_grant_o,
    input  logic       [NUM_SLICES-1:0] slc_rdata_valid_i,
    input  slc_rdata_t [NUM_SLICES-1:0] slc_rdata_i,
    input  core_vec_t  [NUM_SLICES-1:0] slc_rsp_offer_i,
    output slc_grant_t [NUM_SLICES-1:0] slc_rsp_grant_o,
    input  logic       [NUM_SLICES-1:0] slc_rsp_valid_i,
    input  slc_rsp_t   [NUM_SLICES-1:0] slc_rsp_i,
    input  core_vec_t  [NUM_SLICES-1:0] slc_snp_offer_i,
    output slc_grant_t [NUM_SLICES-1:0] slc_snp_grant_o,
    input  logic       [NUM_SLICES-1:0] slc_snp_valid_i,
    input  core_snp_t  [NUM_SLICES-1:0] slc_snp_i
);

  // credit state per slice
  logic           [NUM_SLICES-1:0]                 read_open;
  logic           [NUM_SLICES-1:0]                 credit_open;

  // request side
  logic           [ NUM_CORES-1:0][NUM_SLICES-1:0] req_valid;
  slc_req_t       [ NUM_CORES-1:0][NUM_SLICES-1:0] req;
  logic           [ NUM_CORES-1:0][NUM_SLICES-1:0] req_taken;
  logic           [ NUM_CORES-1:0]                 wdata_valid;
  ingress_wdata_t [ NUM_CORES-1:0]                 wdata;
  logic           [ NUM_CORES-1:0]                 wdata_taken;
  logic           [ NUM_CORES-1:0]                 snprsp_valid;
  slice_id_t      [ NUM_CORES-1:0]                 snprsp_slice;
  slc_snprsp_t    [ NUM_CORES-1:0]                 snprsp;
  logic           [ NUM_CORES-1:0]                 snprsp_taken;

  // return side
  logic           [ NUM_CORES-1:0]                 rdata_room;
  logic           [ NUM_CORES-1:0]                 rdata_reserve;
  logic           [ NUM_CORES-1:0]                 rdata_cancel;
  logic           [ NUM_CORES-1:0]                 rdata_push_valid;
  slice_id_t      [ NUM_CORES-1:0]                 rdata_push_slice;
  logic           [ NUM_CORES-1:0]                 rdata_push_last;
  slc_rdata_t     [ NUM_CORES-1:0]                 rdata_push;
  logic           [ NUM_CORES-1:0]                 rsp_room;
  logic           [ NUM_CORES-1:0]                 rsp_reserve;
  logic           [ NUM_CORES-1:0]                 rsp_cancel;
  logic           [ NUM_CORES-1:0]                 rsp_push_valid;
  slice_id_t      [ NUM_CORES-1:0]                 rsp_push_slice;
  logic           [ NUM_CORES-1:0]                 rsp_push_last;
  slc_rsp_t       [ NUM_CORES-1:0]                 rsp_push;
  logic           [ NUM_CORES-1:0]                 snp_room;
  logic           [ NUM_CORES-1:0]                 snp_reserve;
  logic           [ NUM_CORES-1:0]                 snp_cancel;
  logic           [ NUM_CORES-1:0]                 snp_push_valid;
  slice_id_t      [ NUM_CORES-1:0]                 snp_push_slice;
  logic           [ NUM_CORES-1:0]                 snp_push_last;
  core_snp_t      [ NUM_CORES-1:0]                 snp_push;
  delivery_t      [ NUM_CORES-1:0]                 rdata_delivery;
  delivery_t      [ NUM_CORES-1:0]                 rsp_delivery;
  logic           [ NUM_CORES-1:0]                 port_idle;
  logic                                            idle_q;
  logic                                            return_open_q;

  // core ports
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_port
    sol_ingress_port #(
        .CORE_ID(c)
    ) u_port (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .slices_i(cfg_i.slices),
        .init_done_i(init_done_i),
        .hold_i(hold_i),
        .idle_o(port_idle[c]),
        .core_req_valid_i(core_req_valid_i[c]),
        .core_req_ready_o(core_req_ready_o[c]),
        .core_req_i(core_req_i[c]),
        .core_wdata_valid_i(core_wdata_valid_i[c]),
        .core_wdata_ready_o(core_wdata_ready_o[c]),
        .core_wdata_i(core_wdata_i[c]),
        .core_snprsp_valid_i(core_snprsp_valid_i[c]),
        .core_snprsp_ready_o(core_snprsp_ready_o[c]),
        .core_snprsp_i(core_snprsp_i[c]),
        .core_rsp_valid_o(core_rsp_valid_o[c]),
        .core_rsp_ready_i(core_rsp_ready_i[c]),
        .core_rsp_o(core_rsp_o[c]),
        .core_rdata_valid_o(core_rdata_valid_o[c]),
        .core_rdata_ready_i(core_rdata_ready_i[c]),
        .core_rdata_o(core_rdata_o[c]),
        .core_snp_valid_o(core_snp_valid_o[c]),
        .core_snp_ready_i(core_snp_ready_i[c]),
        .core_snp_o(core_snp_o[c]),
        .read_open_i(read_open),
        .credit_open_i(credit_open),
        .req_valid_o(req_valid[c]),
        .req_o(req[c]),
        .req_taken_i(req_taken[c]),
        .wdata_valid_o(wdata_valid[c]),
        .wdata_o(wdata[c]),
        .wdata_taken_i(wdata_taken[c]),
        .snprsp_valid_o(snprsp_valid[c]),
        .snprsp_slice_o(snprsp_slice[c]),
        .snprsp_o(snprsp[c]),
        .snprsp_taken_i(snprsp_taken[c]),
        .rdata_room_o(rdata_room[c]),
        .rdata_reserve_i(rdata_reserve[c]),
        .rdata_cancel_i(rdata_cancel[c]),
        .rdata_push_valid_i(rdata_push_valid[c]),
        .rdata_push_i(
        '{slice: rdata_push_slice[c], last: rdata_push_last[c], msg: rdata_push[c]}
        ),
        .rsp_room_o(rsp_room[c]),
        .rsp_reserve_i(rsp_reserve[c]),
        .rsp_cancel_i(rsp_cancel[c]),
        .rsp_push_valid_i(rsp_push_valid[c]),
        .rsp_push_i('{slice: rsp_push_slice[c], msg: rsp_push[c]}),
        .snp_room_o(snp_room[c]),
        .snp_reserve_i(snp_reserve[c]),
        .snp_cancel_i(snp_cancel[c]),
        .snp_push_valid_i(snp_push_valid[c]),
        .snp_push_i(snp_push[c]),
        .rdata_delivery_o(rdata_delivery[c]),
        .rsp_delivery_o(rsp_delivery[c])
    );

    `SOL_ASSERT(rsp_single_piece, rsp_push_valid[c] |-> rsp_push_last[c], clk_i, rst_ni)
    `SOL_ASSERT(snp_single_piece, snp_push_valid[c] |-> snp_push_last[c], clk_i, rst_ni)
    `SOL_ASSERT(snp_tag_names_slice,
                snp_push_valid[c] |-> snp_push[c].tag.slice == snp_push_slice[c], clk_i, rst_ni)
  end

  // request, write data and snoop response crossbar
  sol_ingress_reqxbar u_reqxbar (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_open_o       (read_open),
      .credit_open_o     (credit_open),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .req_taken_o       (req_taken),
      .wdata_valid_i     (wdata_valid),
      .wdata_i           (wdata),
      .wdata_taken_o     (wdata_taken),
      .snprsp_valid_i    (snprsp_valid),
      .snprsp_slice_i    (snprsp_slice),
      .snprsp_i          (snprsp),
      .snprsp_taken_o    (snprsp_taken),
      .slc_req_valid_o   (slc_req_valid_o),
      .slc_req_o         (slc_req_o),
      .slc_credit_i      (slc_credit_i),
      .slc_evict_credit_i(slc_evict_credit_i),
      .slc_wdata_valid_o (slc_wdata_valid_o),
      .slc_wdata_o       (slc_wdata_o),
      .slc_snprsp_valid_o(slc_snprsp_valid_o),
      .slc_snprsp_o      (slc_snprsp_o)
  );

  // nothing queued and nothing in a crossbar register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= &port_idle && !(|slc_req_valid_o) && !(|slc_wdata_valid_o) &&
          !(|slc_snprsp_valid_o);
    end
  end

  assign idle_o = idle_q;

  // return crossbars
  // The crossbars see the end of initialization a cycle late, which removes the fanout of
  // init_done_i from the match. No slice offers before a request has been accepted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_open_q <= 1'b0;
    end else begin
      return_open_q <= init_done_i;
    end
  end

  sol_ingress_retxbar #(
      .T            (slc_rdata_t),
      .MESSAGE_BEATS(BEATS)
  ) u_rdata_xbar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (return_open_q),
      .offer_i     (slc_rdata_offer_i),
      .grant_o     (slc_rdata_grant_o),
      .valid_i     (slc_rdata_valid_i),
      .msg_i       (slc_rdata_i),
      .room_i      (rdata_room),
      .reserve_o   (rdata_reserve),
      .cancel_o    (rdata_cancel),
      .push_valid_o(rdata_push_valid),
      .push_slice_o(rdata_push_slice),
      .push_last_o (rdata_push_last),
      .push_o      (rdata_push)
  );

  sol_ingress_retxbar #(
      .T            (slc_rsp_t),
      .MESSAGE_BEATS(1)
  ) u_rsp_xbar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (return_open_q),
      .offer_i     (slc_rsp_offer_i),
      .grant_o     (slc_rsp_grant_o),
      .valid_i     (slc_rsp_valid_i),
      .msg_i       (slc_rsp_i),
      .room_i      (rsp_room),
      .reserve_o   (rsp_reserve),
      .cancel_o    (rsp_cancel),
      .push_valid_o(rsp_push_valid),
      .push_slice_o(rsp_push_slice),
      .push_last_o (rsp_push_last),
      .push_o      (rsp_push)
  );

  sol_ingress_retxbar #(
      .T            (core_snp_t),
      .MESSAGE_BEATS(1)
  ) u_snp_xbar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_i (return_open_q),
      .offer_i     (slc_snp_offer_i),
      .grant_o     (slc_snp_grant_o),
      .valid_i     (slc_snp_valid_i),
      .msg_i       (slc_snp_i),
      .room_i      (snp_room),
      .reserve_o   (snp_reserve),
      .cancel_o    (snp_cancel),
      .push_valid_o(snp_push_valid),
      .push_slice_o(snp_push_slice),
      .push_last_o (snp_push_last),
      .push_o      (snp_push)
  );

  // delivery reports, each a slice decode and a tracker decode
  delivery_t [2*NUM_CORES-1:0] delivery;

  assign delivery = {rsp_delivery, rdata_delivery};

  always_comb begin
    slc_deliver_o = '0;
    for (int unsigned d = 0; d < 2 * NUM_CORES; d++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (delivery[d].valid && delivery[d].slice == slice_id_t'(s)) begin
          slc_deliver_o[s] = slc_deliver_o[s] | TRACKERS'(64'(1) << delivery[d].tracker);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // responses handed over by each tracker and not yet delivered
  trk_vec_t [NUM_SLICES-1:0] handed_over;
  trk_vec_t [NUM_SLICES-1:0] outstanding_q;

  always_comb begin
    handed_over = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (slc_rsp_valid_i[s] && slc_rsp_i[s].tracker == trk_id_t'(t)) begin
          handed_over[s][t] = 1'b1;
        end
        if (slc_rdata_valid_i[s] && slc_rdata_i[s].beat.beat &&
            slc_rdata_i[s].tracker == trk_id_t'(t)) begin
          handed_over[s][t] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q & ~slc_deliver_o) | handed_over;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_deliver_check
    `SOL_ASSERT(delivery_of_sent_message, (slc_deliver_o[s] & ~outstanding_q[s]) == '0, clk_i,
                rst_ni)
    `SOL_ASSERT(one_message_per_tracker, (handed_over[s] & outstanding_q[s]) == '0, clk_i, rst_ni)
    `SOL_ASSERT(one_response_channel,
                !(slc_rsp_valid_i[s] && slc_rdata_valid_i[s] &&
                slc_rdata_i[s].beat.beat && slc_rsp_i[s].tracker == slc_rdata_i[s].tracker),
                clk_i, rst_ni)
  end
`endif

endmodule

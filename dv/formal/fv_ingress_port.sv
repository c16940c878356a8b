`include "sol_assert.svh"

// The harness counts the WriteBacks accepted and sent and the WriteBack beats accepted and sent
// by the port. Beats arrive in the order of the WriteBacks, so the first BEATS times the sent
// WriteBacks of the accepted beats belong to sent WriteBacks and the rest to unsent ones.
module fv_ingress_port
  import sol_pkg::*;
  import sol_ingress_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input slice_count_e                  slices_i,
    input logic                          init_done_i,
    input logic                          hold_i,
    input logic                          core_req_valid_i,
    input core_req_t                     core_req_i,
    input logic                          core_wdata_valid_i,
    input core_wdata_t                   core_wdata_i,
    input logic                          core_snprsp_valid_i,
    input core_snprsp_t                  core_snprsp_i,
    input logic         [NUM_SLICES-1:0] read_open_i,
    input logic         [NUM_SLICES-1:0] credit_open_i,
    input logic         [NUM_SLICES-1:0] req_taken_i,
    input logic                          wdata_taken_i,
    input logic                          snprsp_taken_i
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BUFFER_COUNT_W = $clog2(WB_BUFFER_DEPTH + 1);

  logic                                core_req_ready;
  logic                                core_wdata_ready;
  logic                                core_snprsp_ready;
  logic           [    NUM_SLICES-1:0] req_valid;
  slc_req_t       [    NUM_SLICES-1:0] req;
  logic                                wdata_valid;
  ingress_wdata_t                      wdata;
  logic                                snprsp_valid;

  logic                                accepted;
  logic                                sent;
  logic                                beat_in;
  logic                                beat_out;
  logic           [       COUNT_W-1:0] unsent_q;
  logic signed    [       COUNT_W-1:0] owed_q;
  logic           [       COUNT_W-1:0] sendable_q;
  logic           [       COUNT_W-1:0] held_model;
  logic           [BUFFER_COUNT_W-1:0] held;
  logic           [BUFFER_COUNT_W-1:0] buffer_count;
  logic           [               1:0] record_count;
  logic                                inputs_ok;
  logic                                held_ok;
  logic                                none_unsent_ok;
  logic                                order_ok;
  logic                                place_ok;

  sol_ingress_port #(
      .CORE_ID(0)
  ) u_port (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slices_i           (slices_i),
      .init_done_i        (init_done_i),
      .hold_i             (hold_i),
      .idle_o             (),
      .core_req_valid_i   (core_req_valid_i),
      .core_req_ready_o   (core_req_ready),
      .core_req_i         (core_req_i),
      .core_wdata_valid_i (core_wdata_valid_i),
      .core_wdata_ready_o (core_wdata_ready),
      .core_wdata_i       (core_wdata_i),
      .core_snprsp_valid_i(core_snprsp_valid_i),
      .core_snprsp_ready_o(core_snprsp_ready),
      .core_snprsp_i      (core_snprsp_i),
      .core_rsp_valid_o   (),
      .core_rsp_ready_i   (1'b1),
      .core_rsp_o         (),
      .core_rdata_valid_o (),
      .core_rdata_ready_i (1'b1),
      .core_rdata_o       (),
      .core_snp_valid_o   (),
      .core_snp_ready_i   (1'b1),
      .core_snp_o         (),
      .read_open_i        (read_open_i),
      .credit_open_i      (credit_open_i),
      .req_valid_o        (req_valid),
      .req_o              (req),
      .req_taken_i        (req_taken_i),
      .wdata_valid_o      (wdata_valid),
      .wdata_o            (wdata),
      .wdata_taken_i      (wdata_taken_i),
      .snprsp_valid_o     (snprsp_valid),
      .snprsp_slice_o     (),
      .snprsp_o           (),
      .snprsp_taken_i     (snprsp_taken_i),
      .rdata_room_o       (),
      .rdata_reserve_i    (1'b0),
      .rdata_cancel_i     (1'b0),
      .rdata_push_valid_i (1'b0),
      .rdata_push_i       ('0),
      .rsp_room_o         (),
      .rsp_reserve_i      (1'b0),
      .rsp_cancel_i       (1'b0),
      .rsp_push_valid_i   (1'b0),
      .rsp_push_i         ('0),
      .snp_room_o         (),
      .snp_reserve_i      (1'b0),
      .snp_cancel_i       (1'b0),
      .snp_push_valid_i   (1'b0),
      .snp_push_i         ('0),
      .rdata_delivery_o   (),
      .rsp_delivery_o     ()
  );

  assign held = u_port.held_q;
  assign buffer_count = u_port.buffer_count;
  assign record_count = u_port.record_count;

  // writebacks and their beats at both sides of the port
  assign accepted = core_req_valid_i && core_req_ready && core_req_i.op == REQ_WRITEBACK;
  assign beat_in = core_wdata_valid_i && core_wdata_ready && core_wdata_i.kind == WDATA_WRITEBACK;
  assign beat_out = wdata_taken_i && wdata.wdata.kind == WDATA_WRITEBACK;

  always_comb begin
    sent = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (req_taken_i[s] && req[s].op == REQ_WRITEBACK) sent = 1'b1;
    end
  end

  // owed_q is the accepted beats less BEATS per sent writeback, and sendable_q the beats
  // of writebacks sent in an earlier cycle that have not left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q   <= '0;
      owed_q     <= '0;
      sendable_q <= '0;
    end else begin
      unsent_q   <= unsent_q + COUNT_W'(accepted) - COUNT_W'(sent);
      owed_q     <= owed_q + COUNT_W'(beat_in) - (sent ? COUNT_W'(BEATS) : '0);
      sendable_q <= sendable_q + (sent ? COUNT_W'(BEATS) : '0) - COUNT_W'(beat_out);
    end
  end

  assign held_model = owed_q > 0 ? COUNT_W'(owed_q) : '0;

  // the slices take only what is offered
  assign inputs_ok = (req_taken_i & ~req_valid) == '0 && (!wdata_taken_i || wdata_valid) &&
      (!snprsp_taken_i || snprsp_valid);

  // checks
  assign held_ok = COUNT_W'(held) == held_model && held <= buffer_count;
  assign none_unsent_ok = unsent_q != '0 || held == '0;
  // the buffer holds the beats accepted and not sent, and a beat leaves a cycle after its
  // request at the earliest
  assign order_ok = COUNT_W'(buffer_count) == COUNT_W'(owed_q) + sendable_q && owed_q == $signed(
      COUNT_W'(BEATS * unsent_q)
  ) - $signed(
      COUNT_W'(BEATS * record_count)
  ) + $signed(
      COUNT_W'(u_port.wb_beat_q)
  ) && (!beat_out || sendable_q != '0);
  assign place_ok = !(core_wdata_valid_i && core_wdata_i.kind == WDATA_WRITEBACK &&
                      u_port.record_valid && !u_port.buffer_ready) || buffer_count > held;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assume (inputs_ok);
      assert (held_ok);
      assert (none_unsent_ok);
      assert (order_ok);
      assert (place_ok);
    end
  end
`else
  `SOL_ASSERT(fv_inputs, inputs_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_held_beats_of_unsent, held_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_no_held_beat_when_all_sent, none_unsent_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_beat_after_request, order_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_writeback_data_has_a_place, place_ok, clk_i, rst_ni)
`endif

endmodule

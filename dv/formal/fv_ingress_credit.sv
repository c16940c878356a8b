`include "sol_assert.svh"

// Each slice model starts with every tracker's credit owed and owes one more for each request
// it receives, in the pool the request spent. It returns credits at will, but only those it owes.
module fv_ingress_credit
  import sol_pkg::*;
  import sol_ingress_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic     [NUM_CORES-1:0][NUM_SLICES-1:0] req_valid_i,
    input slc_req_t [NUM_CORES-1:0][NUM_SLICES-1:0] req_i,
    input logic     [NUM_SLICES-1:0]                credit_i,
    input logic     [NUM_SLICES-1:0]                evict_credit_i
);

  localparam int unsigned COUNT_W = CREDIT_W + 2;

  logic        [      NUM_SLICES-1:0]                 read_open;
  logic        [      NUM_SLICES-1:0]                 credit_open;
  logic        [       NUM_CORES-1:0][NUM_SLICES-1:0] req_taken;
  logic        [       NUM_CORES-1:0]                 wdata_taken;
  logic        [       NUM_CORES-1:0]                 snprsp_taken;
  logic        [      NUM_SLICES-1:0]                 slc_req_valid;
  slc_req_t    [      NUM_SLICES-1:0]                 slc_req;
  logic        [      NUM_SLICES-1:0]                 slc_wdata_valid;
  slc_wdata_t  [      NUM_SLICES-1:0]                 slc_wdata;
  logic        [      NUM_SLICES-1:0]                 slc_snprsp_valid;
  slc_snprsp_t [      NUM_SLICES-1:0]                 slc_snprsp;

  logic        [      NUM_SLICES-1:0]                 sent;
  logic        [      NUM_SLICES-1:0]                 sent_read;
  logic        [      NUM_SLICES-1:0]                 sent_evict_pool;
  logic        [      NUM_SLICES-1:0]                 sent_evict_pool_q;
  logic        [NUM_SLICES-1:0][COUNT_W-1:0]          held_q;
  logic        [NUM_SLICES-1:0][COUNT_W-1:0]          owed_q;
  logic        [NUM_SLICES-1:0][COUNT_W-1:0]          evict_held_q;
  logic        [NUM_SLICES-1:0][COUNT_W-1:0]          evict_owed_q;
  logic        [NUM_SLICES-1:0][CREDIT_W-1:0]         counter;
  logic        [NUM_SLICES-1:0][EVICT_CREDIT_W-1:0]   evict_counter;
  logic                                               inputs_ok;
  logic                                               send_ok;
  logic                                               read_ok;
  logic                                               range_ok;
  logic                                               conserved_ok;

  sol_ingress_reqxbar u_xbar (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_open_o       (read_open),
      .credit_open_o     (credit_open),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_taken_o       (req_taken),
      .wdata_valid_i     ('0),
      .wdata_i           ('0),
      .wdata_taken_o     (wdata_taken),
      .snprsp_valid_i    ('0),
      .snprsp_slice_i    ('0),
      .snprsp_i          ('0),
      .snprsp_taken_o    (snprsp_taken),
      .slc_req_valid_o   (slc_req_valid),
      .slc_req_o         (slc_req),
      .slc_credit_i      (credit_i),
      .slc_evict_credit_i(evict_credit_i),
      .slc_wdata_valid_o (slc_wdata_valid),
      .slc_wdata_o       (slc_wdata),
      .slc_snprsp_valid_o(slc_snprsp_valid),
      .slc_snprsp_o      (slc_snprsp)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_counter
    assign counter[s] = u_xbar.gen_slice[s].credit_q;
    assign evict_counter[s] = u_xbar.gen_slice[s].evict_credit_q;
  end

  // requests taken per slice, an eviction spends an eviction credit while the slice has one
  always_comb begin
    sent      = '0;
    sent_read = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (req_taken[c][s]) begin
          sent[s] = 1'b1;
          if (!(req_i[c][s].op inside {REQ_EVICT, REQ_WRITEBACK})) sent_read[s] = 1'b1;
        end
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      sent_evict_pool[s] = sent[s] && !sent_read[s] && evict_held_q[s] != '0;
    end
  end

  // credits held by the ingress and owed by each slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q            <= '0;
      evict_held_q      <= '0;
      sent_evict_pool_q <= '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        owed_q[s]       <= COUNT_W'(GENERAL_TRACKERS);
        evict_owed_q[s] <= COUNT_W'(EVICT_TRACKERS);
      end
    end else begin
      sent_evict_pool_q <= sent_evict_pool;
      for (int s = 0; s < NUM_SLICES; s++) begin
        held_q[s] <= held_q[s] + COUNT_W'(credit_i[s]) -
            COUNT_W'(sent[s] && !sent_evict_pool[s]);
        owed_q[s] <= owed_q[s] + COUNT_W'(slc_req_valid[s] && !sent_evict_pool_q[s]) -
            COUNT_W'(credit_i[s]);
        evict_held_q[s] <= evict_held_q[s] + COUNT_W'(evict_credit_i[s]) -
            COUNT_W'(sent_evict_pool[s]);
        evict_owed_q[s] <= evict_owed_q[s] + COUNT_W'(slc_req_valid[s] && sent_evict_pool_q[s]) -
            COUNT_W'(evict_credit_i[s]);
      end
    end
  end

  // each port sends its own core, and reads only while the slice is open to them
  always_comb begin
    inputs_ok = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (req_valid_i[c][s] && req_i[c][s].core != core_id_t'(c)) inputs_ok = 1'b0;
        if (req_valid_i[c][s] && !(req_i[c][s].op inside {REQ_EVICT, REQ_WRITEBACK}) &&
            !read_open[s]) begin
          inputs_ok = 1'b0;
        end
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (credit_i[s] && owed_q[s] == '0) inputs_ok = 1'b0;
      if (evict_credit_i[s] && evict_owed_q[s] == '0) inputs_ok = 1'b0;
    end
  end

  // checks
  always_comb begin
    send_ok      = 1'b1;
    read_ok      = 1'b1;
    range_ok     = 1'b1;
    conserved_ok = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sent[s] && held_q[s] == '0 && !sent_evict_pool[s]) send_ok = 1'b0;
      if (slc_req_valid[s] && slc_req[s].evict_credit != sent_evict_pool_q[s]) send_ok = 1'b0;
      if (sent_read[s] && held_q[s] == '0) read_ok = 1'b0;
      if (held_q[s] > COUNT_W'(GENERAL_TRACKERS)) range_ok = 1'b0;
      if (evict_held_q[s] > COUNT_W'(EVICT_TRACKERS)) range_ok = 1'b0;
      if (COUNT_W'(counter[s]) != held_q[s]) range_ok = 1'b0;
      if (COUNT_W'(evict_counter[s]) != evict_held_q[s]) range_ok = 1'b0;
      if (credit_open[s] != (held_q[s] != '0 || evict_held_q[s] != '0) ||
          read_open[s] != (held_q[s] != '0)) begin
        range_ok = 1'b0;
      end
      if (held_q[s] + owed_q[s] + COUNT_W'(slc_req_valid[s] && !sent_evict_pool_q[s]) !=
          COUNT_W'(GENERAL_TRACKERS)) begin
        conserved_ok = 1'b0;
      end
      if (evict_held_q[s] + evict_owed_q[s] + COUNT_W'(slc_req_valid[s] && sent_evict_pool_q[s])
          != COUNT_W'(EVICT_TRACKERS)) begin
        conserved_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assume (inputs_ok);
      assert (send_ok);
      assert (read_ok);
      assert (range_ok);
      assert (conserved_ok);
    end
  end
`else
  `SOL_ASSERT(fv_inputs, inputs_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_send_with_credit, send_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_read_with_general_credit, read_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_credit_range, range_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_credit_conserved, conserved_ok, clk_i, rst_ni)
`endif

endmodule

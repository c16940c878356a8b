`include "sol_assert.svh"

module sol_ingress_reqxbar
  import sol_pkg::*;
  import sol_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // credit state per slice
    output logic [NUM_SLICES-1:0] read_open_o,
    output logic [NUM_SLICES-1:0] credit_open_o,

    // from the ports
    input  logic           [NUM_CORES-1:0][NUM_SLICES-1:0] req_valid_i,
    input  slc_req_t       [NUM_CORES-1:0][NUM_SLICES-1:0] req_i,
    output logic           [NUM_CORES-1:0][NUM_SLICES-1:0] req_taken_o,
    input  logic           [NUM_CORES-1:0]                 wdata_valid_i,
    input  ingress_wdata_t [NUM_CORES-1:0]                 wdata_i,
    output logic           [NUM_CORES-1:0]                 wdata_taken_o,
    input  logic           [NUM_CORES-1:0]                 snprsp_valid_i,
    input  slice_id_t      [NUM_CORES-1:0]                 snprsp_slice_i,
    input  slc_snprsp_t    [NUM_CORES-1:0]                 snprsp_i,
    output logic           [NUM_CORES-1:0]                 snprsp_taken_o,

    // to the slices
    output logic        [NUM_SLICES-1:0] slc_req_valid_o,
    output slc_req_t    [NUM_SLICES-1:0] slc_req_o,
    input  logic        [NUM_SLICES-1:0] slc_credit_i,
    input  logic        [NUM_SLICES-1:0] slc_evict_credit_i,
    output logic        [NUM_SLICES-1:0] slc_wdata_valid_o,
    output slc_wdata_t  [NUM_SLICES-1:0] slc_wdata_o,
    output logic        [NUM_SLICES-1:0] slc_snprsp_valid_o,
    output slc_snprsp_t [NUM_SLICES-1:0] slc_snprsp_o
);

  localparam logic [CREDIT_W-1:0] MAX_CREDITS = CREDIT_W'(GENERAL_TRACKERS);
  localparam logic [EVICT_CREDIT_W-1:0] MAX_EVICT_CREDITS = EVICT_CREDIT_W'(EVICT_TRACKERS);

  logic [NUM_SLICES-1:0][NUM_CORES-1:0] req_taken;
  logic [NUM_SLICES-1:0][NUM_CORES-1:0] wdata_taken;
  logic [NUM_SLICES-1:0][NUM_CORES-1:0] snprsp_taken;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
    logic                             has_credit;
    logic                             has_evict_credit;
    logic        [      CREDIT_W-1:0] credit_q;
    logic        [EVICT_CREDIT_W-1:0] evict_credit_q;
    logic        [     NUM_CORES-1:0] req_request;
    logic        [     NUM_CORES-1:0] req_eviction;
    logic                             req_send;
    logic                             use_evict_credit;
    core_id_t                         req_index;
    slc_req_t                         req_selected;
    logic        [     NUM_CORES-1:0] wdata_request;
    logic                             wdata_send;
    core_id_t                         wdata_index;
    slc_wdata_t                       wdata_selected;
    logic        [     NUM_CORES-1:0] snprsp_request;
    logic                             snprsp_send;
    core_id_t                         snprsp_index;
    slc_snprsp_t                      snprsp_selected;

    // credits
    // An eviction spends a credit of the eviction trackers while there is one and a general
    // credit otherwise. Reads spend general credits only.
    assign has_credit = credit_q != '0;
    assign has_evict_credit = evict_credit_q != '0;
    assign credit_open_o[s] = has_credit || has_evict_credit;
    assign read_open_o[s] = has_credit;
    assign use_evict_credit = |(req_taken[s] & req_eviction) && has_evict_credit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q       <= '0;
        evict_credit_q <= '0;
      end else begin
        credit_q <= credit_q + CREDIT_W'(slc_credit_i[s]) -
            CREDIT_W'(req_send && !use_evict_credit);
        evict_credit_q <= evict_credit_q + EVICT_CREDIT_W'(slc_evict_credit_i[s]) -
            EVICT_CREDIT_W'(use_evict_credit);
      end
    end

    // requests
    for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
      assign req_eviction[c] = req_i[c][s].op inside {REQ_EVICT, REQ_WRITEBACK};
      assign req_request[c] = req_valid_i[c][s] && (has_credit || has_evict_credit);
      assign wdata_request[c] = wdata_valid_i[c] && wdata_i[c].slice == slice_id_t'(s);
      assign snprsp_request[c] = snprsp_valid_i[c] && snprsp_slice_i[c] == slice_id_t'(s);
    end

    sol_rr_arb #(
        .N(NUM_CORES)
    ) u_req_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req_request),
        .advance_i  (1'b1),
        .gnt_o      (req_taken[s]),
        .gnt_idx_o  (req_index),
        .gnt_valid_o(req_send)
    );

    always_comb begin
      req_selected = '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (req_taken[s][c]) begin
          req_selected = req_i[c][s];
        end
      end
      req_selected.evict_credit = use_evict_credit;
    end

    // write data
    sol_rr_arb #(
        .N(NUM_CORES)
    ) u_wdata_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (wdata_request),
        .advance_i  (1'b1),
        .gnt_o      (wdata_taken[s]),
        .gnt_idx_o  (wdata_index),
        .gnt_valid_o(wdata_send)
    );

    always_comb begin
      wdata_selected = '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (wdata_taken[s][c]) begin
          wdata_selected = wdata_i[c].wdata;
        end
      end
    end

    // snoop responses
    sol_rr_arb #(
        .N(NUM_CORES)
    ) u_snprsp_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (snprsp_request),
        .advance_i  (1'b1),
        .gnt_o      (snprsp_taken[s]),
        .gnt_idx_o  (snprsp_index),
        .gnt_valid_o(snprsp_send)
    );

    always_comb begin
      snprsp_selected = '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (snprsp_taken[s][c]) begin
          snprsp_selected = snprsp_i[c];
        end
      end
    end

    // crossbar registers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slc_req_valid_o[s]    <= 1'b0;
        slc_wdata_valid_o[s]  <= 1'b0;
        slc_snprsp_valid_o[s] <= 1'b0;
      end else begin
        slc_req_valid_o[s]    <= req_send;
        slc_wdata_valid_o[s]  <= wdata_send;
        slc_snprsp_valid_o[s] <= snprsp_send;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_send) begin
        slc_req_o[s] <= req_selected;
      end
      if (wdata_send) begin
        slc_wdata_o[s] <= wdata_selected;
      end
      if (snprsp_send) begin
        slc_snprsp_o[s] <= snprsp_selected;
      end
    end

    `SOL_ASSERT_KNOWN(credit_known, slc_credit_i[s], clk_i, rst_ni)
    `SOL_ASSERT_KNOWN(evict_credit_known, slc_evict_credit_i[s], clk_i, rst_ni)
    `SOL_ASSERT(credit_in_range, credit_q <= MAX_CREDITS, clk_i, rst_ni)
    `SOL_ASSERT(evict_credit_in_range, evict_credit_q <= MAX_EVICT_CREDITS, clk_i, rst_ni)
    `SOL_ASSERT(credit_not_over,
                slc_credit_i[s] |-> credit_q != MAX_CREDITS || (req_send && !use_evict_credit),
                clk_i, rst_ni)
    `SOL_ASSERT(evict_credit_not_over,
                slc_evict_credit_i[s] |-> evict_credit_q != MAX_EVICT_CREDITS || use_evict_credit,
                clk_i, rst_ni)
    `SOL_ASSERT(send_needs_credit, req_send |-> use_evict_credit || has_credit, clk_i, rst_ni)
    `SOL_ASSERT(read_needs_general_credit,
                req_send && !(req_selected.op inside {REQ_EVICT, REQ_WRITEBACK}) |-> has_credit,
                clk_i, rst_ni)
    `SOL_ASSERT(eviction_prefers_own_credit,
                req_send && req_selected.op inside {REQ_EVICT, REQ_WRITEBACK} |->
                use_evict_credit == has_evict_credit,
                clk_i, rst_ni)
    `SOL_ASSERT(req_from_its_core, req_send |-> req_selected.core == req_index, clk_i, rst_ni)
    `SOL_ASSERT(wdata_from_its_core, wdata_send |-> wdata_selected.core == wdata_index, clk_i,
                rst_ni)
    `SOL_ASSERT(snprsp_from_its_core, snprsp_send |-> snprsp_selected.core == snprsp_index, clk_i,
                rst_ni)
    `SOL_ASSERT(one_req_per_slice, $onehot0(req_taken[s]), clk_i, rst_ni)
    `SOL_ASSERT(one_wdata_per_slice, $onehot0(wdata_taken[s]), clk_i, rst_ni)
    `SOL_ASSERT(one_snprsp_per_slice, $onehot0(snprsp_taken[s]), clk_i, rst_ni)
  end

  // grants back to the ports
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    always_comb begin
      wdata_taken_o[c]  = 1'b0;
      snprsp_taken_o[c] = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        req_taken_o[c][s] = req_taken[s][c];
        wdata_taken_o[c]  = wdata_taken_o[c] || wdata_taken[s][c];
        snprsp_taken_o[c] = snprsp_taken_o[c] || snprsp_taken[s][c];
      end
    end

    `SOL_ASSERT(req_taken_from_head, (req_taken_o[c] & ~req_valid_i[c]) == '0, clk_i, rst_ni)
  end

endmodule

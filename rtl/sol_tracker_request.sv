`include "sol_assert.svh"

module sol_tracker_request
  import sol_pkg::*;
  import sol_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // miss results and tracker lines
    input logic                   miss_valid_i,
    input trk_id_t                miss_tracker_i,
    input line_t   [TRACKERS-1:0] line_i,

    // fills
    input  trk_vec_t ar_req_i,
    output trk_vec_t ar_grant_o,
    output logic     ar_sent_o,
    output logic     ar_valid_o,
    output mem_ar_t  ar_o,
    input  logic     ar_ready_i,

    // snoops
    input  trk_vec_t                 snp_req_i,
    input  trk_snp_t  [TRACKERS-1:0] snp_i,
    output trk_vec_t                 snp_grant_o,
    output logic                     snp_req_valid_o,
    input  logic                     snp_req_ready_i,
    output snp_op_e                  snp_req_op_o,
    output line_t                    snp_req_line_o,
    output trk_id_t                  snp_req_tracker_o,
    output core_vec_t                snp_req_targets_o,

    // writeback entry releases
    input  trk_vec_t                       rel_req_i,
    input  mem_wb_release_t [TRACKERS-1:0] rel_i,
    output trk_vec_t                       rel_grant_o,
    output logic                           wb_release_valid_o,
    output mem_wb_release_t                wb_release_o
);

  trk_vec_t              ar_gnt;
  trk_id_t               ar_index;
  logic                  ar_any;
  logic                  ar_room;
  logic                  ar_bypass;
  logic                  ar_load;
  trk_id_t               ar_in_index;
  mem_ar_t               ar_in;
  logic            [1:0] ar_count;
  trk_vec_t              snp_gnt;
  trk_id_t               snp_index;
  logic                  snp_any;
  logic                  snp_load;
  logic                  snp_valid_q;
  snp_op_e               snp_op_q;
  line_t                 snp_line_q;
  trk_id_t               snp_tracker_q;
  core_vec_t             snp_targets_q;
  trk_vec_t              rel_gnt;
  trk_id_t               rel_index;
  logic                  rel_any;
  logic                  rel_valid_q;
  mem_wb_release_t       rel_q;

  // fill requests
  // A miss result goes straight into the queue when there is room, one cycle ahead of the
  // arbiter. The queue takes ar_ready_i off the arbiter.
  assign ar_bypass = miss_valid_i && ar_room;
  assign ar_load   = ar_room && !ar_bypass;
  assign ar_sent_o = ar_bypass;

  sol_rr_arb #(
      .N(TRACKERS)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ar_req_i),
      .advance_i  (ar_load),
      .gnt_o      (ar_gnt),
      .gnt_idx_o  (ar_index),
      .gnt_valid_o(ar_any)
  );

  assign ar_grant_o = ar_load ? ar_gnt : '0;
  assign ar_in_index = ar_bypass ? miss_tracker_i : ar_index;
  assign ar_in.tracker = ar_in_index;
  assign ar_in.line = line_i[ar_in_index];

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
      .req_i      (snp_req_i),
      .advance_i  (snp_load),
      .gnt_o      (snp_gnt),
      .gnt_idx_o  (snp_index),
      .gnt_valid_o(snp_any)
  );

  assign snp_grant_o = snp_load ? snp_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q   <= 1'b0;
      snp_op_q      <= SNP_INVALIDATE;
      snp_line_q    <= '0;
      snp_tracker_q <= '0;
      snp_targets_q <= '0;
    end else if (snp_load) begin
      snp_valid_q   <= snp_any;
      snp_op_q      <= snp_i[snp_index].op;
      snp_line_q    <= snp_i[snp_index].line;
      snp_tracker_q <= snp_index;
      snp_targets_q <= snp_i[snp_index].targets;
    end
  end

  assign snp_req_valid_o = snp_valid_q;
  assign snp_req_op_o = snp_op_q;
  assign snp_req_line_o = snp_line_q;
  assign snp_req_tracker_o = snp_tracker_q;
  assign snp_req_targets_o = snp_targets_q;

  // writeback entry releases
  sol_rr_arb #(
      .N(TRACKERS)
  ) u_rel_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rel_req_i),
      .advance_i  (1'b1),
      .gnt_o      (rel_gnt),
      .gnt_idx_o  (rel_index),
      .gnt_valid_o(rel_any)
  );

  assign rel_grant_o = rel_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_q       <= '0;
    end else begin
      rel_valid_q <= rel_any;
      rel_q       <= rel_i[rel_index];
    end
  end

  assign wb_release_valid_o = rel_valid_q;
  assign wb_release_o = rel_q;

  // assertions
  `SOL_ASSERT(ar_queue_valid, ar_valid_o == (ar_count != '0), clk_i, rst_ni)
  `SOL_ASSERT(ar_held, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o), clk_i, rst_ni)
  `SOL_ASSERT(snoop_held, snp_req_valid_o && !snp_req_ready_i |=> snp_req_valid_o && $stable
                          (snp_req_line_o) && $stable(snp_req_tracker_o), clk_i, rst_ni)
  `SOL_ASSERT(snoop_has_targets, snp_req_valid_o |-> |snp_req_targets_o, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_ingress_retxbar
  import sol_pkg::*;
#(
    parameter type T = logic [7:0],
    parameter int unsigned MESSAGE_BEATS = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // slices
    input  core_vec_t  [NUM_SLICES-1:0] offer_i,
    output slc_grant_t [NUM_SLICES-1:0] grant_o,
    input  logic       [NUM_SLICES-1:0] valid_i,
    input  T           [NUM_SLICES-1:0] msg_i,

    // core output queues
    input  logic      [NUM_CORES-1:0] room_i,
    output logic      [NUM_CORES-1:0] reserve_o,
    output logic      [NUM_CORES-1:0] cancel_o,
    output logic      [NUM_CORES-1:0] push_valid_o,
    output slice_id_t [NUM_CORES-1:0] push_slice_o,
    output logic      [NUM_CORES-1:0] push_last_o,
    output T          [NUM_CORES-1:0] push_o
);

  logic       [NUM_SLICES-1:0]                slice_free;
  logic       [ NUM_CORES-1:0]                core_free;
  logic       [NUM_SLICES-1:0][NUM_CORES-1:0] request;
  logic       [NUM_SLICES-1:0]                slice_matched;
  core_id_t   [NUM_SLICES-1:0]                slice_core;
  logic       [ NUM_CORES-1:0]                core_matched;
  slc_grant_t [NUM_SLICES-1:0]                grant_q;
  slc_grant_t [NUM_SLICES-1:0]                second_q;
  logic       [ NUM_CORES-1:0]                core_busy_q;
  logic       [NUM_SLICES-1:0]                arrive_valid_q;
  T           [NUM_SLICES-1:0]                arrive_msg_q;
  slc_grant_t [NUM_SLICES-1:0]                arrive_first_q;
  slc_grant_t [NUM_SLICES-1:0]                arrive_second_q;

  // a two-beat message keeps its slice and its core busy for the cycle after the grant
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice_free
    assign slice_free[s] = MESSAGE_BEATS == 1 || !grant_q[s].valid;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_free
    assign core_free[c] = room_i[c] && (MESSAGE_BEATS == 1 || !core_busy_q[c]);
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_request
    assign request[s] = init_done_i && slice_free[s] ? offer_i[s] & core_free : '0;
  end

  // match
  sol_ingress_match #(
      .SLICES(NUM_SLICES),
      .CORES (NUM_CORES)
  ) u_match (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .request_i      (request),
      .slice_matched_o(slice_matched),
      .slice_core_o   (slice_core),
      .core_matched_o (core_matched)
  );

  assign reserve_o = core_matched;

  // grant registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q     <= '0;
      core_busy_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        grant_q[s].valid <= slice_matched[s];
        grant_q[s].core  <= slice_matched[s] ? slice_core[s] : '0;
      end
      core_busy_q <= core_matched;
    end
  end

  assign grant_o = grant_q;

  if (MESSAGE_BEATS > 1) begin : gen_second
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        second_q <= '0;
      end else begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          second_q[s].valid <= grant_q[s].valid && valid_i[s];
          second_q[s].core  <= grant_q[s].core;
        end
      end
    end
  end else begin : gen_no_second
    assign second_q = '0;
  end

  // Messages are registered where they enter, with the grant they answer, because the
  // slice forms them from its trackers in the grant cycle. The output queues pass an entry
  // straight to the core when they are empty, so the register adds no cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_valid_q  <= '0;
      arrive_first_q  <= '0;
      arrive_second_q <= '0;
    end else begin
      arrive_valid_q  <= valid_i;
      arrive_first_q  <= grant_q;
      arrive_second_q <= second_q;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_arrive
    always_ff @(posedge clk_i) begin
      if (valid_i[s]) begin
        arrive_msg_q[s] <= msg_i[s];
      end
    end
  end

  // route each slice's message to the core it was granted for
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_route
    logic [NUM_SLICES-1:0] first_beat;
    logic [NUM_SLICES-1:0] second_beat;

    for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
      assign first_beat[s]  = arrive_first_q[s].valid && arrive_first_q[s].core == core_id_t'(c);
      assign second_beat[s] = arrive_second_q[s].valid && arrive_second_q[s].core == core_id_t'(c);
    end

    always_comb begin
      push_valid_o[c] = 1'b0;
      push_slice_o[c] = '0;
      push_last_o[c]  = 1'b0;
      push_o[c]       = '0;
      cancel_o[c]     = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (arrive_valid_q[s] && (first_beat[s] || second_beat[s])) begin
          push_valid_o[c] = 1'b1;
          push_slice_o[c] = slice_id_t'(s);
          push_last_o[c]  = MESSAGE_BEATS == 1 || second_beat[s];
          push_o[c]       = arrive_msg_q[s];
        end
        if (first_beat[s] && !arrive_valid_q[s]) begin
          cancel_o[c] = 1'b1;
        end
      end
    end

    `SOL_ASSERT(one_source_per_core, $onehot0((first_beat | second_beat) & arrive_valid_q), clk_i,
                rst_ni)
    `SOL_ASSERT(one_grant_per_core, $onehot0(first_beat), clk_i, rst_ni)
    if (MESSAGE_BEATS > 1) begin : gen_core_spacing
      `SOL_ASSERT(core_not_granted_twice_in_row, core_busy_q[c] |-> !core_matched[c], clk_i, rst_ni)
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_check
    `SOL_ASSERT_KNOWN(offer_known, offer_i[s], clk_i, rst_ni)
    `SOL_ASSERT_KNOWN(valid_known, valid_i[s], clk_i, rst_ni)
    `SOL_ASSERT(grant_had_offer, slice_matched[s] |-> offer_i[s][slice_core[s]], clk_i, rst_ni)
    `SOL_ASSERT(grant_after_init, slice_matched[s] |-> init_done_i, clk_i, rst_ni)
    `SOL_ASSERT(message_only_when_granted, valid_i[s] |-> grant_q[s].valid || second_q[s].valid,
                clk_i, rst_ni)
    `SOL_ASSERT(second_beat_follows, second_q[s].valid |-> valid_i[s], clk_i, rst_ni)
    if (MESSAGE_BEATS > 1) begin : gen_slice_spacing
      `SOL_ASSERT(slice_not_granted_twice_in_row, grant_q[s].valid |-> !slice_matched[s], clk_i,
                  rst_ni)
    end
  end

endmodule

`include "sol_assert.svh"

module sol_tracker_write
  import sol_pkg::*;
  import sol_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // tracker writes
    input  logic     [    TRACKERS-1:0][BEATS-1:0] wr_req_i,
    input  trk_wr_t  [    TRACKERS-1:0]            wr_i,
    output trk_vec_t                               wr_grant_o,
    output logic     [WRITE_STAGES-1:0]            wr_beat_o,
    output logic     [    TRACKERS-1:0]            wr_done_o,
    output logic     [    TRACKERS-1:0]            wr_done_beat_o,

    // line buffer read ports, one per stage
    output trk_id_t    [WRITE_STAGES-1:0] lbuf_index_o,
    output logic       [WRITE_STAGES-1:0] lbuf_beat_o,
    output logic       [WRITE_STAGES-1:0] lbuf_valid_o,
    input  beat_data_t [WRITE_STAGES-1:0] lbuf_data_i,
    input  poison_t    [WRITE_STAGES-1:0] lbuf_poison_i,

    // data array
    output logic     [BANKS-1:0] data_wr_valid_o,
    output data_wr_t [BANKS-1:0] data_wr_o,
    input  logic     [BANKS-1:0] data_wr_ready_i
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(WRITE_QUEUE + 1);

  logic        [       BANKS-1:0]                    wr_room;
  logic        [       BANKS-1:0]                    wr_queue_ready;
  trk_vec_t    [       BANKS-1:0]                    wr_to_bank;
  trk_vec_t                                          wr_first;
  trk_vec_t    [WRITE_STAGES-1:0]                    wr_stage_req;
  trk_vec_t    [WRITE_STAGES-1:0]                    wr_gnt;
  trk_id_t     [WRITE_STAGES-1:0]                    wr_index;
  logic        [WRITE_STAGES-1:0]                    wr_any;
  trk_wr_out_t [WRITE_STAGES-1:0]                    wr_in;
  logic        [       BANKS-1:0]                    wr_push_q;
  logic        [       BANKS-1:0]                    wr_push_d;
  trk_wr_out_t [       BANKS-1:0]                    wr_out;
  logic        [       BANKS-1:0]                    wr_done;
  logic        [       BANKS-1:0][QUEUE_COUNT_W-1:0] wr_count;

  function automatic logic [BANKS-1:0] stage_banks(int unsigned stage);
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      stage_banks[bank] = bank % WRITE_STAGES == stage;
    end
  endfunction

  // grants registered for the line buffer read of the next cycle
  logic    [WRITE_STAGES-1:0] read_valid_q;
  trk_id_t [WRITE_STAGES-1:0] read_tracker_q;
  logic    [WRITE_STAGES-1:0] read_beat_q;

  // array writes, beat 0 of a line first
  // Stage s takes the trackers whose write goes to an odd (s = 1) or even sub-bank and loads
  // the queue of that sub-bank, one queue per data array write port. A tracker competes only
  // while its queue has room, so a sub-bank held back by reads never stops the other one. The
  // tracker keeps its write pending until the data unit accepts it, so the line stays held
  // until the array has it.
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int t = 0; t < TRACKERS; t++) begin
        wr_to_bank[bank][t] = wr_i[t].set[BANK_W-1:0] == BANK_W'(bank);
      end
    end
    for (int t = 0; t < TRACKERS; t++) begin
      wr_first[t] = wr_req_i[t][0];
    end
  end

  // A grant reaches its queue one cycle later, so the room counts the push already granted
  // and leaves out the pop of this cycle. That keeps the write ready of the data unit off the
  // arbiter, and the third queue entry keeps one beat per cycle going into a draining queue.
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      wr_room[bank] = 32'(wr_count[bank]) + 32'(wr_push_q[bank]) < WRITE_QUEUE;
    end
  end

  always_comb begin
    for (int unsigned stage = 0; stage < WRITE_STAGES; stage++) begin
      for (int t = 0; t < TRACKERS; t++) begin
        wr_stage_req[stage][t] = |wr_req_i[t] && wr_i[t].set[0] == 1'(stage) &&
            wr_room[wr_i[t].set[BANK_W-1:0]];
      end
    end
  end

  for (genvar stage = 0; stage < WRITE_STAGES; stage++) begin : gen_write_stage
    sol_rr_arb #(
        .N(TRACKERS)
    ) u_wr_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (wr_stage_req[stage]),
        .advance_i  (1'b1),
        .gnt_o      (wr_gnt[stage]),
        .gnt_idx_o  (wr_index[stage]),
        .gnt_valid_o(wr_any[stage])
    );

    assign wr_beat_o[stage] = (wr_gnt[stage] & wr_first) == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q[stage]   <= 1'b0;
        read_tracker_q[stage] <= '0;
        read_beat_q[stage]    <= 1'b0;
      end else begin
        read_valid_q[stage]   <= wr_any[stage];
        read_tracker_q[stage] <= wr_index[stage];
        read_beat_q[stage]    <= wr_beat_o[stage];
      end
    end

    // line buffer read in the cycle after the grant
    assign lbuf_index_o[stage] = read_tracker_q[stage];
    assign lbuf_beat_o[stage] = read_beat_q[stage];
    assign lbuf_valid_o[stage] = read_valid_q[stage];

    assign wr_in[stage].tracker = read_tracker_q[stage];
    assign wr_in[stage].wr.set = wr_i[read_tracker_q[stage]].set;
    assign wr_in[stage].wr.way = wr_i[read_tracker_q[stage]].way;
    assign wr_in[stage].wr.beat = read_beat_q[stage];
    assign wr_in[stage].wr.data = lbuf_data_i[stage];
    assign wr_in[stage].wr.poison = lbuf_poison_i[stage];
  end

  always_comb begin
    wr_grant_o = '0;
    for (int unsigned stage = 0; stage < WRITE_STAGES; stage++) begin
      wr_grant_o |= wr_gnt[stage];
    end
  end

  // the sub-bank of each grant, taken one-hot from the granted tracker
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      wr_push_d[bank] = (wr_gnt[bank%WRITE_STAGES] & wr_to_bank[bank]) != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_push_q <= '0;
    end else begin
      wr_push_q <= wr_push_d;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_write_queue
    sol_fifo #(
        .T    (trk_wr_out_t),
        .DEPTH(WRITE_QUEUE)
    ) u_wr_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_push_q[bank]),
        .in_ready_o (wr_queue_ready[bank]),
        .in_data_i  (wr_in[bank%WRITE_STAGES]),
        .out_valid_o(data_wr_valid_o[bank]),
        .out_ready_i(data_wr_ready_i[bank]),
        .out_data_o (wr_out[bank]),
        .count_o    (wr_count[bank])
    );

    assign wr_done[bank]   = data_wr_valid_o[bank] && data_wr_ready_i[bank];
    assign data_wr_o[bank] = wr_out[bank].wr;
  end

  // accepted writes back to their trackers, at most one per tracker
  always_comb begin
    wr_done_o = '0;
    wr_done_beat_o = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (wr_done[bank]) begin
        wr_done_o[wr_out[bank].tracker] = 1'b1;
        wr_done_beat_o[wr_out[bank].tracker] = wr_out[bank].wr.beat;
      end
    end
  end

  // assertions
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_write_check
    `SOL_ASSERT(write_queue_valid, data_wr_valid_o[bank] == (wr_count[bank] != '0), clk_i, rst_ni)
    `SOL_ASSERT(write_to_own_bank,
                data_wr_valid_o[bank] |-> data_wr_o[bank].set[BANK_W-1:0] == BANK_W'(bank), clk_i,
                rst_ni)
    `SOL_ASSERT(write_held,
                data_wr_valid_o[bank] && !data_wr_ready_i[bank] |=> data_wr_valid_o
                [bank] && $stable(
                    data_wr_o[bank]
                ),
                clk_i, rst_ni)
    for (genvar other = bank + 1; other < BANKS; other++) begin : gen_pair
      `SOL_ASSERT(
          one_done_per_tracker,
          !(wr_done[bank] && wr_done[other] && wr_out[bank].tracker == wr_out[other].tracker),
          clk_i, rst_ni)
    end
  end
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_push_check
    `SOL_ASSERT(write_push_has_slot, wr_push_q[bank] |-> wr_queue_ready[bank], clk_i, rst_ni)
    `SOL_ASSERT(write_push_from_stage,
                wr_push_q[bank] |-> read_valid_q[bank%WRITE_STAGES] &&
                wr_in[bank%WRITE_STAGES].wr.set[BANK_W-1:0] == BANK_W'(bank),
                clk_i, rst_ni)
  end
  for (genvar stage = 0; stage < WRITE_STAGES; stage++) begin : gen_read_check
    `SOL_ASSERT(write_read_pushed, read_valid_q[stage] |-> $onehot(wr_push_q & stage_banks(stage)),
                clk_i, rst_ni)
  end
  `SOL_ASSERT(write_stages_apart, (wr_gnt[0] & wr_gnt[1]) == '0, clk_i, rst_ni)
  `SOL_COVER(two_write_stages, wr_any == '1, clk_i, rst_ni)

endmodule

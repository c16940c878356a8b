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
    input  beat_data_t [WRITE_STAGES-1:0] lbuf_data_i,
    input  poison_t    [WRITE_STAGES-1:0] lbuf_poison_i,

    // data array
    output logic     [BANKS-1:0] data_wr_valid_o,
    output data_wr_t [BANKS-1:0] data_wr_o,
    input  logic     [BANKS-1:0] data_wr_ready_i,

    // writeback entries, taken in every cycle
    output logic        mem_valid_o,
    output mem_wbdata_t mem_o
);

  logic        [       BANKS-1:0]      wr_room;
  trk_vec_t    [WRITE_STAGES-1:0]      wr_stage_req;
  trk_vec_t    [WRITE_STAGES-1:0]      wr_gnt;
  trk_id_t     [WRITE_STAGES-1:0]      wr_index;
  logic        [WRITE_STAGES-1:0]      wr_any;
  trk_wr_out_t [WRITE_STAGES-1:0]      wr_in;
  logic        [       BANKS-1:0]      wr_push;
  trk_wr_out_t [       BANKS-1:0]      wr_out;
  logic        [       BANKS-1:0]      wr_done;
  logic        [       BANKS-1:0][1:0] wr_count;
  logic                                mem_push;
  logic                                mem_valid_q;
  trk_mem_out_t                        mem_q;

  // array writes, beat 0 of a line first
  // Stage s takes the trackers whose write goes to an odd (s = 1) or even sub-bank and loads
  // the queue of that sub-bank, one queue per data array write port. A tracker competes only
  // while its queue has room, so a sub-bank held back by reads never stops the other one. The
  // tracker keeps its write pending until the data unit accepts it, so the line stays held
  // until the array has it.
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

    assign wr_beat_o[stage] = !wr_req_i[wr_index[stage]][0];
    assign lbuf_index_o[stage] = wr_index[stage];
    assign lbuf_beat_o[stage] = wr_beat_o[stage];

    assign wr_in[stage].tracker = wr_index[stage];
    assign wr_in[stage].wr.set = wr_i[wr_index[stage]].set;
    assign wr_in[stage].wr.way = wr_i[wr_index[stage]].way;
    assign wr_in[stage].wr.beat = wr_beat_o[stage];
    assign wr_in[stage].wr.data = lbuf_data_i[stage];
    assign wr_in[stage].wr.poison = lbuf_poison_i[stage];
  end

  always_comb begin
    wr_grant_o = '0;
    for (int unsigned stage = 0; stage < WRITE_STAGES; stage++) begin
      wr_grant_o |= wr_gnt[stage];
    end
  end

  // a beat for memory has set 0, so only the queue of sub-bank 0 has to skip it
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_write_queue
    assign wr_push[bank] = wr_any[bank%WRITE_STAGES] && !(bank == 0 && mem_push) &&
        wr_in[bank%WRITE_STAGES].wr.set[BANK_W-1:0] == BANK_W'(bank);

    sol_fifo #(
        .T    (trk_wr_out_t),
        .DEPTH(WRITE_QUEUE)
    ) u_wr_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (wr_push[bank]),
        .in_ready_o (wr_room[bank]),
        .in_data_i  (wr_in[bank%WRITE_STAGES]),
        .out_valid_o(data_wr_valid_o[bank]),
        .out_ready_i(data_wr_ready_i[bank]),
        .out_data_o (wr_out[bank]),
        .count_o    (wr_count[bank])
    );

    assign wr_done[bank]   = data_wr_valid_o[bank] && data_wr_ready_i[bank];
    assign data_wr_o[bank] = wr_out[bank].wr;
  end

  // Beats for writeback entries come with set 0 through the even stage and compete there as
  // writes to sub-bank 0. They leave from a register in the next cycle on a lane of their own,
  // which takes a beat in every cycle, so the requests of the stage gain no term.
  assign mem_push = wr_any[0] && wr_i[wr_index[0]].mem;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q <= 1'b0;
    end else begin
      mem_valid_q <= mem_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_push) begin
      mem_q.tracker     <= wr_index[0];
      mem_q.beat.entry  <= wr_i[wr_index[0]].wb_entry;
      mem_q.beat.beat   <= wr_beat_o[0];
      mem_q.beat.data   <= lbuf_data_i[0];
      mem_q.beat.poison <= lbuf_poison_i[0];
    end
  end

  assign mem_valid_o = mem_valid_q;
  assign mem_o = mem_q.beat;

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
    if (mem_valid_q) begin
      wr_done_o[mem_q.tracker] = 1'b1;
      wr_done_beat_o[mem_q.tracker] = mem_q.beat.beat;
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
  `SOL_ASSERT(write_stages_apart, (wr_gnt[0] & wr_gnt[1]) == '0, clk_i, rst_ni)
  `SOL_ASSERT(memory_beats_even, wr_any[1] |-> !wr_i[wr_index[1]].mem, clk_i, rst_ni)
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_memory_check
    `SOL_ASSERT(one_done_with_memory,
                !(wr_done[bank] && mem_valid_q && wr_out[bank].tracker == mem_q.tracker), clk_i, rst_ni)
  end
  `SOL_COVER(two_write_stages, wr_any == '1, clk_i, rst_ni)

endmodule

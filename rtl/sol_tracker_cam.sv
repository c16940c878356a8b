`include "sol_assert.svh"

module sol_tracker_cam
  import sol_pkg::*;
  import sol_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // tracker lines
    input trk_vec_t                busy_i,
    input line_t    [TRACKERS-1:0] line_i,
    input core_id_t [TRACKERS-1:0] core_i,
    input trk_vec_t                sec_valid_i,
    input line_t    [TRACKERS-1:0] sec_line_i,
    input sec_set_t                sec_set_i,
    input trk_vec_t                free_i,
    input trk_vec_t                sec_drop_i,

    // allocation
    input  logic     arrive_valid_i,
    input  line_t    arrive_line_i,
    input  logic     alloc_valid_i,
    input  trk_id_t  alloc_index_i,
    input  line_t    alloc_line_i,
    input  logic     alloc_wb_i,
    input  core_id_t alloc_core_i,
    output trk_vec_t start_o,
    output trk_vec_t pending_o,

    // lines on their way to memory or held by relocation slots
    input mem_line_t [ HELD_LINES-1:0] mem_lines_i,
    input mem_line_t [RELOC_SLOTS-1:0] slot_lines_i,
    input logic                        hand_valid_i,
    input line_t                       hand_line_i,

    // victim check of the tag pipeline
    input  logic        cam_valid_i,
    input  line_t [1:0] cam_line_i,
    input  logic  [1:0] cam_line_valid_i,
    output logic        cam_hit_o,

    // writeback data
    input  logic     wb_valid_i,
    input  core_id_t wb_core_i,
    input  trk_vec_t wb_lacking_i,
    output trk_vec_t wb_match_o
);

  // wait chains
  trk_vec_t                                   wait_line_q;
  trk_vec_t                                   wait_line_d;
  trk_vec_t                                   wait_mem_q;
  trk_vec_t                                   wait_mem_d;
  trk_id_t   [  TRACKERS-1:0]                 pred_q;
  trk_id_t   [  TRACKERS-1:0]                 pred_d;
  trk_vec_t                                   pred_sec_q;
  trk_vec_t                                   pred_sec_d;
  trk_vec_t                                   tail_q;
  trk_vec_t                                   tail_d;
  trk_vec_t                                   sec_tail_q;
  trk_vec_t                                   sec_tail_d;

  // age order, older_q[i][j] is set when tracker i was allocated before tracker j
  trk_vec_t  [  TRACKERS-1:0]                 older_q;
  trk_vec_t  [  TRACKERS-1:0]                 older_d;

  // line compare of the request in the allocation stage
  trk_vec_t                                   prim_hit;
  trk_vec_t                                   sec_hit;
  trk_vec_t                                   take_hit;
  logic                                       alloc_mem_match;
  logic                                       alloc_fast;

  // decision stage, one cycle after allocation
  logic                                       decide_valid_q;
  trk_id_t                                    decide_index_q;
  line_t                                      decide_line_q;
  trk_vec_t                                   prim_match_q;
  trk_vec_t                                   sec_match_q;
  logic                                       mem_match_q;
  trk_vec_t                                   pending_q;
  trk_vec_t                                   pending_d;
  trk_vec_t                                   decided;
  trk_vec_t                                   prim_tail;
  trk_vec_t                                   sec_tail;
  trk_vec_t                                   pred_cand;
  trk_id_t                                    pred_index;
  logic                                       decide_mem_match;
  trk_vec_t                                   released;

  trk_vec_t                                   recheck_req;
  trk_vec_t                                   recheck_gnt;
  // only the grant vector of the recheck is used
  /* verilator lint_off UNUSEDSIGNAL */
  trk_id_t                                    recheck_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       recheck_valid;
  logic                                       recheck_mem_match;

  trk_vec_t                                   wb_cand;
  trk_vec_t                                   wb_oldest;
  logic                                       wb_alloc_cand;

  // compares, one match module per key
  mem_line_t [2*TRACKERS-1:0]                 tracker_lines;
  logic      [2*TRACKERS-1:0]                 alloc_hit;
  logic      [           1:0][2*TRACKERS-1:0] victim_hit;
  logic      [HELD_LINES-1:0]                 alloc_held_hit;
  logic      [HELD_LINES-1:0]                 recheck_held_hit;
  line_t                                      recheck_line;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      tracker_lines[t].valid          = busy_i[t];
      tracker_lines[t].line           = line_i[t];
      tracker_lines[TRACKERS+t].valid = sec_valid_i[t];
      tracker_lines[TRACKERS+t].line  = sec_line_i[t];
    end
  end

  sol_tracker_cam_match #(
      .ENTRIES(2 * TRACKERS)
  ) u_alloc_match (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .lines_i(tracker_lines),
      .key_i  (alloc_line_i),
      .hit_o  (alloc_hit)
  );

  for (genvar i = 0; i < 2; i++) begin : gen_victim
    sol_tracker_cam_match #(
        .ENTRIES(2 * TRACKERS)
    ) u_victim_match (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .lines_i(tracker_lines),
        .key_i  (cam_line_i[i]),
        .hit_o  (victim_hit[i])
    );
  end

  sol_tracker_cam_match #(
      .ENTRIES(HELD_LINES)
  ) u_alloc_held_match (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .lines_i(mem_lines_i),
      .key_i  (alloc_line_i),
      .hit_o  (alloc_held_hit)
  );

  sol_tracker_cam_match #(
      .ENTRIES(HELD_LINES)
  ) u_recheck_held_match (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .lines_i(mem_lines_i),
      .key_i  (recheck_line),
      .hit_o  (recheck_held_hit)
  );

  // line compare in the allocation stage
  // A request that matches nothing starts at once. Any match, even with a tracker that frees
  // in this cycle, defers the decision to the next cycle, which keeps free_i and sec_drop_i
  // off the start path.
  always_comb begin
    prim_hit = alloc_hit[TRACKERS-1:0];
    sec_hit = alloc_hit[2*TRACKERS-1:TRACKERS];
    take_hit = '0;
    take_hit[sec_set_i.tracker] = sec_set_i.valid && sec_set_i.line == alloc_line_i;
  end

  // a line handed to a slot in this cycle shows in the slot's line from the next
  assign alloc_mem_match = |alloc_held_hit || (hand_valid_i && hand_line_i == alloc_line_i);
  assign alloc_fast = !(|prim_hit || |sec_hit || |take_hit || alloc_mem_match);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_valid_q <= 1'b0;
      decide_index_q <= '0;
      decide_line_q  <= '0;
      prim_match_q   <= '0;
      sec_match_q    <= '0;
      mem_match_q    <= 1'b0;
    end else begin
      decide_valid_q <= alloc_valid_i && !alloc_fast;
      decide_index_q <= alloc_index_i;
      decide_line_q  <= alloc_line_i;
      prim_match_q   <= prim_hit & ~free_i;
      sec_match_q    <= sec_hit & ~sec_drop_i | take_hit;
      mem_match_q    <= alloc_mem_match;
    end
  end

  // predecessor pick in the decision stage
  // A tracker allocated in the previous cycle on the same line was busy in the compare and is
  // the tail by now. A tracker freed in the previous cycle is masked by busy_i, since its
  // index can be allocated again.
  always_comb begin
    decided = '0;
    decided[decide_index_q] = decide_valid_q;
    prim_tail = prim_match_q & tail_q & busy_i & ~free_i;
    sec_tail = sec_match_q & sec_tail_q & busy_i & ~sec_drop_i;
    if (sec_set_i.valid && sec_set_i.line == decide_line_q) begin
      sec_tail[sec_set_i.tracker] = 1'b1;
    end
    pred_cand  = decide_valid_q ? prim_tail | sec_tail : '0;
    pred_index = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (pred_cand[t]) begin
        pred_index = trk_id_t'(t);
      end
    end
  end

  assign decide_mem_match = mem_match_q || (hand_valid_i && hand_line_i == decide_line_q);

  // a waiter leaves its chain when the line it waits for is given up
  always_comb begin
    for (int w = 0; w < TRACKERS; w++) begin
      released[w] = wait_line_q[w] && !pending_q[w] &&
          (pred_sec_q[w] ? sec_drop_i[pred_q[w]] : free_i[pred_q[w]]);
    end
  end

  // released waiters and memory waiters compare with the memory lines, one per cycle
  assign recheck_req = wait_mem_q & ~pending_q;
  assign pending_o   = pending_q;

  sol_rr_arb #(
      .N(TRACKERS)
  ) u_recheck_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (recheck_req),
      .advance_i  (1'b1),
      .gnt_o      (recheck_gnt),
      .gnt_idx_o  (recheck_index),
      .gnt_valid_o(recheck_valid)
  );

  // the recheck key is selected by the one-hot grant, not by its index
  always_comb begin
    recheck_line = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      recheck_line |= recheck_gnt[t] ? line_i[t] : '0;
    end
  end

  assign recheck_mem_match = |recheck_held_hit || (hand_valid_i && hand_line_i == recheck_line);

  always_comb begin
    wait_line_d = wait_line_q & ~released;
    wait_mem_d  = wait_mem_q | released;
    pred_d      = pred_q;
    pred_sec_d  = pred_sec_q;
    tail_d      = tail_q;
    sec_tail_d  = sec_tail_q;
    start_o     = '0;
    pending_d   = pending_q & ~decided;

    if (recheck_valid && !recheck_mem_match) begin
      wait_mem_d = wait_mem_d & ~recheck_gnt;
      start_o    = recheck_gnt;
    end

    if (sec_set_i.valid) begin
      sec_tail_d[sec_set_i.tracker] = 1'b1;
    end

    if (alloc_valid_i) begin
      tail_d[alloc_index_i]      = 1'b1;
      sec_tail_d[alloc_index_i]  = 1'b0;
      wait_line_d[alloc_index_i] = 1'b0;
      wait_mem_d[alloc_index_i]  = 1'b0;
      start_o[alloc_index_i]     = alloc_fast;
      pending_d[alloc_index_i]   = !alloc_fast;
    end

    if (decide_valid_q) begin
      if (|pred_cand) begin
        wait_line_d[decide_index_q] = 1'b1;
        pred_d[decide_index_q]      = pred_index;
        pred_sec_d[decide_index_q]  = |sec_tail;
        if (|sec_tail) begin
          sec_tail_d[pred_index] = 1'b0;
        end else begin
          tail_d[pred_index] = 1'b0;
        end
      end else if (decide_mem_match) begin
        wait_mem_d[decide_index_q] = 1'b1;
      end else begin
        start_o[decide_index_q] = 1'b1;
      end
    end
  end

  // age order
  always_comb begin
    older_d = older_q;
    if (alloc_valid_i) begin
      for (int t = 0; t < TRACKERS; t++) begin
        older_d[t][alloc_index_i] = busy_i[t];
      end
      older_d[alloc_index_i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_line_q <= '0;
      wait_mem_q  <= '0;
      pred_q      <= '0;
      pred_sec_q  <= '0;
      tail_q      <= '0;
      sec_tail_q  <= '0;
      pending_q   <= '0;
      older_q     <= '0;
    end else begin
      wait_line_q <= wait_line_d;
      wait_mem_q  <= wait_mem_d;
      pred_q      <= pred_d;
      pred_sec_q  <= pred_sec_d;
      tail_q      <= tail_d;
      sec_tail_q  <= sec_tail_d;
      pending_q   <= pending_d;
      older_q     <= older_d;
    end
  end

  // victim check, every tracker including waiters and the requests not yet allocated
  always_comb begin
    cam_hit_o = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (cam_valid_i && cam_line_valid_i[i]) begin
        cam_hit_o |= |victim_hit[i];
        cam_hit_o |= sec_set_i.valid && sec_set_i.line == cam_line_i[i];
        cam_hit_o |= alloc_valid_i && alloc_line_i == cam_line_i[i];
        cam_hit_o |= arrive_valid_i && arrive_line_i == cam_line_i[i];
        cam_hit_o |= hand_valid_i && hand_line_i == cam_line_i[i];
        for (int k = 0; k < RELOC_SLOTS; k++) begin
          cam_hit_o |= slot_lines_i[k].valid && slot_lines_i[k].line == cam_line_i[i];
        end
      end
    end
  end

  // writeback beats go to the oldest writeback of their core that still lacks data
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      wb_cand[t] = wb_lacking_i[t] && core_i[t] == wb_core_i;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      wb_oldest[t] = 1'b1;
      for (int j = 0; j < TRACKERS; j++) begin
        if (wb_cand[j] && older_q[j][t]) begin
          wb_oldest[t] = 1'b0;
        end
      end
    end
    wb_alloc_cand = alloc_valid_i && alloc_wb_i && alloc_core_i == wb_core_i;
    wb_match_o = '0;
    if (wb_valid_i) begin
      if (|wb_cand) begin
        wb_match_o = wb_cand & wb_oldest;
      end else if (wb_alloc_cand) begin
        wb_match_o[alloc_index_i] = 1'b1;
      end
    end
  end

  // assertions
  `SOL_ASSERT(one_predecessor, $onehot0(pred_cand), clk_i, rst_ni)
  `SOL_ASSERT(recheck_key_onehot, $onehot0(recheck_gnt) && recheck_valid == |recheck_gnt, clk_i,
              rst_ni)
  `SOL_ASSERT(alloc_into_free, alloc_valid_i |-> !busy_i[alloc_index_i], clk_i, rst_ni)
  `SOL_ASSERT(waiters_are_busy, ((wait_line_q | wait_mem_q) & ~busy_i) == '0, clk_i, rst_ni)
  `SOL_ASSERT(wait_one_kind, (wait_line_q & wait_mem_q) == '0, clk_i, rst_ni)
  `SOL_ASSERT(writeback_beat_matched, wb_valid_i |-> $onehot(wb_match_o), clk_i, rst_ni)
  `SOL_ASSERT(pending_is_busy, decide_valid_q |-> busy_i[decide_index_q], clk_i, rst_ni)
  `SOL_ASSERT(pending_is_decided, pending_q == decided, clk_i, rst_ni)
  `SOL_ASSERT(pending_waits_for_nothing, (pending_q & (wait_line_q | wait_mem_q)) == '0, clk_i,
              rst_ni)
  `SOL_ASSERT(pending_not_allocated,
              !(alloc_valid_i && decide_valid_q && alloc_index_i == decide_index_q), clk_i, rst_ni)

  for (genvar w = 0; w < TRACKERS; w++) begin : gen_check
    `SOL_ASSERT(predecessor_holds_line,
                wait_line_q[w] |-> busy_i[pred_q[w]] &&
                (pred_sec_q[w] ? sec_valid_i[pred_q[w]] &&
                 sec_line_i[pred_q[w]] == line_i[w] :
                 line_i[pred_q[w]] == line_i[w]),
                clk_i, rst_ni)
    `SOL_ASSERT(no_wait_on_self, wait_line_q[w] |-> pred_q[w] != trk_id_t'(w), clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  // exactly one tracker works on a line, the others wait in its chain
  trk_vec_t active;
  trk_vec_t line_shared;

  assign active = busy_i & ~wait_line_q & ~wait_mem_q & ~pending_q;

  always_comb begin
    line_shared = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      for (int j = 0; j < TRACKERS; j++) begin
        if (j != t && active[t] && active[j]) begin
          if (line_i[t] == line_i[j] ||
              (sec_valid_i[j] && sec_line_i[j] == line_i[t]) ||
              (sec_valid_i[t] && sec_valid_i[j] && sec_line_i[t] == sec_line_i[j])) begin
            line_shared[t] = 1'b1;
          end
        end
      end
    end
  end

  `SOL_ASSERT(one_tracker_per_line, line_shared == '0, clk_i, rst_ni)

  // a result that hands out a line was checked against the request before its allocation,
  // so it never names the line of a tracker started in the previous cycle
  logic  fast_valid_q;
  line_t fast_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_valid_q <= 1'b0;
      fast_line_q  <= '0;
    end else begin
      fast_valid_q <= alloc_valid_i && alloc_fast;
      fast_line_q  <= alloc_line_i;
    end
  end

  `SOL_ASSERT(
      no_take_after_fast_start,
      fast_valid_q |-> !(sec_set_i.valid && sec_set_i.line == fast_line_q) && !(hand_valid_i && hand_line_i == fast_line_q),
      clk_i, rst_ni)
`endif

endmodule

`include "sol_assert.svh"

module sol_tagpipe_issue
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                           enable_i,
    input incl_policy_e                   incl_i,
    input logic         [RELOC_SLOTS-1:0] move_valid_i,
    input tp_op_t       [RELOC_SLOTS-1:0] move_i,
    input logic         [   TRACKERS-1:0] op_valid_i,
    input tp_op_t       [   TRACKERS-1:0] op_i,
    input logic         [      BANKS-1:0] data_wr_wait_i,
    input data_room_t                     data_rd_free_i,
    input logic         [         WB_W:0] wb_free_i,
    input logic                           walk_valid_i,
    input tp_op_t                         walk_i,
    input logic                           walk_urgent_i,

    output logic   [RELOC_SLOTS-1:0] move_grant_o,
    output logic   [   TRACKERS-1:0] grant_o,
    output logic                     walk_grant_o,
    output logic                     grant_valid_o,
    output tp_op_t                   grant_op_o,
    output logic                     grant_spend_o
);

  // issue history, index k holds the operation granted k cycles ago
  localparam int unsigned HISTORY = 5;

  typedef struct packed {
    logic     valid;
    dir_set_t dir_set;
    logic     read;
    logic     reserve;
  } issued_t;

  // what the history and the walk charge need of a candidate, decoded beside the arbitration
  typedef struct packed {
    dir_set_t dir_set;
    logic     read;
    logic     reserve;
    logic     spend;
  } facts_t;

  issued_t [HISTORY:1] issued_q;
  logic enable_q;
  logic enable;
  incl_policy_e incl_q;
  facts_t [TRACKERS-1:0] op_facts;
  facts_t [RELOC_SLOTS-1:0] move_facts;
  facts_t walk_facts;
  facts_t grant_facts;
  logic [TRACKERS-1:0] valid_q;
  logic [TRACKERS-1:0] rising;
  logic [TRACKERS-1:0][TRACKERS-1:0] elders;
  logic [TRACKERS-1:0] eligible;
  logic [TRACKERS-1:0] grant;
  logic [RELOC_SLOTS-1:0] move_eligible;
  logic [RELOC_SLOTS-1:0] move_grant;
  logic walk_eligible;
  logic walk_grant;
  logic [RESERVE_W-1:0] reserved;
  logic wb_room;
  logic [RESERVE_W-1:0] reads_ahead;
  logic data_room;

  // The policy is registered, and issue starts one cycle after enable_i rises. A commit loads
  // the policy at the edge where quiesce falls, so the held cycle is the one with the old copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      incl_q   <= POLICY_RELOCATING;
    end else begin
      enable_q <= enable_i;
      incl_q   <= incl_i;
    end
  end

  assign enable = enable_i && enable_q;

  // age order
  assign rising = op_valid_i & ~valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= op_valid_i;
    end
  end

  // Only the upper triangle is stored, older_q[pair(i, j)] (i < j) meaning tracker i is
  // older than tracker j. Trackers whose valid rises in one cycle line up by index.
  localparam int unsigned PAIRS = TRACKERS * (TRACKERS - 1) / 2;

  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * TRACKERS - i * (i + 1) / 2 + j - i - 1;
  endfunction

  logic [PAIRS-1:0] older_q;
  logic [PAIRS-1:0] older_d;

  // a tracker whose valid rises competes as the youngest in that same cycle
  for (genvar i = 0; i < TRACKERS; i++) begin : gen_age_row
    for (genvar j = i + 1; j < TRACKERS; j++) begin : gen_age_col
      assign older_d[pair(
          i, j
      )] = rising[i] || rising[j] ? !rising[i] || rising[j] : older_q[pair(
          i, j
      )];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '1;
    end else begin
      older_q <= older_d;
    end
  end

  // elders[t][j] is set when tracker j is older than tracker t
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      for (int j = 0; j < TRACKERS; j++) begin
        if (j < t) begin
          elders[t][j] = older_d[pair(j, t)];
        end else if (j > t) begin
          elders[t][j] = !older_d[pair(t, j)];
        end else begin
          elders[t][j] = 1'b0;
        end
      end
    end
  end

  // writeback reservations of read operations not yet at the check stage
  always_comb begin
    reserved = '0;
    for (int k = 1; k <= HISTORY; k++) begin
      reserved += RESERVE_W'(issued_q[k].valid && issued_q[k].reserve);
    end
  end

  assign wb_room = wb_free_i > (WB_W + 1)'(reserved);

  // Room in the data array's read queue for every read-capable operation not yet at the check
  // stage and this one. Draining is ignored, so the queue cannot overflow.
  always_comb begin
    reads_ahead = '0;
    for (int k = 1; k <= HISTORY; k++) begin
      reads_ahead += RESERVE_W'(issued_q[k].valid && issued_q[k].read);
    end
  end

  assign data_room = 32'(data_rd_free_i) > 32'(reads_ahead);

  // candidate facts
  function automatic facts_t facts_of(tp_op_t candidate, incl_policy_e incl);
    facts_t facts;
    facts.dir_set = line_dir_set(row_line(candidate));
    facts.read = reads_data(candidate, incl);
    facts.reserve = reserves(candidate, incl);
    facts.spend = candidate.op inside {TP_WALK, TP_MAINT, TP_MOVE_PLACE, TP_MOVE_POINTER} ||
        (candidate.op == TP_MOVE_TAKE && candidate.maint != MAINT_NONE);
    return facts;
  endfunction

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      op_facts[t] = facts_of(op_i[t], incl_q);
    end
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      move_facts[s] = facts_of(move_i[s], incl_q);
    end
    walk_facts = facts_of(walk_i, incl_q);
  end

  // Eligibility, the same rules for tracker and move operations. Both possible rows are
  // compared with the history, and the kind of operation picks the result afterwards.
  function automatic logic row_clear(dir_set_t dir_set, issued_t [HISTORY:1] issued);
    return !(issued[1].valid && issued[1].dir_set == dir_set) &&
        !(issued[2].valid && issued[2].dir_set == dir_set) &&
        !(issued[HISTORY].valid && issued[HISTORY].dir_set[BANK_W-1:0] == dir_set[BANK_W-1:0]);
  endfunction

  // the walk charge of the facts is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic may_issue(tp_op_t candidate, facts_t facts, issued_t [HISTORY:1] issued,
                                     logic [BANKS-1:0] wr_wait, logic room, logic read_room);
    logic row_free;
    logic data_free;
    row_free = row_from_set(candidate) ?
        row_clear(line_dir_set({line_llc_tag(candidate.line), candidate.set}), issued) :
        row_clear(line_dir_set(candidate.line), issued);
    data_free = read_room && !wr_wait[facts.dir_set[BANK_W-1:0]] && (!facts.reserve || room);
    return row_free && (!facts.read || data_free);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      eligible[t] = enable && op_valid_i[t] &&
          may_issue(op_i[t], op_facts[t], issued_q, data_wr_wait_i, wb_room, data_room);
    end
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      move_eligible[s] = enable && move_valid_i[s] &&
          may_issue(move_i[s], move_facts[s], issued_q, data_wr_wait_i, wb_room, data_room);
    end
    walk_eligible = enable && walk_valid_i &&
        may_issue(walk_i, walk_facts, issued_q, data_wr_wait_i, wb_room, data_room);
  end

  // Move operations go ahead of every tracker, the lowest slot first. The walker goes after the
  // trackers, except when it reports itself urgent, and then masks their vector.
  always_comb begin
    move_grant = '0;
    for (int s = RELOC_SLOTS - 1; s >= 0; s--) begin
      if (move_eligible[s]) begin
        move_grant = '0;
        move_grant[s] = 1'b1;
      end
    end
    walk_grant = walk_eligible && !(|move_eligible) && (walk_urgent_i || !(|eligible));

    // A walker that is not urgent wins only when no tracker is eligible, so the trackers need
    // only the urgent case, and the wide OR of eligible stays off their grant path.
    for (int t = 0; t < TRACKERS; t++) begin
      grant[t] = eligible[t] && !(|(eligible & elders[t])) && !(|move_eligible) &&
          !(walk_eligible && walk_urgent_i);
    end
  end

  always_comb begin
    grant_op_o  = '0;
    grant_facts = '0;
    for (int s = 0; s < RELOC_SLOTS; s++) begin
      if (move_grant[s]) begin
        grant_op_o |= move_i[s];
        grant_facts |= move_facts[s];
      end
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (grant_o[t]) begin
        grant_op_o |= op_i[t];
        grant_facts |= op_facts[t];
      end
    end
    if (walk_grant) begin
      grant_op_o |= walk_i;
      grant_facts |= walk_facts;
    end
  end

  assign move_grant_o  = move_grant;
  assign grant_o       = grant;
  assign walk_grant_o  = walk_grant;
  assign grant_valid_o = |grant || |move_grant || walk_grant;
  assign grant_spend_o = grant_facts.spend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q[1].valid   <= grant_valid_o;
      issued_q[1].dir_set <= grant_facts.dir_set;
      issued_q[1].read    <= grant_facts.read;
      issued_q[1].reserve <= grant_facts.reserve;
      for (int k = 2; k <= HISTORY; k++) begin
        issued_q[k] <= issued_q[k-1];
      end
    end
  end

  `SOL_ASSERT(grant_onehot, $onehot0({move_grant_o, grant_o, walk_grant_o}), clk_i, rst_ni)
  `SOL_ASSERT(grant_only_eligible,
              (grant_o & ~eligible) == '0 && (move_grant_o & ~move_eligible) == '0, clk_i, rst_ni)
  `SOL_ASSERT(grant_when_any_eligible,
              (|eligible || |move_eligible || walk_eligible) == grant_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(moves_first, |move_eligible |-> grant_o == '0, clk_i, rst_ni)
  `SOL_ASSERT(row_spacing,
              grant_valid_o |-> !(issued_q[1].valid && issued_q[1].dir_set == line_dir_set(
              row_line(grant_op_o))) && !(issued_q[2].valid && issued_q[2].dir_set == line_dir_set(
              row_line(grant_op_o))), clk_i, rst_ni)
  `SOL_ASSERT(
      no_read_on_written_bank,
      grant_valid_o && issued_q[HISTORY].valid |-> issued_q[HISTORY].dir_set[BANK_W-1:0] != row_line(
      grant_op_o) [BANK_W-1:0], clk_i, rst_ni)
  `SOL_ASSERT(data_queue_room, grant_valid_o && reads_data(grant_op_o, incl_q
                               ) |-> 32'(data_rd_free_i) > 32'(reads_ahead), clk_i, rst_ni)
  `SOL_ASSERT(writeback_reserved, grant_valid_o && reserves(grant_op_o, incl_q
                                  ) |-> wb_free_i > (WB_W + 1)'(reserved), clk_i, rst_ni)
  `SOL_ASSERT(no_read_to_waiting_bank, grant_valid_o && reads_data(grant_op_o, incl_q
                                       ) |-> !data_wr_wait_i[row_line(grant_op_o) [BANK_W-1:0]],
              clk_i, rst_ni)
  `SOL_ASSERT(no_grant_when_disabled,
              !enable_i |-> grant_o == '0 && move_grant_o == '0 && !walk_grant_o, clk_i, rst_ni)
  `SOL_ASSERT(no_grant_after_enable_rises, enable_i && !enable_q |-> !grant_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(grant_with_current_policy, grant_valid_o |-> incl_q == incl_i, clk_i, rst_ni)
  `SOL_ASSERT(grant_facts_match,
              grant_valid_o |-> grant_facts.dir_set == line_dir_set(row_line(grant_op_o)
              ) && grant_facts.read == reads_data(grant_op_o, incl_q
              ) && grant_facts.reserve == reserves(grant_op_o, incl_q), clk_i, rst_ni)
  `SOL_ASSERT(walk_dropped_after_grant, walk_grant_o |=> !walk_valid_i, clk_i, rst_ni)
  `SOL_ASSERT(walk_is_walk, walk_valid_i |-> walk_i.op == TP_WALK, clk_i, rst_ni)

  for (genvar s = 0; s < RELOC_SLOTS; s++) begin : gen_move_handshake
    `SOL_ASSERT(move_dropped_after_grant, move_grant_o[s] |=> !move_valid_i[s], clk_i, rst_ni)
    `SOL_ASSERT(move_names_slot,
                move_valid_i[s] |-> move_i[s].src == SRC_SLOT && move_i[s].tracker == trk_id_t'(s) &&
                move_i[s].op inside {TP_MOVE_PLACE, TP_MOVE_POINTER},
                clk_i, rst_ni)
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : gen_handshake
    `SOL_ASSERT(op_dropped_after_grant, grant_o[t] |=> !op_valid_i[t], clk_i, rst_ni)
    `SOL_ASSERT(op_names_tracker,
                op_valid_i[t] |-> op_i[t].tracker == trk_id_t'(t) && op_i[t].src == SRC_TRACKER,
                clk_i, rst_ni)
  end

endmodule

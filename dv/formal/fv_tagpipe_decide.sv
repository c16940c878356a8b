`include "sol_assert.svh"

// Exclusive ownership in the directory decision, for any row, request and policy, and the turn
// of the relocating slot. The unit holds no state, so the proof is a single step.
module fv_tagpipe_decide
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input tp_op_t                 op_i,
    input tag_look_t              tag_i,
    input dir_look_t              dir_i,
    input repl_policy_e           repl_i,
    input incl_policy_e           incl_i,
    input way_vec_t               retired_i,
    input logic [RELOC_SLOTS-1:0] slot_free_i,
    input logic                   turn_valid_i,
    input trk_id_t                turn_tracker_i
);

  decision_t  decision;
  dir_entry_t old_entry;
  dir_entry_t new_entry;
  core_vec_t  requester;
  core_vec_t  old_others;
  core_vec_t  invalidated;
  line_t      line;
  logic       row_single;
  logic       row_unique;
  logic       hit_legal;
  logic       entry_legal;
  logic       free_legal;
  logic       request_legal;
  logic       legal;
  logic       rows_single;
  logic       read_done;
  logic       exclusive_ok;
  logic       shared_ok;
  logic       slot_wait;
  logic       turn_own;
  logic       turn_ok;

  sol_tagpipe_decide u_decide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (1'b1),
      .op_i       (op_i),
      .tag_i      (tag_i),
      .dir_i      (dir_i),
      .repl_i     (repl_i),
      .incl_i     (incl_i),
      .retired_i  (retired_i),
      .cache_walk_i(1'b0),
      .slot_free_i(slot_free_i),
      .turn_valid_i(turn_valid_i),
      .turn_tracker_i(turn_tracker_i),
      .decision_o (decision),
      .slot_wait_o(slot_wait)
  );

  function automatic logic single(core_vec_t cores);
    return (cores & (cores - 1'b1)) == '0;
  endfunction

  // rules of the row and the lookup
  assign line = row_line(op_i);

  always_comb begin
    row_single = 1'b1;
    row_unique = 1'b1;
    rows_single = 1'b1;
    for (int e = 0; e < DIR_WAYS; e++) begin
      row_single &= !(dir_i.entries[e].valid && dir_i.entries[e].state == DIR_EXCLUSIVE) ||
          single(dir_i.entries[e].sharers);
      row_unique &= row_from_set(op_i) || !dir_i.entries[e].valid ||
          dir_i.entries[e].tag != line_dir_tag(line) || (dir_i.hit && dir_i.hit_way == dir_way_t'(e));
      rows_single &= !(decision.dir_entries[e].valid &&
          decision.dir_entries[e].state == DIR_EXCLUSIVE) || single(decision.dir_entries[e].sharers);
    end
  end

  assign old_entry = dir_i.entries[dir_i.hit_way];
  assign hit_legal = row_from_set(op_i) || !dir_i.hit ||
      (old_entry.valid && old_entry.tag == line_dir_tag(line));

  // A held line is reached from its home tag or one pointer, and an entry with neither is
  // LLC-absent, unless a quarantined tag may have been the line.
  assign entry_legal = row_from_set(op_i) || !dir_i.hit ||
      (old_entry.llc_absent ? !old_entry.ptr_valid && !tag_i.hit :
       old_entry.ptr_valid ? !tag_i.hit : tag_i.hit || tag_i.quarantine_any);
  assign free_legal = !dir_i.free_valid || !dir_i.entries[dir_i.free_way].valid;
  assign request_legal = op_i.op != TP_READ ||
      op_i.req inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE};
  assign legal = row_single && row_unique && hit_legal && entry_legal && free_legal && request_legal;

  // the grant of a read that completes, against the holders its row listed
  assign requester = core_vec_t'(1) << op_i.core;
  assign old_others = (dir_i.hit ? old_entry.sharers : '0) & ~requester;
  assign new_entry = decision.dir_entries[decision.res.dir_way];
  assign invalidated = decision.res.snp_op == SNP_INVALIDATE ? decision.res.snp_targets : '0;
  assign read_done = op_i.op == TP_READ && decision.res.status == RES_DONE &&
      decision.res.dir_valid && !decision.res.poison_err && !dir_i.marked;

  assign exclusive_ok = !read_done || decision.res.grant != GRANT_E ||
      (new_entry.valid && new_entry.state == DIR_EXCLUSIVE && new_entry.sharers == requester &&
       (old_others & ~invalidated) == '0);

  assign shared_ok = !read_done || decision.res.grant != GRANT_S ||
      (new_entry.valid && new_entry.state == DIR_SHARED && (new_entry.sharers & requester) != '0 &&
       !(dir_i.hit && old_entry.state == DIR_EXCLUSIVE && (old_others & ~decision.res.snp_targets) != '0));

  // While a tracker holds the turn, a relocating slot goes to it alone, and an operation that
  // gets no slot for that reason is marked to wait.
  assign turn_own = op_i.src == SRC_TRACKER && op_i.tracker == turn_tracker_i;
  assign turn_ok = !turn_valid_i ||
      (!(decision.take_valid && decision.take.slot != slot_id_t'(RELOC_SLOTS - 1)) || turn_own) &&
      (!(decision.take_valid && decision.take.kind == MOVE_RETURN) ||
       decision.take.slot == slot_id_t'(RELOC_SLOTS - 1)) &&
      (!(op_i.op == TP_MOVE_TAKE && op_i.move_on && op_i.place != PLACE_DROP && !turn_own) ||
       slot_wait);

`ifdef FORMAL
  always_comb begin
    assume (legal);
    assert (rows_single);
    assert (exclusive_ok);
    assert (shared_ok);
    assert (turn_ok);
  end
`else
  `SOL_ASSERT(fv_decide_input_legal, legal, clk_i, rst_ni)
  `SOL_ASSERT(fv_decide_rows_single, legal |-> rows_single, clk_i, rst_ni)
  `SOL_ASSERT(fv_decide_exclusive_grant, legal |-> exclusive_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_decide_shared_grant, legal |-> shared_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_decide_turn, legal |-> turn_ok, clk_i, rst_ni)
`endif

endmodule

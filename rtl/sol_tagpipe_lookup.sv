`include "sol_assert.svh"

module sol_tagpipe_lookup
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         valid_i,
    input  tag_dec_row_t row_i,
    input  line_t        line_i,
    input  way_vec_t     lock_i,
    input  way_vec_t     alloc_mask_i,
    input  logic         nonheld_first_i,
    input  logic         nonheld_only_i,
    input  logic         guard_i,
    input  logic [NUM_PARTS-1:0][LLC_WAYS-1:0] part_mask_i,
    input  way_vec_t     retired_i,
    input  repl_policy_e repl_i,
    output tag_look_t    look_o
);

  tag_entries_t                               entries;
  way_vec_t                                   quarantine;
  way_vec_t                                   hit;
  way_vec_t                                   allowed;
  way_vec_t                                   invalid_candidates;
  way_vec_t                                   valid_candidates;
  way_vec_t                                   nonheld_candidates;
  way_vec_t                                   relocated;
  way_vec_t                                   guarded;
  way_vec_t                                   move_candidates;
  way_vec_t                                   place_invalid;
  way_vec_t                                   place_candidates;
  repl_state_t                                repl;
  rrpv_levels_t                               valid_levels;
  rrpv_levels_t                               nonheld_levels;
  rrpv_levels_t                               place_levels;
  way_t                                       valid_way;
  way_t                                       nonheld_way;
  way_t                                       place_way;
  logic                                       nonheld_first;

  // the row arrives decoded from the output stage or forwarded from a row write
  assign entries    = row_i.entries;
  assign quarantine = row_i.quarantine;
  assign repl       = row_i.repl;

  // compare and classes

  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      hit[w] = !quarantine[w] && entries[w].valid && !entries[w].relocated &&
               entries[w].tag == line_llc_tag(line_i);
    end
  end

  // The classes of core operations and those of a placement are formed side by side, so the
  // partition rule stays off the miss path. Only the way choice at the end depends on the kind.
  assign allowed = alloc_mask_i & ~lock_i & ~quarantine;

  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      invalid_candidates[w] = allowed[w] && !entries[w].valid;
      valid_candidates[w]   = allowed[w] && entries[w].valid && !entries[w].relocated;
      nonheld_candidates[w] = valid_candidates[w] && !entries[w].priv;
    end
  end

  // A placement within the mask never takes the last way of a partition's mask that is neither
  // relocated nor retired, so every partition keeps a victim in every set while it can.
  always_comb begin
    way_vec_t usable;
    for (int w = 0; w < LLC_WAYS; w++) begin
      relocated[w] = !quarantine[w] && entries[w].valid && entries[w].relocated;
    end
    guarded = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      usable = part_mask_i[p] & ~retired_i & ~relocated;
      guarded |= single_way(usable) ? usable : '0;
    end
  end

  // A read whose partition has no way left that is neither retired nor relocated moves a relocated
  // line out. Locked and quarantined ways count as left, so a lock only makes it replay.
  assign move_candidates = allowed & relocated;
  assign look_o.move_valid = (alloc_mask_i & ~relocated) == '0 && |move_candidates;
  assign look_o.move_way = first_way(move_candidates);

  assign place_invalid    = invalid_candidates & ~(guard_i ? guarded : '0);
  assign place_candidates = nonheld_candidates & ~(guard_i ? guarded : '0);

  // one replacement choice per class, held ways last and never for a placement
  assign valid_levels   = rrpv_levels(repl, valid_candidates);
  assign nonheld_levels = rrpv_levels(repl, nonheld_candidates);
  assign place_levels   = rrpv_levels(repl, place_candidates);

  assign valid_way   = repl_i == REPL_SRRIP ? srrip_pick(valid_levels) :
      plru_pick(repl[PLRU_W-1:0], valid_candidates);
  assign nonheld_way = repl_i == REPL_SRRIP ? srrip_pick(nonheld_levels) :
      plru_pick(repl[PLRU_W-1:0], nonheld_candidates);
  assign place_way   = repl_i == REPL_SRRIP ? srrip_pick(place_levels) :
      plru_pick(repl[PLRU_W-1:0], place_candidates);

  assign nonheld_first = nonheld_first_i && |nonheld_candidates;

  always_comb begin
    if (nonheld_only_i) begin
      look_o.invalid_valid = |place_invalid;
      look_o.invalid_way   = first_way(place_invalid);
      look_o.victim_valid  = |place_candidates;
      look_o.victim_way    = place_way;
      look_o.aged_ways     = place_candidates;
      look_o.age_step      = '1 - rrpv_top(place_levels);
    end else if (nonheld_first) begin
      look_o.invalid_valid = |invalid_candidates;
      look_o.invalid_way   = first_way(invalid_candidates);
      look_o.victim_valid  = 1'b1;
      look_o.victim_way    = nonheld_way;
      look_o.aged_ways     = nonheld_candidates;
      look_o.age_step      = '1 - rrpv_top(nonheld_levels);
    end else begin
      look_o.invalid_valid = |invalid_candidates;
      look_o.invalid_way   = first_way(invalid_candidates);
      look_o.victim_valid  = |valid_candidates;
      look_o.victim_way    = valid_way;
      look_o.aged_ways     = valid_candidates;
      look_o.age_step      = '1 - rrpv_top(valid_levels);
    end
  end

  assign look_o.entries = entries;
  assign look_o.quarantine = quarantine;
  assign look_o.repl = repl;
  assign look_o.hit = |hit;
  assign look_o.hit_way = first_way(hit);
  assign look_o.nonheld_valid = |nonheld_candidates;
  assign look_o.quarantine_any = |quarantine;
  assign look_o.lock = lock_i;
  assign look_o.err = row_i.err;

  `SOL_ASSERT(single_tag_hit, valid_i |-> $onehot0(hit), clk_i, rst_ni)
  `SOL_ASSERT(victim_is_candidate,
              valid_i && look_o.victim_valid |-> look_o.aged_ways[look_o.victim_way], clk_i,
              rst_ni)
  `SOL_ASSERT(held_victim_last,
              valid_i && look_o.victim_valid && (nonheld_first_i || nonheld_only_i) &&
              entries[look_o.victim_way].priv |-> !(|nonheld_candidates) && !nonheld_only_i,
              clk_i, rst_ni)
  `SOL_ASSERT(srrip_victim_at_max,
              valid_i && look_o.victim_valid && repl_i == REPL_SRRIP |-> rrpv_of(
              rrpv_age(repl, look_o.aged_ways, look_o.age_step), look_o.victim_way) == '1,
              clk_i, rst_ni)

`ifndef SOL_ASSERT_OFF
  // Reference of the classes as one serial chain with the partition rule in front. The ways and
  // the aged state must match it for every operation, because no testbench checks the choice.
  way_vec_t    ref_guarded;
  way_vec_t    ref_allowed;
  way_vec_t    ref_invalid;
  way_vec_t    ref_valid;
  way_vec_t    ref_nonheld;
  way_vec_t    ref_victims;
  way_vec_t    ref_at_max;
  logic [RRPV_W-1:0] ref_max;
  repl_state_t ref_aged;
  way_t        ref_victim_way;

  always_comb begin
    way_vec_t usable;
    ref_guarded = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      usable = part_mask_i[p] & ~retired_i & ~relocated;
      if (usable != '0 && (usable & (usable - way_vec_t'(1))) == '0) begin
        ref_guarded |= usable;
      end
    end
    ref_allowed = alloc_mask_i & ~lock_i & ~quarantine & ~(guard_i ? ref_guarded : '0);
    for (int w = 0; w < LLC_WAYS; w++) begin
      ref_invalid[w] = ref_allowed[w] && !entries[w].valid;
      ref_valid[w]   = ref_allowed[w] && entries[w].valid && !entries[w].relocated;
      ref_nonheld[w] = ref_valid[w] && !entries[w].priv;
    end
    if (nonheld_only_i || (nonheld_first_i && |ref_nonheld)) begin
      ref_victims = ref_nonheld;
    end else begin
      ref_victims = ref_valid;
    end
    ref_max = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (ref_victims[w] && rrpv_of(repl, way_t'(w)) > ref_max) begin
        ref_max = rrpv_of(repl, way_t'(w));
      end
    end
    for (int w = 0; w < LLC_WAYS; w++) begin
      ref_at_max[w] = ref_victims[w] && rrpv_of(repl, way_t'(w)) == ref_max;
    end
    ref_aged = repl;
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (ref_victims[w]) begin
        ref_aged = rrpv_set(ref_aged, way_t'(w), rrpv_of(repl, way_t'(w)) + ('1 - ref_max));
      end
    end
    ref_victim_way = repl_i == REPL_SRRIP ? first_way(ref_at_max) :
        plru_pick(repl[PLRU_W-1:0], ref_victims);
  end

  `SOL_ASSERT(classes_match_reference,
              valid_i |-> look_o.invalid_valid == |ref_invalid &&
              look_o.invalid_way == first_way(ref_invalid) &&
              look_o.victim_valid == |ref_victims && look_o.victim_way == ref_victim_way,
              clk_i, rst_ni)
  `SOL_ASSERT(aging_matches_reference,
              valid_i && repl_i == REPL_SRRIP |->
                  rrpv_age(repl, look_o.aged_ways, look_o.age_step) == ref_aged,
              clk_i, rst_ni)
`endif

endmodule

`include "sol_assert.svh"

module sol_tagpipe_lookup
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         valid_i,
    input  tag_row_t     row_i,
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
  way_vec_t                                   single;
  way_vec_t                                   double;
  way_vec_t                                   marked;
  way_vec_t                                   quarantine;
  way_vec_t                                   hit;
  way_vec_t                                   allowed;
  way_vec_t                                   invalid_candidates;
  way_vec_t                                   victim_candidates;
  way_vec_t                                   valid_candidates;
  way_vec_t                                   nonheld_candidates;
  way_vec_t                                   relocated;
  way_vec_t                                   guarded;
  way_vec_t                                   at_max;
  logic         [LLC_WAYS-1:0][TAG_ECC_W-1:0] syndrome;
  repl_state_t                                repl;
  logic         [  RRPV_W-1:0]                rrpv_max;
  logic         [  RRPV_W-1:0]                rrpv_step;
  way_t                                       srrip_way;
  way_t                                       plru_way;
  way_t                                       err_way;

  assign repl = row_i[LLC_WAYS*TAG_CODE_W+:TAG_REPL_W];

  // decode
  for (genvar w = 0; w < LLC_WAYS; w++) begin : gen_way
    sol_tag_ecc_dec u_dec (
        .code_i       (row_i[w*TAG_CODE_W+:TAG_CODE_W]),
        .entry_o      (entries[w]),
        .syndrome_o   (syndrome[w]),
        .single_o     (single[w]),
        .double_o     (double[w]),
        .quarantined_o(marked[w])
    );
  end

  // compare and classes
  assign quarantine = marked | double;

  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      hit[w] = !quarantine[w] && entries[w].valid && !entries[w].relocated &&
               entries[w].tag == line_llc_tag(line_i);
    end
  end

  // A relocation never takes the last way of a partition's mask that is neither relocated nor
  // retired, so every partition keeps a victim in every set.
  always_comb begin
    way_vec_t usable;
    for (int w = 0; w < LLC_WAYS; w++) begin
      relocated[w] = !quarantine[w] && entries[w].valid && entries[w].relocated;
    end
    guarded = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      usable = part_mask_i[p] & ~retired_i & ~relocated;
      if (usable != '0 && (usable & (usable - way_vec_t'(1))) == '0) begin
        guarded |= usable;
      end
    end
  end

  assign allowed = alloc_mask_i & ~lock_i & ~quarantine & ~(guard_i ? guarded : '0);
  always_comb begin
    for (int w = 0; w < LLC_WAYS; w++) begin
      invalid_candidates[w]   = allowed[w] && !entries[w].valid;
      valid_candidates[w]     = allowed[w] && entries[w].valid && !entries[w].relocated;
      nonheld_candidates[w]   = valid_candidates[w] && !entries[w].priv;
    end
  end

  // held ways compete only when no other way is left, and never for a placement
  always_comb begin
    if (nonheld_only_i || (nonheld_first_i && |nonheld_candidates)) begin
      victim_candidates = nonheld_candidates;
    end else begin
      victim_candidates = valid_candidates;
    end
  end

  // srrip ages the candidates until the largest reaches the maximum value
  always_comb begin
    rrpv_max = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      if (victim_candidates[w] && rrpv_of(repl, way_t'(w)) > rrpv_max) begin
        rrpv_max = rrpv_of(repl, way_t'(w));
      end
    end
    rrpv_step = '1 - rrpv_max;
    for (int w = 0; w < LLC_WAYS; w++) begin
      at_max[w] = victim_candidates[w] && rrpv_of(repl, way_t'(w)) == rrpv_max;
    end
  end

  always_comb begin
    look_o.aged = repl;
    if (repl_i == REPL_SRRIP) begin
      for (int w = 0; w < LLC_WAYS; w++) begin
        if (victim_candidates[w]) begin
          look_o.aged = rrpv_set(look_o.aged, way_t'(w), rrpv_of(repl, way_t'(w)) + rrpv_step);
        end
      end
    end
  end

  assign srrip_way = first_way(at_max);
  assign plru_way = plru_pick(repl[PLRU_W-1:0], victim_candidates);

  // errors, uncorrectable ones reported first
  assign err_way = |double ? first_way(double) : first_way(single);

  assign look_o.entries = entries;
  assign look_o.quarantine = quarantine;
  assign look_o.repl = repl;
  assign look_o.hit = |hit;
  assign look_o.hit_way = first_way(hit);
  assign look_o.invalid_valid = |invalid_candidates;
  assign look_o.invalid_way = first_way(invalid_candidates);
  assign look_o.victim_valid = |victim_candidates;
  assign look_o.victim_way = repl_i == REPL_SRRIP ? srrip_way : plru_way;
  assign look_o.nonheld_valid = |nonheld_candidates;
  assign look_o.quarantine_any = |quarantine;
  assign look_o.lock = lock_i;
  assign look_o.err.valid = |double || |single;
  assign look_o.err.uncorrectable = |double;
  assign look_o.err.way = err_way;
  assign look_o.err.syndrome = SYNDROME_W'(syndrome[err_way]);

  `SOL_ASSERT(single_tag_hit, valid_i |-> $onehot0(hit), clk_i, rst_ni)
  `SOL_ASSERT(victim_is_candidate,
              valid_i && look_o.victim_valid |-> victim_candidates[look_o.victim_way], clk_i,
              rst_ni)
  `SOL_ASSERT(held_victim_last,
              valid_i && look_o.victim_valid && (nonheld_first_i || nonheld_only_i) &&
              entries[look_o.victim_way].priv |-> !(|nonheld_candidates) && !nonheld_only_i,
              clk_i, rst_ni)
  `SOL_ASSERT(srrip_victim_at_max,
              valid_i && look_o.victim_valid && repl_i == REPL_SRRIP |-> rrpv_of(
              look_o.aged, look_o.victim_way) == '1, clk_i, rst_ni)

endmodule

`include "sol_assert.svh"

module sol_reloc_bitmap
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // every bit set, after a commit that leaves ways unretired
    input logic fill_i,

    // update from the tag row write
    input logic bit_valid_i,
    input set_t bit_set_i,
    input logic bit_value_i,

    // search request
    input logic     search_valid_i,
    input slot_id_t search_slot_i,
    input set_t     search_home_i,
    input set_t     search_source_i,

    // search result
    output logic     result_valid_o,
    output slot_id_t result_slot_o,
    output logic     result_found_o,
    output set_t     result_set_o
);

  localparam int unsigned GROUP_SETS = LLC_SETS < RELOC_GROUP_SETS ? LLC_SETS : RELOC_GROUP_SETS;
  localparam int unsigned GROUPS = LLC_SETS / GROUP_SETS;
  localparam int unsigned OFFSET_W = $clog2(GROUP_SETS);
  localparam int unsigned GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [GROUP_SETS-1:0] row_t;
  typedef logic [GROUPS-1:0] group_vec_t;

  function automatic group_t set_group(set_t set);
    return group_t'(32'(set) >> OFFSET_W);
  endfunction

  function automatic set_t group_set(group_t group, offset_t offset);
    return set_t'({group, offset});
  endfunction

  // bits at or above index
  function automatic row_t row_from(offset_t index);
    return '1 << index;
  endfunction

  function automatic group_vec_t groups_from(group_t index);
    return '1 << index;
  endfunction

  // Lowest set bit, through a prefix OR and an OR tree per index bit, which keeps the
  // 64-bit pick at six levels where a priority chain would take 64.
  function automatic offset_t row_first(row_t row);
    row_t    below;
    row_t    lowest;
    offset_t first;
    below = row << 1;
    for (int step = 1; step < GROUP_SETS; step *= 2) begin
      below |= below << step;
    end
    lowest = row & ~below;
    first  = '0;
    for (int index = 0; index < GROUP_SETS; index++) begin
      first |= lowest[index] ? offset_t'(index) : '0;
    end
    return first;
  endfunction

  function automatic group_t group_index(group_vec_t select);
    group_t index;
    index = '0;
    for (int group = 0; group < GROUPS; group++) begin
      index |= select[group] ? group_t'(group) : '0;
    end
    return index;
  endfunction

  // Every group from the first set group within the mask upwards, or within all groups
  // when the mask holds none. Its lowest bit is the pick, and shifted by one it masks the
  // groups after the pick.
  function automatic group_vec_t group_reach(group_vec_t groups, group_vec_t mask);
    group_vec_t reach;
    reach = |(groups & mask) ? groups & mask : groups;
    for (int step = 1; step < GROUPS; step *= 2) begin
      reach |= reach << step;
    end
    return reach;
  endfunction

  function automatic group_vec_t reach_pick(group_vec_t reach);
    return reach & ~group_vec_t'({reach, 1'b0});
  endfunction

  row_t       [GROUPS-1:0] bits_q;
  row_t       [GROUPS-1:0] bits_d;
  group_vec_t              groups_q;
  group_vec_t              groups_d;
  set_t                    pointer_q;

  group_t                  pointer_group;
  offset_t                 pointer_offset;
  group_vec_t              reach_pointer;
  group_vec_t              reach_same;
  group_vec_t              reach_next;
  group_vec_t              pick_pointer;
  group_vec_t              pick_same;
  group_vec_t              pick_next;
  group_t                  index_pointer;
  group_t                  index_same;
  group_t                  index_next;
  logic                    move_on;
  group_vec_t              pick;
  group_vec_t              reach;
  group_t                  pick_index;

  logic                    stage_valid_q;
  slot_id_t                stage_slot_q;
  set_t                    stage_home_q;
  set_t                    stage_source_q;
  logic                    stage_hit_q;
  group_t                  stage_group_q;
  group_vec_t              stage_select_q;
  group_vec_t              stage_reach_q;

  row_t                    row;
  row_t                    row_start;
  logic                    home_in_group;
  row_t                    row_home;
  logic                    source_in_group;
  row_t                    row_source;
  row_t                    row_avail;
  row_t                    row_upper;
  offset_t                 row_pick;
  logic                    found;
  logic                    upper_any;
  logic                    upper_below_last;
  logic                    avail_below_last;
  set_t                    found_set;
  group_t                  next_group;

  logic                    result_valid_q;
  slot_id_t                result_slot_q;
  logic                    result_found_q;
  set_t                    result_set_q;

  // bitmap and group level
  always_comb begin
    bits_d = fill_i ? '1 : bits_q;
    if (bit_valid_i) begin
      bits_d[set_group(bit_set_i)][bit_set_i[OFFSET_W-1:0]] = bit_value_i;
    end
    for (int group = 0; group < GROUPS; group++) begin
      groups_d[group] = |bits_d[group];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q   <= '1;
      groups_q <= '1;
    end else begin
      bits_q   <= bits_d;
      groups_q <= groups_d;
    end
  end

  // First stage, group at or after the pointer. A search in its second stage moves the
  // pointer at the end of this cycle, so the group is picked from each place the pointer
  // can move to and chosen late, which lets a search start in every cycle. The places
  // come from the registered reach of that search, to keep decoders off the late path.
  assign pointer_group = set_group(pointer_q);
  assign pointer_offset = pointer_q[OFFSET_W-1:0];
  assign reach_pointer = group_reach(groups_q, groups_from(pointer_group));
  assign reach_same = group_reach(groups_q, stage_reach_q);
  assign reach_next = group_reach(groups_q, group_vec_t'({stage_reach_q, 1'b0}));
  assign pick_pointer = reach_pick(reach_pointer);
  assign pick_same = reach_pick(reach_same);
  assign pick_next = reach_pick(reach_next);
  assign index_pointer = group_index(pick_pointer);
  assign index_same = group_index(pick_same);
  assign index_next = group_index(pick_next);
  assign move_on = upper_any ? !upper_below_last : !avail_below_last;

  always_comb begin
    pick = pick_pointer;
    reach = reach_pointer;
    pick_index = index_pointer;
    if (stage_valid_q && stage_hit_q) begin
      pick = move_on ? pick_next : pick_same;
      reach = move_on ? reach_next : reach_same;
      pick_index = move_on ? index_next : index_same;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_slot_q <= '0;
      stage_home_q <= '0;
      stage_source_q <= '0;
      stage_hit_q <= 1'b0;
      stage_group_q <= '0;
      stage_select_q <= '0;
      stage_reach_q <= '0;
    end else begin
      stage_valid_q <= search_valid_i;
      if (search_valid_i) begin
        stage_slot_q <= search_slot_i;
        stage_home_q <= search_home_i;
        stage_source_q <= search_source_i;
        stage_hit_q <= |groups_q;
        stage_group_q <= pick_index;
        stage_select_q <= pick;
        stage_reach_q <= reach;
      end
    end
  end

  // second stage, the group's row through a one-hot select to keep the wide mux shallow
  always_comb begin
    row = '0;
    for (int group = 0; group < GROUPS; group++) begin
      row |= stage_select_q[group] ? bits_q[group] : '0;
    end
  end

  // set at or after the pointer, wrapping, home set and the set the line left excluded
  assign row_start = stage_group_q == pointer_group ? row_from(pointer_offset) : '1;
  assign home_in_group = set_group(stage_home_q) == stage_group_q;
  assign row_home = home_in_group ? row_t'(1) << stage_home_q[OFFSET_W-1:0] : '0;
  assign source_in_group = set_group(stage_source_q) == stage_group_q;
  assign row_source = source_in_group ? row_t'(1) << stage_source_q[OFFSET_W-1:0] : '0;
  assign row_avail = row & ~row_home & ~row_source;
  assign row_upper = row_avail & row_start;
  assign row_pick = row_first(|row_upper ? row_upper : row_avail);
  assign found = stage_hit_q && |row_avail;

  // The pointer leaves the group when nothing below its last set is a candidate. The late
  // group choice of the next search takes this from the candidates, not from the pick.
  assign upper_any = |row_upper;
  assign upper_below_last = |row_upper[GROUP_SETS-2:0];
  assign avail_below_last = |row_avail[GROUP_SETS-2:0];
  assign found_set = group_set(stage_group_q, row_pick);
  assign next_group = GROUPS > 1 ? stage_group_q + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q      <= '0;
      result_valid_q <= 1'b0;
      result_slot_q  <= '0;
      result_found_q <= 1'b0;
      result_set_q   <= '0;
    end else begin
      result_valid_q <= stage_valid_q;
      if (stage_valid_q) begin
        result_slot_q  <= stage_slot_q;
        result_found_q <= found;
        result_set_q   <= found ? found_set : '0;
        if (found) begin
          pointer_q <= found_set + 1'b1;
        end else if (stage_hit_q) begin
          pointer_q <= group_set(next_group, '0);
        end
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_slot_o  = result_slot_q;
  assign result_found_o = result_found_q;
  assign result_set_o   = result_set_q;

  `SOL_ASSERT_INIT(groups_whole, GROUPS * GROUP_SETS == LLC_SETS)

  `SOL_ASSERT_KNOWN(bit_valid_known, bit_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(bit_set_known, bit_valid_i ? bit_set_i : '0, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(search_valid_known, search_valid_i, clk_i, rst_ni)
  `SOL_ASSERT(found_not_home, stage_valid_q && found |-> found_set != stage_home_q, clk_i, rst_ni)
  `SOL_ASSERT(found_not_source, stage_valid_q && found |-> found_set != stage_source_q, clk_i,
              rst_ni)
  `SOL_ASSERT(found_bit_set, stage_valid_q && found |-> bits_q[stage_group_q][row_pick], clk_i,
              rst_ni)
  `SOL_ASSERT(pointer_past_choice,
              result_valid_q && result_found_q |-> pointer_q == result_set_q + 1'b1, clk_i, rst_ni)
  `SOL_ASSERT(pointer_kept_when_empty, stage_valid_q && !stage_hit_q |=> $stable(pointer_q), clk_i,
              rst_ni)
  `SOL_ASSERT(pointer_after_group,
              stage_valid_q && stage_hit_q && !found |=> pointer_q[OFFSET_W-1:0] == '0, clk_i,
              rst_ni)

  `SOL_ASSERT(
      reach_from_select,
      stage_valid_q && stage_hit_q |-> (stage_reach_q & stage_select_q) != '0 && (stage_reach_q & (stage_select_q - 1'b1)) == '0,
      clk_i, rst_ni)
  `SOL_ASSERT(select_matches_group,
              stage_valid_q && stage_hit_q |-> stage_select_q == group_vec_t'(1) << stage_group_q,
              clk_i, rst_ni)

  for (genvar group = 0; group < GROUPS; group++) begin : gen_group_check
    `SOL_ASSERT(group_level_exact, groups_q[group] == |bits_q[group], clk_i, rst_ni)
  end

endmodule

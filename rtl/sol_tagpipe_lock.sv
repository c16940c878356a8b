`include "sol_assert.svh"

module sol_tagpipe_lock
  import sol_pkg::*;
#(
    parameter int unsigned RECORDS  = TRACKERS,
    parameter int unsigned RESERVES = TRACKERS,
    parameter int unsigned SKIPS    = RELOC_SLOTS
) (
    input logic clk_i,
    input logic rst_ni,

    input  loc_rec_t     [ RECORDS-1:0] loc_i,
    input  way_rec_t     [RESERVES-1:0] reserve_i,
    input  reloc_skip_t  [   SKIPS-1:0] skip_i,
    input  set_t                        set_i,
    input  tp_op_e                      op_i,
    input  tp_src_e                     src_i,
    input  place_mode_e                 place_i,
    input  logic                        slot_hold_i,
    output way_vec_t                    llc_lock_o,
    output dir_way_vec_t                dir_lock_o
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (RECORDS + GROUP - 1) / GROUP;
  localparam int unsigned RESERVE_GROUPS = (RESERVES + GROUP - 1) / GROUP;

  dir_set_t                          dir_set;
  logic                              reserved_for;
  way_vec_t     [        GROUPS-1:0] llc_part_d;
  way_vec_t     [        GROUPS-1:0] llc_part_q;
  dir_way_vec_t [        GROUPS-1:0] dir_part_d;
  dir_way_vec_t [        GROUPS-1:0] dir_part_q;
  way_vec_t     [RESERVE_GROUPS-1:0] reserve_part_d;
  way_vec_t     [RESERVE_GROUPS-1:0] reserve_part_q;
  way_vec_t                          skip_part_d;
  way_vec_t                          skip_part_q;
  tp_src_e                           src_q;
  way_vec_t                          llc_lock_d;
  dir_way_vec_t                      dir_lock_d;

  assign dir_set = line_dir_set(line_t'(set_i));

  // Reservations keep a way only from the relocation placements of a slot that does not hold.
  // A holding slot ignores them, so that each tracker locks at most one way against it.
  assign reserved_for = op_i == TP_MOVE_PLACE && src_i == SRC_SLOT &&
                        place_i inside {PLACE_MASK, PLACE_ANY} && !slot_hold_i;

  // first cycle, compare records and merge within each group
  always_comb begin
    llc_part_d = '0;
    dir_part_d = '0;
    for (int t = 0; t < RECORDS; t++) begin
      if (loc_i[t].llc_valid && loc_i[t].set == set_i) begin
        llc_part_d[t/GROUP][loc_i[t].way] = 1'b1;
      end
      if (loc_i[t].dir_valid && loc_i[t].dir_set == dir_set) begin
        dir_part_d[t/GROUP][loc_i[t].dir_way] = 1'b1;
      end
    end
  end

  always_comb begin
    reserve_part_d = '0;
    for (int t = 0; t < RESERVES; t++) begin
      if (reserved_for && reserve_i[t].valid && reserve_i[t].set == set_i) begin
        reserve_part_d[t/GROUP][reserve_i[t].way] = 1'b1;
      end
    end
  end

  // skipped ways of a holding slot, locked for every operation
  always_comb begin
    skip_part_d = '0;
    for (int s = 0; s < SKIPS; s++) begin
      if (skip_i[s].valid && skip_i[s].set == set_i) begin
        skip_part_d |= skip_i[s].ways;
      end
    end
  end

  // second cycle, merge the groups
  always_comb begin
    llc_lock_d = skip_part_q;
    dir_lock_d = '0;
    for (int g = 0; g < GROUPS; g++) begin
      llc_lock_d |= llc_part_q[g];
      dir_lock_d |= dir_part_q[g];
    end
    for (int g = 0; g < RESERVE_GROUPS; g++) begin
      llc_lock_d |= reserve_part_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llc_part_q     <= '0;
      dir_part_q     <= '0;
      reserve_part_q <= '0;
      skip_part_q    <= '0;
      src_q          <= SRC_TRACKER;
      llc_lock_o     <= '0;
      dir_lock_o     <= '0;
    end else begin
      llc_part_q     <= llc_part_d;
      dir_part_q     <= dir_part_d;
      reserve_part_q <= reserve_part_d;
      skip_part_q    <= skip_part_d;
      src_q          <= src_i;
      llc_lock_o     <= llc_lock_d;
      dir_lock_o     <= dir_lock_d;
    end
  end

  `SOL_ASSERT(reserve_never_locks_tracker, src_q == SRC_TRACKER |-> reserve_part_q == '0, clk_i,
              rst_ni)

  for (genvar t = 0; t < RECORDS; t++) begin : gen_record
    `SOL_ASSERT_KNOWN(record_valid_known, {loc_i[t].llc_valid, loc_i[t].dir_valid}, clk_i, rst_ni)
    `SOL_ASSERT_KNOWN(record_llc_known, loc_i[t].llc_valid ? {loc_i[t].set, loc_i[t].way} : '0,
                      clk_i, rst_ni)
    `SOL_ASSERT_KNOWN(record_dir_known,
                      loc_i[t].dir_valid ? {loc_i[t].dir_set, loc_i[t].dir_way} : '0, clk_i, rst_ni)
  end

  for (genvar t = 0; t < RESERVES; t++) begin : gen_reserve
    `SOL_ASSERT_KNOWN(reserve_valid_known, reserve_i[t].valid, clk_i, rst_ni)
    `SOL_ASSERT_KNOWN(reserve_known, reserve_i[t].valid ? {reserve_i[t].set, reserve_i[t].way} : '0,
                      clk_i, rst_ni)
  end

  for (genvar s = 0; s < SKIPS; s++) begin : gen_skip
    `SOL_ASSERT_KNOWN(skip_valid_known, skip_i[s].valid, clk_i, rst_ni)
    `SOL_ASSERT_KNOWN(skip_known, skip_i[s].valid ? {skip_i[s].set, skip_i[s].ways} : '0, clk_i,
                      rst_ni)
  end

endmodule

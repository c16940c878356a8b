`include "sol_assert.svh"

module sol_tagpipe_lock
  import sol_pkg::*;
#(
    parameter int unsigned RECORDS = TRACKERS
) (
    input logic clk_i,
    input logic rst_ni,

    input  loc_rec_t     [ RECORDS-1:0] loc_i,
    input  set_t                        set_i,
    output way_vec_t                    llc_lock_o,
    output dir_way_vec_t                dir_lock_o
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (RECORDS + GROUP - 1) / GROUP;

  dir_set_t                  dir_set;
  way_vec_t     [GROUPS-1:0] llc_part_d;
  way_vec_t     [GROUPS-1:0] llc_part_q;
  dir_way_vec_t [GROUPS-1:0] dir_part_d;
  dir_way_vec_t [GROUPS-1:0] dir_part_q;
  way_vec_t                  llc_lock_d;
  dir_way_vec_t              dir_lock_d;

  assign dir_set = line_dir_set(line_t'(set_i));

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

  // second cycle, merge the groups
  always_comb begin
    llc_lock_d = '0;
    dir_lock_d = '0;
    for (int g = 0; g < GROUPS; g++) begin
      llc_lock_d |= llc_part_q[g];
      dir_lock_d |= dir_part_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llc_part_q <= '0;
      dir_part_q <= '0;
      llc_lock_o <= '0;
      dir_lock_o <= '0;
    end else begin
      llc_part_q <= llc_part_d;
      dir_part_q <= dir_part_d;
      llc_lock_o <= llc_lock_d;
      dir_lock_o <= dir_lock_d;
    end
  end

  for (genvar t = 0; t < RECORDS; t++) begin : gen_record
    `SOL_ASSERT_KNOWN(record_valid_known, {loc_i[t].llc_valid, loc_i[t].dir_valid}, clk_i, rst_ni)
    `SOL_ASSERT_KNOWN(record_llc_known, loc_i[t].llc_valid ? {loc_i[t].set, loc_i[t].way} : '0,
                      clk_i, rst_ni)
    `SOL_ASSERT_KNOWN(record_dir_known,
                      loc_i[t].dir_valid ? {loc_i[t].dir_set, loc_i[t].dir_way} : '0, clk_i, rst_ni)
  end

endmodule

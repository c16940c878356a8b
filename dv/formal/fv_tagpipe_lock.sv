`include "sol_assert.svh"

// The harness owns the location records. A record takes a location only from a lock result
// that shows it free, in the cycle of that result, and queries on one directory row are at
// least three cycles apart as the issue rule keeps them. Reservations, skipped ways and the
// kind of the querying operation are free.
module fv_tagpipe_lock
  import sol_pkg::*;
#(
    parameter int unsigned RECORDS  = 10,
    parameter int unsigned RESERVES = 3,
    parameter int unsigned SKIPS    = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        query_valid_i,
    input set_t                        query_set_i,
    input tp_op_e                      query_op_i,
    input tp_src_e                     query_src_i,
    input place_mode_e                 query_place_i,
    input logic                        slot_hold_i,
    input way_rec_t    [RESERVES-1:0]  reserve_i,
    input reloc_skip_t [   SKIPS-1:0]  skip_i,
    input logic                        take_llc_i,
    input logic                        take_dir_i,
    input logic     [$clog2(RECORDS)-1:0] take_record_i,
    input way_t                        take_way_i,
    input dir_way_t                    take_dir_way_i,
    input logic     [RECORDS-1:0]      drop_llc_i,
    input logic     [RECORDS-1:0]      drop_dir_i,
    input set_t                        watch_set_i,
    input way_t                        watch_way_i,
    input dir_way_t                    watch_dir_way_i
);

  loc_rec_t     [RECORDS-1:0] records_q;
  set_t                       query_q1;
  set_t                       query_q2;
  logic                       query_valid_q1;
  logic                       query_valid_q2;
  logic                       reserved_for;
  way_vec_t                   expect_base_d;
  way_vec_t                   expect_llc_d;
  dir_way_vec_t               expect_dir_d;
  way_vec_t                   expect_base_q1;
  way_vec_t                   expect_llc_q1;
  dir_way_vec_t               expect_dir_q1;
  way_vec_t                   expect_base_q2;
  way_vec_t                   expect_llc_q2;
  dir_way_vec_t               expect_dir_q2;
  tp_src_e                    query_src_q1;
  tp_src_e                    query_src_q2;
  way_vec_t                   llc_lock;
  dir_way_vec_t               dir_lock;
  logic                       take;
  logic                       take_ok;
  logic                       spacing_ok;
  logic                       llc_exact_ok;
  logic                       dir_exact_ok;
  logic                       tracker_unreserved_ok;
  logic                       llc_owner_ok;
  logic                       dir_owner_ok;
  set_t                       watch_set_q;
  way_t                       watch_way_q;
  dir_way_t                   watch_dir_way_q;
  logic                       llc_watch_ok;
  logic                       dir_watch_ok;

  sol_tagpipe_lock #(
      .RECORDS (RECORDS),
      .RESERVES(RESERVES),
      .SKIPS   (SKIPS)
  ) u_lock (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .loc_i      (records_q),
      .reserve_i  (reserve_i),
      .skip_i     (skip_i),
      .set_i      (query_set_i),
      .op_i       (query_op_i),
      .src_i      (query_src_i),
      .place_i    (query_place_i),
      .slot_hold_i(slot_hold_i),
      .llc_lock_o (llc_lock),
      .dir_lock_o (dir_lock)
  );

  // reference masks of the query, reservations only for the placements of a slot that does
  // not hold
  assign reserved_for = query_op_i == TP_MOVE_PLACE && query_src_i == SRC_SLOT &&
      (query_place_i == PLACE_MASK || query_place_i == PLACE_ANY) && !slot_hold_i;

  always_comb begin
    expect_base_d = '0;
    expect_llc_d  = '0;
    expect_dir_d  = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      for (int r = 0; r < RECORDS; r++) begin
        if (records_q[r].llc_valid && records_q[r].set == query_set_i &&
            records_q[r].way == way_t'(w)) begin
          expect_base_d[w] = 1'b1;
        end
      end
      for (int s = 0; s < SKIPS; s++) begin
        if (skip_i[s].valid && skip_i[s].set == query_set_i && skip_i[s].ways[w]) begin
          expect_base_d[w] = 1'b1;
        end
      end
      expect_llc_d[w] = expect_base_d[w];
      for (int r = 0; r < RESERVES; r++) begin
        if (reserved_for && reserve_i[r].valid && reserve_i[r].set == query_set_i &&
            reserve_i[r].way == way_t'(w)) begin
          expect_llc_d[w] = 1'b1;
        end
      end
    end
    for (int w = 0; w < DIR_WAYS; w++) begin
      for (int r = 0; r < RECORDS; r++) begin
        if (records_q[r].dir_valid && records_q[r].dir_way == dir_way_t'(w) &&
            records_q[r].dir_set == line_dir_set(line_t'(query_set_i))) begin
          expect_dir_d[w] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_valid_q1 <= 1'b0;
      query_valid_q2 <= 1'b0;
      query_q1       <= '0;
      query_q2       <= '0;
      query_src_q1   <= SRC_TRACKER;
      query_src_q2   <= SRC_TRACKER;
      expect_base_q1 <= '0;
      expect_base_q2 <= '0;
      expect_llc_q1  <= '0;
      expect_dir_q1  <= '0;
      expect_llc_q2  <= '0;
      expect_dir_q2  <= '0;
    end else begin
      query_valid_q1 <= query_valid_i;
      query_valid_q2 <= query_valid_q1;
      query_q1       <= query_set_i;
      query_q2       <= query_q1;
      query_src_q1   <= query_src_i;
      query_src_q2   <= query_src_q1;
      expect_base_q1 <= expect_base_d;
      expect_base_q2 <= expect_base_q1;
      expect_llc_q1  <= expect_llc_d;
      expect_dir_q1  <= expect_dir_d;
      expect_llc_q2  <= expect_llc_q1;
      expect_dir_q2  <= expect_dir_q1;
    end
  end

  // takes from the result of the query two cycles back
  assign take = query_valid_q2 && (take_llc_i || take_dir_i);
  assign take_ok = !take || (32'(take_record_i) < RECORDS &&
      !records_q[take_record_i].llc_valid && !records_q[take_record_i].dir_valid &&
      !(take_llc_i && llc_lock[take_way_i]) && !(take_dir_i && dir_lock[take_dir_way_i]));
  assign spacing_ok = !query_valid_i ||
      (!query_valid_q1 || line_dir_set(line_t'(query_set_i)) != line_dir_set(line_t'(query_q1))) &&
      (!query_valid_q2 || line_dir_set(line_t'(query_set_i)) != line_dir_set(line_t'(query_q2)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
    end else begin
      for (int r = 0; r < RECORDS; r++) begin
        if (drop_llc_i[r]) records_q[r].llc_valid <= 1'b0;
        if (drop_dir_i[r]) records_q[r].dir_valid <= 1'b0;
      end
      if (take && take_ok) begin
        records_q[take_record_i].llc_valid <= take_llc_i;
        records_q[take_record_i].set       <= query_q2;
        records_q[take_record_i].way       <= take_way_i;
        records_q[take_record_i].dir_valid <= take_dir_i;
        records_q[take_record_i].dir_set   <= line_dir_set(line_t'(query_q2));
        records_q[take_record_i].dir_way   <= take_dir_way_i;
      end
    end
  end

  // The watched location is any one, chosen during reset. The proof checks it, because
  // the pairwise check over all records is far slower for the solver.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_set_q     <= watch_set_i;
      watch_way_q     <= watch_way_i;
      watch_dir_way_q <= watch_dir_way_i;
    end
  end

  always_comb begin
    int llc_holders;
    int dir_holders;
    llc_holders = 0;
    dir_holders = 0;
    for (int r = 0; r < RECORDS; r++) begin
      if (records_q[r].llc_valid && records_q[r].set == watch_set_q &&
          records_q[r].way == watch_way_q) begin
        llc_holders++;
      end
      if (records_q[r].dir_valid && records_q[r].dir_set == line_dir_set(line_t'(watch_set_q)) &&
          records_q[r].dir_way == watch_dir_way_q) begin
        dir_holders++;
      end
    end
    llc_watch_ok = llc_holders <= 1;
    dir_watch_ok = dir_holders <= 1;
  end

  // checks
  assign llc_exact_ok = !query_valid_q2 || llc_lock == expect_llc_q2;
  assign dir_exact_ok = !query_valid_q2 || dir_lock == expect_dir_q2;
  assign tracker_unreserved_ok = !query_valid_q2 || query_src_q2 != SRC_TRACKER ||
      llc_lock == expect_base_q2;

  always_comb begin
    llc_owner_ok = 1'b1;
    dir_owner_ok = 1'b1;
    for (int r = 0; r < RECORDS; r++) begin
      for (int o = r + 1; o < RECORDS; o++) begin
        if (records_q[r].llc_valid && records_q[o].llc_valid &&
            records_q[r].set == records_q[o].set && records_q[r].way == records_q[o].way) begin
          llc_owner_ok = 1'b0;
        end
        if (records_q[r].dir_valid && records_q[o].dir_valid &&
            records_q[r].dir_set == records_q[o].dir_set &&
            records_q[r].dir_way == records_q[o].dir_way) begin
          dir_owner_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assume (take_ok);
      assume (spacing_ok);
      assert (llc_exact_ok);
      assert (dir_exact_ok);
      assert (tracker_unreserved_ok);
      assert (llc_watch_ok);
      assert (dir_watch_ok);
    end
  end
`else
  `SOL_ASSERT(fv_take_free, take_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_row_spacing, spacing_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_llc_exact, llc_exact_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_dir_exact, dir_exact_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_tracker_unreserved, tracker_unreserved_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_llc_owner, llc_owner_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_dir_owner, dir_owner_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_llc_watch, llc_watch_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_dir_watch, dir_watch_ok, clk_i, rst_ni)
`endif

endmodule

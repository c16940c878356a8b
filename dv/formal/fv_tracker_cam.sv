`include "sol_assert.svh"

// The harness plays the tracker entries on four lines. A tracker is allocated only when it
// is not busy, runs from its start and frees only while it runs. Secondary lines and the
// memory and slot lines are left out. With USED below TRACKERS only every STRIDE-th
// tracker is allocated, which keeps the proof within reach of the solver.
module fv_tracker_cam
  import sol_pkg::*;
  import sol_tracker_pkg::*;
#(
    parameter int unsigned LINE_BITS = 2,
    parameter int unsigned USED = TRACKERS
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 alloc_valid_i,
    input trk_id_t              alloc_index_i,
    input logic [LINE_BITS-1:0] alloc_line_i,
    input trk_vec_t             free_i,
    input trk_id_t              watch_first_i,
    input trk_id_t              watch_second_i
);

  localparam int unsigned STRIDE = TRACKERS / USED;

  typedef logic [LINE_BITS-1:0] short_line_t;

  trk_vec_t                   busy_q;
  trk_vec_t                   running_q;
  short_line_t [TRACKERS-1:0] short_q;
  line_t       [TRACKERS-1:0] line_of;
  trk_vec_t                   start;
  trk_vec_t                   pending;
  logic                       cam_hit;
  trk_vec_t                   wb_match;
  line_t                      alloc_line;
  trk_id_t                    first_q;
  trk_id_t                    second_q;
  logic                       first_ahead_q;
  logic                       inputs_ok;
  logic                       pair_owner_ok;
  logic                       pair_order_ok;
  logic                       pair_tail_ok;
  trk_vec_t                   tail;
  logic                       owner_ok;

  assign alloc_line = line_t'(alloc_line_i);

  for (genvar t = 0; t < TRACKERS; t++) begin : gen_line
    assign line_of[t] = line_t'(short_q[t]);
  end

  sol_tracker_cam u_cam (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .busy_i          (busy_q),
      .line_i          (line_of),
      .core_i          ('0),
      .sec_valid_i     ('0),
      .sec_line_i      ('0),
      .sec_set_i       ('0),
      .free_i          (free_i),
      .sec_drop_i      ('0),
      .arrive_valid_i  (1'b0),
      .arrive_line_i   ('0),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_index_i   (alloc_index_i),
      .alloc_line_i    (alloc_line),
      .alloc_wb_i      (1'b0),
      .alloc_core_i    ('0),
      .start_o         (start),
      .pending_o       (pending),
      .mem_lines_i     ('0),
      .slot_lines_i    ('0),
      .hand_valid_i    (1'b0),
      .hand_line_i     ('0),
      .cam_valid_i     (1'b0),
      .cam_line_i      ('0),
      .cam_line_valid_i('0),
      .cam_hit_o       (cam_hit),
      .wb_valid_i      (1'b0),
      .wb_core_i       ('0),
      .wb_lacking_i    ('0),
      .wb_match_o      (wb_match)
  );

  // tracker entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      running_q <= '0;
      short_q   <= '0;
    end else begin
      busy_q    <= (busy_q & ~free_i) | (alloc_valid_i ? trk_vec_t'(1) << alloc_index_i : '0);
      running_q <= (running_q & ~free_i) | start;
      if (alloc_valid_i) short_q[alloc_index_i] <= alloc_line_i;
    end
  end

  assign inputs_ok = (!alloc_valid_i || (32'(alloc_index_i) < TRACKERS && !busy_q[alloc_index_i])) &&
      (free_i & ~running_q) == '0 && 32'(first_q) < TRACKERS && 32'(second_q) < TRACKERS &&
      32'(alloc_index_i) % STRIDE == 0 && 32'(alloc_index_i) / STRIDE < USED;

  // The watched pair is any two trackers, chosen during reset. The first is ahead when the
  // second is allocated on its line while the first is busy.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_q  <= watch_first_i;
      second_q <= watch_second_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_ahead_q <= 1'b0;
    end else if (free_i[first_q]) begin
      first_ahead_q <= 1'b0;
    end else if (alloc_valid_i && alloc_index_i == second_q) begin
      first_ahead_q <= busy_q[first_q] && short_q[first_q] == alloc_line_i && first_q != second_q;
    end
  end

  // checks
  assign tail = u_cam.tail_q;
  // a tracker between its compare and its decision is the tail only provisionally
  assign pair_tail_ok = !(first_q != second_q && busy_q[first_q] && busy_q[second_q] &&
                          !pending[first_q] && !pending[second_q] &&
                          tail[first_q] && tail[second_q] && short_q[first_q] == short_q[second_q]);
  assign pair_owner_ok = !(first_q != second_q && running_q[first_q] && running_q[second_q] &&
                           short_q[first_q] == short_q[second_q]);
  // A decision that finds its predecessor freeing in the same cycle starts at once, as an
  // allocation in the free cycle always has, so the start may coincide with the free.
  assign pair_order_ok = !(first_ahead_q && start[second_q] && !free_i[first_q]);

  always_comb begin
    owner_ok = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      for (int o = t + 1; o < TRACKERS; o++) begin
        if (running_q[t] && running_q[o] && short_q[t] == short_q[o]) owner_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && rst_ni) begin
      assume (inputs_ok);
      assert (pair_owner_ok);
      assert (pair_order_ok);
      assert (pair_tail_ok);
    end
  end
`else
  `SOL_ASSERT(fv_inputs, inputs_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_pair_owner, pair_owner_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_pair_order, pair_order_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_pair_tail, pair_tail_ok, clk_i, rst_ni)
  `SOL_ASSERT(fv_owner, owner_ok, clk_i, rst_ni)
`endif

endmodule

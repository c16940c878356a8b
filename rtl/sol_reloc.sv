`include "sol_assert.svh"

module sol_reloc
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // only the search limit and the retired ways are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // bitmap update from the tag row write
    input logic bit_valid_i,
    input set_t bit_set_i,
    input logic bit_value_i,

    // hand-over from the tag pipeline result
    output logic        [RELOC_SLOTS-1:0] slot_free_o,
    input  logic                          take_valid_i,
    input  reloc_take_t                   take_i,

    // move operations and results
    output logic    [RELOC_SLOTS-1:0] op_valid_o,
    output tp_op_t  [RELOC_SLOTS-1:0] op_o,
    input  logic    [RELOC_SLOTS-1:0] op_grant_i,
    input  logic                      res_valid_i,
    input  tp_res_t                   res_i,

    // data array
    input  logic         data_rsp_valid_i,
    input  data_rd_rsp_t data_rsp_i,
    output logic         wr_valid_o,
    output data_wr_t     wr_o,
    input  logic         wr_ready_i,

    // writeback entries
    output logic            wbdata_valid_o,
    output mem_wbdata_t     wbdata_o,
    output logic            wb_release_valid_o,
    output mem_wb_release_t wb_release_o,

    output loc_rec_t    [RELOC_SLOTS-1:0] loc_o,
    output mem_line_t   [RELOC_SLOTS-1:0] lines_o,
    output logic                          idle_o,
    output logic                          hold_o,
    output reloc_skip_t [RELOC_SLOTS-1:0] skip_o,
    output logic                          relocating_o
);

  typedef logic [RELOC_SLOTS-1:0] slot_vec_t;

  // first requester after the last one served
  function automatic slot_id_t next_slot(slot_vec_t requests, slot_id_t last);
    slot_id_t pick;
    slot_id_t candidate;
    pick = last;
    for (int step = RELOC_SLOTS; step >= 1; step--) begin
      candidate = slot_id_t'(last + slot_id_t'(step));
      if (requests[candidate]) begin
        pick = candidate;
      end
    end
    return pick;
  endfunction

  slot_vec_t                         take_valid;
  slot_vec_t                         res_valid;
  slot_vec_t                         beat_valid;
  slot_vec_t                         slot_hold;

  slot_vec_t                         search_valid;
  set_t            [RELOC_SLOTS-1:0] search_home;
  set_t            [RELOC_SLOTS-1:0] search_source;
  slot_vec_t                         search_grant;
  slot_vec_t                         search_done;
  slot_id_t                          search_pick;
  slot_id_t                          search_last_q;
  logic                              result_valid;
  slot_id_t                          result_slot;
  logic                              result_found;
  set_t                              result_set;

  slot_vec_t                         wr_valid;
  data_wr_t        [RELOC_SLOTS-1:0] wr;
  slot_vec_t                         wr_done;
  logic                              wr_hold_q;
  slot_id_t                          wr_owner_q;
  slot_id_t                          wr_last_q;
  slot_id_t                          wr_owner;

  slot_vec_t                         wb_valid;
  slot_vec_t                         wb_release;
  mem_wbdata_t     [RELOC_SLOTS-1:0] wbdata;
  mem_wb_release_t [RELOC_SLOTS-1:0] wb_rel;
  slot_vec_t                         wb_grant;
  slot_id_t                          wb_last_q;
  slot_id_t                          wb_owner;

  // Ways that leave the retired mask were emptied by the walk, but the bits of their sets
  // were written under the old mask, so every bit is set again.
  way_vec_t                          retired_q;
  logic                              bitmap_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else begin
      retired_q <= cfg_i.retired;
    end
  end

  assign bitmap_fill = |(retired_q & ~cfg_i.retired);

  // bitmap and search
  assign search_pick = next_slot(search_valid, search_last_q);

  always_comb begin
    search_grant = '0;
    search_grant[search_pick] = |search_valid;
  end

  sol_reloc_bitmap u_bitmap (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fill_i         (bitmap_fill),
      .bit_valid_i    (bit_valid_i),
      .bit_set_i      (bit_set_i),
      .bit_value_i    (bit_value_i),
      .search_valid_i (|search_valid),
      .search_slot_i  (search_pick),
      .search_home_i  (search_home[search_pick]),
      .search_source_i(search_source[search_pick]),
      .result_valid_o (result_valid),
      .result_slot_o  (result_slot),
      .result_found_o (result_found),
      .result_set_o   (result_set)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_last_q <= slot_id_t'(RELOC_SLOTS - 1);
    end else if (|search_grant) begin
      search_last_q <= search_pick;
    end
  end

  // slots
  for (genvar slot = 0; slot < RELOC_SLOTS; slot++) begin : gen_slot
    assign take_valid[slot] = take_valid_i && take_i.slot == slot_id_t'(slot);
    assign res_valid[slot] = res_valid_i && res_i.src == SRC_SLOT && res_i.tracker == trk_id_t'(slot);
    assign beat_valid[slot] = data_rsp_valid_i && data_rsp_i.dest == DEST_RELOC
        && data_rsp_i.dest_id == trk_id_t'(slot);
    assign search_done[slot] = result_valid && result_slot == slot_id_t'(slot);

    sol_reloc_slot #(
        .INDEX(slot)
    ) u_slot (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .reloc_limit_i  (cfg_i.reloc_limit),
        .take_valid_i   (take_valid[slot]),
        .take_i         (take_i),
        .free_o         (slot_free_o[slot]),
        .search_valid_o (search_valid[slot]),
        .search_home_o  (search_home[slot]),
        .search_source_o(search_source[slot]),
        .search_grant_i (search_grant[slot]),
        .search_done_i  (search_done[slot]),
        .search_found_i (result_found),
        .search_set_i   (result_set),
        .op_valid_o     (op_valid_o[slot]),
        .op_o           (op_o[slot]),
        .op_grant_i     (op_grant_i[slot]),
        .res_valid_i    (res_valid[slot]),
        .res_i          (res_i),
        .beat_valid_i   (beat_valid[slot]),
        .beat_i         (data_rsp_i),
        .wr_valid_o     (wr_valid[slot]),
        .wr_o           (wr[slot]),
        .wr_done_i      (wr_done[slot]),
        .wb_valid_o     (wb_valid[slot]),
        .wb_release_o   (wb_release[slot]),
        .wbdata_o       (wbdata[slot]),
        .wb_rel_o       (wb_rel[slot]),
        .wb_grant_i     (wb_grant[slot]),
        .loc_o          (loc_o[slot]),
        .line_o         (lines_o[slot]),
        .hold_o         (slot_hold[slot]),
        .skip_o         (skip_o[slot])
    );
  end

  // array write port, kept by its owner until accepted
  assign wr_owner = wr_hold_q ? wr_owner_q : next_slot(wr_valid, wr_last_q);
  assign wr_valid_o = |wr_valid;
  assign wr_o = wr[wr_owner];

  always_comb begin
    wr_done = '0;
    wr_done[wr_owner] = wr_valid_o && wr_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_hold_q  <= 1'b0;
      wr_owner_q <= '0;
      wr_last_q  <= slot_id_t'(RELOC_SLOTS - 1);
    end else begin
      wr_hold_q  <= wr_valid_o && !wr_ready_i;
      wr_owner_q <= wr_owner;
      if (wr_valid_o && wr_ready_i) begin
        wr_last_q <= wr_owner;
      end
    end
  end

  // writeback beats and releases, one slot a cycle
  assign wb_owner = next_slot(wb_valid, wb_last_q);
  assign wbdata_valid_o = |wb_valid && !wb_release[wb_owner];
  assign wbdata_o = wbdata[wb_owner];
  assign wb_release_valid_o = |wb_valid && wb_release[wb_owner];
  assign wb_release_o = wb_rel[wb_owner];

  always_comb begin
    wb_grant = '0;
    wb_grant[wb_owner] = |wb_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_last_q <= slot_id_t'(RELOC_SLOTS - 1);
    end else if (|wb_valid) begin
      wb_last_q <= wb_owner;
    end
  end

  assign idle_o = &slot_free_o;
  assign hold_o = |slot_hold;

  // a slot holds the entry of a line it relocates until its pointer is written
  always_comb begin
    relocating_o = 1'b0;
    for (int slot = 0; slot < RELOC_SLOTS; slot++) begin
      relocating_o |= loc_o[slot].dir_valid;
    end
  end

  `SOL_ASSERT_INIT(slots_power_of_two, RELOC_SLOTS >= 2 && (1 << SLOT_W) == RELOC_SLOTS)

  `SOL_ASSERT_KNOWN(take_valid_known, take_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(res_valid_known, res_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(data_rsp_valid_known, data_rsp_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(wr_ready_known, wr_ready_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(op_grant_known, op_grant_i, clk_i, rst_ni)
  `SOL_ASSERT(grant_onehot, $onehot0(op_grant_i), clk_i, rst_ni)
  `SOL_ASSERT(grant_to_valid, (op_grant_i & ~op_valid_o) == '0, clk_i, rst_ni)
  `SOL_ASSERT(take_into_free_slot, take_valid_i |-> slot_free_o[take_i.slot], clk_i, rst_ni)
  `SOL_ASSERT(write_valid_held, wr_valid_o && !wr_ready_i |=> wr_valid_o, clk_i, rst_ni)
  `SOL_ASSERT(write_data_held, wr_valid_o && !wr_ready_i |=> $stable(wr_o), clk_i, rst_ni)
  `SOL_ASSERT(write_owner_requests, wr_hold_q |-> wr_valid[wr_owner_q], clk_i, rst_ni)
  `SOL_ASSERT(one_wb_message, !(wbdata_valid_o && wb_release_valid_o), clk_i, rst_ni)

  for (genvar slot = 0; slot < RELOC_SLOTS; slot++) begin : gen_slot_check
    `SOL_ASSERT(op_valid_held, op_valid_o[slot] && !op_grant_i[slot] |=> op_valid_o[slot], clk_i,
                rst_ni)
    `SOL_ASSERT(op_held, op_valid_o[slot] && !op_grant_i[slot] |=> $stable(op_o[slot]), clk_i,
                rst_ni)
  end

endmodule

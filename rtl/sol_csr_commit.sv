`include "sol_assert.svh"

module sol_csr_commit
  import sol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register writes
    input logic                   write_cfg_i,
    input logic                   write_retire_i,
    input logic                   write_reloc_limit_i,
    input logic                   write_snoop_timeout_i,
    input logic                   write_part_mask_i,
    input part_t                  part_index_i,
    input logic                   write_commit_i,
    input logic  [APB_DATA_W-1:0] apb_pwdata_i,

    // shadow values for reads
    output incl_policy_e                 shadow_incl_o,
    output repl_policy_e                 shadow_repl_o,
    output slice_count_e                 shadow_slices_o,
    output way_vec_t                     shadow_retired_o,
    output way_vec_t     [NUM_PARTS-1:0] shadow_part_mask_o,

    // commit state
    output logic commit_busy_o,
    output logic commit_refused_o,
    output logic commit_full_o,
    output logic commit_load_o,

    // whole-cache command of the register block
    input logic      maint_busy_i,
    input logic      cache_busy_i,
    input maint_op_e cache_op_i,

    // slices and quiesce unit
    output cfg_t                           cfg_o,
    output logic                           quiesce_o,
    input  logic          [NUM_SLICES-1:0] slice_idle_i,
    output logic                           full_req_o,
    output quiesce_jobs_t                  full_jobs_o,
    input  logic                           full_ready_i,
    input  logic                           full_err_i,
    input  logic          [NUM_SLICES-1:0] slice_marked_i,
    input  logic          [NUM_SLICES-1:0] slice_relocating_i,
    input  logic          [NUM_SLICES-1:0] slice_init_done_i,
    output logic                           retire_start_o
);

  // With more retired ways the lines that cores hold, the locks of the trackers and slots and
  // the two sets a search skips could cover every way a relocation may take.
  localparam int unsigned HELD_LINES = DIR_SETS * DIR_WAYS;
  localparam int unsigned BLOCKED_WAYS = HELD_LINES + TRACKERS + RELOC_SLOTS + 1;
  localparam int unsigned KEEP_WAYS = (BLOCKED_WAYS + LLC_SETS - 3) / (LLC_SETS - 2);
  localparam int unsigned RELOC_RETIRE_LIMIT = KEEP_WAYS < LLC_WAYS ? LLC_WAYS - KEEP_WAYS : 0;

  localparam logic [RELOC_LIMIT_W-1:0] RELOC_LIMIT_RESET = 4'd4;
  localparam logic [SNOOP_TIMEOUT_W-1:0] SNOOP_TIMEOUT_RESET = 24'h00_4000;

  // field positions
  localparam int unsigned CFG_INCL_LSB = 0;
  localparam int unsigned CFG_REPL_LSB = 2;
  localparam int unsigned CFG_SLICES_LSB = 4;
  localparam int unsigned CFG_INCL_W = $bits(incl_policy_e);
  localparam int unsigned CFG_REPL_W = $bits(repl_policy_e);
  localparam int unsigned CFG_SLICES_W = $bits(slice_count_e);
  localparam int unsigned COMMIT_START = 0;

  // configuration
  incl_policy_e shadow_incl_d;
  incl_policy_e shadow_incl_q;
  repl_policy_e shadow_repl_d;
  repl_policy_e shadow_repl_q;
  slice_count_e shadow_slices_d;
  slice_count_e shadow_slices_q;
  way_vec_t shadow_retired_d;
  way_vec_t shadow_retired_q;
  way_vec_t [NUM_PARTS-1:0] shadow_part_mask_d;
  way_vec_t [NUM_PARTS-1:0] shadow_part_mask_q;
  incl_policy_e active_incl_d;
  incl_policy_e active_incl_q;
  repl_policy_e active_repl_d;
  repl_policy_e active_repl_q;
  slice_count_e active_slices_d;
  slice_count_e active_slices_q;
  way_vec_t active_retired_d;
  way_vec_t active_retired_q;
  way_vec_t [NUM_PARTS-1:0] active_part_mask_d;
  way_vec_t [NUM_PARTS-1:0] active_part_mask_q;
  logic [RELOC_LIMIT_W-1:0] reloc_limit_d;
  logic [RELOC_LIMIT_W-1:0] reloc_limit_q;
  logic [SNOOP_TIMEOUT_W-1:0] snoop_timeout_d;
  logic [SNOOP_TIMEOUT_W-1:0] snoop_timeout_q;

  // commit
  logic commit_start;
  logic commit_load;
  logic commit_allowed;
  logic commit_busy_d;
  logic commit_busy_q;
  logic commit_armed_d;
  logic commit_armed_q;
  logic commit_refused_d;
  logic commit_refused_q;
  logic commit_legal;
  logic [WAY_W:0] retire_count;
  logic [NUM_PARTS-1:0] part_retired;
  logic                 reloc_retire;
  logic need_flush;
  logic need_absent;
  logic [NUM_SLICES-1:0] active_slice_mask;
  logic marked_in_use;
  logic pipe_go;
  logic commit_req_q;
  logic full_flush_q;
  logic full_absent_q;
  logic commit_full;
  slice_count_e full_slices_q;
  logic retire_start_q;

  // the strobe keeps the register block's name, which the mutant table refers to
  logic write_commit;

  assign write_commit = write_commit_i;

  // commit rules
  always_comb begin
    retire_count = '0;
    for (int w = 0; w < LLC_WAYS; w++) begin
      retire_count += (WAY_W + 1)'(shadow_retired_q[w]);
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_retired[p] = (shadow_part_mask_q[p] & ~shadow_retired_q) == '0;
    end
  end

  // A slot may still place a line of the relocating policy under the configuration after it.
  // The pipelines are empty at the load, so no slot starts a relocation in that cycle.
  assign reloc_retire = shadow_incl_q == POLICY_RELOCATING || active_incl_q == POLICY_RELOCATING ||
      |slice_relocating_i;

  always_comb begin
    unique case (active_slices_q)
      SLICES_4: active_slice_mask = NUM_SLICES'(8'h0F);
      SLICES_2: active_slice_mask = NUM_SLICES'(8'h03);
      default:  active_slice_mask = '1;
    endcase
  end

  assign need_flush = shadow_slices_q != active_slices_q;
  assign need_absent = active_incl_q == POLICY_NON_INCLUSIVE && shadow_incl_q != POLICY_NON_INCLUSIVE;

  // A held line whose absent entry was lost is protected only by its marked set while the
  // policy is non-inclusive, so the policy is not left and no such line changes slice.
  assign marked_in_use = |(slice_marked_i & active_slice_mask) &&
      (need_absent || (need_flush && active_incl_q == POLICY_NON_INCLUSIVE));

  assign commit_legal =
      shadow_incl_q inside {POLICY_RELOCATING, POLICY_CLASSIC, POLICY_NON_INCLUSIVE} &&
      shadow_slices_q inside {SLICES_8, SLICES_4, SLICES_2} &&
      !(reloc_retire && retire_count > (WAY_W + 1)'(RELOC_RETIRE_LIMIT)) &&
      part_retired == '0 && !marked_in_use;

  // The jobs of the full quiesce are chosen at the start. A shadow write during the commit
  // that would need more than they did refuses the load, and so does a flush that met a line
  // it could not move.
  assign commit_allowed = commit_legal &&
      (!need_flush || (full_flush_q && shadow_slices_q == full_slices_q)) &&
      (!need_absent || full_absent_q) && !(full_flush_q && full_err_i);

  // commit sequence
  // slice idle is ignored in the first quiesce cycle, because a slice may still issue in the
  // cycle in which quiesce rises.
  assign commit_start = write_commit && apb_pwdata_i[COMMIT_START] && !commit_busy_q;
  assign commit_load = commit_armed_q && (&slice_idle_i);
  assign commit_full = full_flush_q || full_absent_q;
  assign pipe_go = commit_full ? commit_req_q && full_ready_i : !cache_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_flush_q  <= 1'b0;
      full_absent_q <= 1'b0;
      full_slices_q <= SLICES_8;
      commit_req_q  <= 1'b0;
    end else begin
      if (commit_start) begin
        full_flush_q  <= commit_legal && need_flush;
        full_absent_q <= commit_legal && need_absent;
        full_slices_q <= shadow_slices_q;
      end
      // a whole-cache command ends first and lets the quiesce unit return to idle
      if (commit_load) begin
        commit_req_q <= 1'b0;
      end else if (commit_busy_q && commit_full && !maint_busy_i && !full_ready_i) begin
        commit_req_q <= 1'b1;
      end
    end
  end

  assign full_req_o = commit_req_q || (cache_busy_i && (&slice_init_done_i));

  always_comb begin
    full_jobs_o = '0;
    if (cache_busy_i) begin
      full_jobs_o.cache = 1'b1;
      full_jobs_o.op = cache_op_i;
    end else begin
      full_jobs_o.absent = full_absent_q;
      full_jobs_o.flush  = full_flush_q;
      full_jobs_o.slices = full_slices_q;
    end
  end

  always_comb begin
    commit_busy_d = commit_busy_q;
    commit_armed_d = quiesce_o && !commit_load;
    commit_refused_d = commit_refused_q;
    if (commit_start) begin
      commit_busy_d = 1'b1;
    end
    if (commit_load) begin
      commit_busy_d = 1'b0;
      commit_refused_d = !commit_allowed;
    end
  end

  // shadow and immediate registers
  always_comb begin
    shadow_incl_d = shadow_incl_q;
    shadow_repl_d = shadow_repl_q;
    shadow_slices_d = shadow_slices_q;
    shadow_retired_d = shadow_retired_q;
    shadow_part_mask_d = shadow_part_mask_q;
    reloc_limit_d = reloc_limit_q;
    snoop_timeout_d = snoop_timeout_q;
    if (write_cfg_i) begin
      shadow_incl_d   = incl_policy_e'(apb_pwdata_i[CFG_INCL_LSB+:CFG_INCL_W]);
      shadow_repl_d   = repl_policy_e'(apb_pwdata_i[CFG_REPL_LSB+:CFG_REPL_W]);
      shadow_slices_d = slice_count_e'(apb_pwdata_i[CFG_SLICES_LSB+:CFG_SLICES_W]);
    end
    if (write_retire_i) begin
      shadow_retired_d = apb_pwdata_i[LLC_WAYS-1:0];
    end
    if (write_part_mask_i) begin
      shadow_part_mask_d[part_index_i] = apb_pwdata_i[LLC_WAYS-1:0];
    end
    if (write_reloc_limit_i) begin
      reloc_limit_d = apb_pwdata_i[RELOC_LIMIT_W-1:0];
    end
    if (write_snoop_timeout_i) begin
      snoop_timeout_d = apb_pwdata_i[SNOOP_TIMEOUT_W-1:0];
    end
  end

  // active copies
  always_comb begin
    active_incl_d = active_incl_q;
    active_repl_d = active_repl_q;
    active_slices_d = active_slices_q;
    active_retired_d = active_retired_q;
    active_part_mask_d = active_part_mask_q;
    if (commit_load && commit_allowed) begin
      active_incl_d = shadow_incl_q;
      active_repl_d = shadow_repl_q;
      active_slices_d = shadow_slices_q;
      active_retired_d = shadow_retired_q;
      active_part_mask_d = shadow_part_mask_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_incl_q <= POLICY_RELOCATING;
      shadow_repl_q <= REPL_SRRIP;
      shadow_slices_q <= SLICES_8;
      shadow_retired_q <= '0;
      shadow_part_mask_q <= '1;
      active_incl_q <= POLICY_RELOCATING;
      active_repl_q <= REPL_SRRIP;
      active_slices_q <= SLICES_8;
      active_retired_q <= '0;
      active_part_mask_q <= '1;
      reloc_limit_q <= RELOC_LIMIT_RESET;
      snoop_timeout_q <= SNOOP_TIMEOUT_RESET;
      commit_busy_q <= 1'b0;
      commit_armed_q <= 1'b0;
      commit_refused_q <= 1'b0;
    end else begin
      shadow_incl_q <= shadow_incl_d;
      shadow_repl_q <= shadow_repl_d;
      shadow_slices_q <= shadow_slices_d;
      shadow_retired_q <= shadow_retired_d;
      shadow_part_mask_q <= shadow_part_mask_d;
      active_incl_q <= active_incl_d;
      active_repl_q <= active_repl_d;
      active_slices_q <= active_slices_d;
      active_retired_q <= active_retired_d;
      active_part_mask_q <= active_part_mask_d;
      reloc_limit_q <= reloc_limit_d;
      snoop_timeout_q <= snoop_timeout_d;
      commit_busy_q <= commit_busy_d;
      commit_armed_q <= commit_armed_d;
      commit_refused_q <= commit_refused_d;
    end
  end

  assign quiesce_o = commit_busy_q && pipe_go;

  // the walk starts once the slices see the new mask, and only when ways were added to it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_start_q <= 1'b0;
    end else begin
      retire_start_q <= commit_load && commit_allowed && |(shadow_retired_q & ~active_retired_q);
    end
  end

  assign retire_start_o = retire_start_q;

  always_comb begin
    cfg_o = '0;
    cfg_o.incl = active_incl_q;
    cfg_o.repl = active_repl_q;
    cfg_o.slices = active_slices_q;
    cfg_o.retired = active_retired_q;
    cfg_o.part_mask = active_part_mask_q;
    cfg_o.reloc_limit = reloc_limit_q;
    cfg_o.snoop_timeout = snoop_timeout_q;
  end

  assign shadow_incl_o = shadow_incl_q;
  assign shadow_repl_o = shadow_repl_q;
  assign shadow_slices_o = shadow_slices_q;
  assign shadow_retired_o = shadow_retired_q;
  assign shadow_part_mask_o = shadow_part_mask_q;
  assign commit_busy_o = commit_busy_q;
  assign commit_refused_o = commit_refused_q;
  assign commit_full_o = commit_full;
  assign commit_load_o = commit_load;

  // assertions
  `SOL_ASSERT_KNOWN(cfg_known, {cfg_o, quiesce_o}, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(slice_status_known, {slice_idle_i, slice_init_done_i}, clk_i, rst_ni)
  `SOL_ASSERT(active_changes_when_idle, !$stable({active_incl_q, active_repl_q, active_slices_q,
                                                  active_retired_q, active_part_mask_q}) |-> $past
                                        (quiesce_o && (&slice_idle_i)), clk_i, rst_ni)
  `SOL_ASSERT(quiesce_ends_at_load, $fell(quiesce_o) |-> $past(commit_load), clk_i, rst_ni)
  `SOL_ASSERT(armed_only_when_busy, commit_armed_q |-> commit_busy_q, clk_i, rst_ni)
  `SOL_ASSERT(
      active_policy_built,
      cfg_o.incl inside {POLICY_RELOCATING, POLICY_CLASSIC, POLICY_NON_INCLUSIVE} && cfg_o.slices inside {SLICES_8, SLICES_4, SLICES_2},
      clk_i, rst_ni)
  `SOL_ASSERT(slices_change_after_flush, active_slices_q != $past(active_slices_q) |-> $past
                                         (full_ready_i && full_flush_q), clk_i, rst_ni)
  `SOL_ASSERT(policy_exit_after_walk,
              $past(active_incl_q)
              == POLICY_NON_INCLUSIVE && active_incl_q != POLICY_NON_INCLUSIVE |-> $past
              (full_ready_i && full_absent_q), clk_i, rst_ni)
  `SOL_ASSERT(full_quiesce_before_load, quiesce_o && commit_full |-> full_ready_i, clk_i, rst_ni)
  `SOL_ASSERT(full_request_held, full_req_o && !full_ready_i |=> full_req_o, clk_i, rst_ni)
  `SOL_ASSERT(one_full_request, !(commit_req_q && cache_busy_i), clk_i, rst_ni)

endmodule

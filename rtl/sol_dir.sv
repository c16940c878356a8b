`include "sol_assert.svh"

module sol_dir
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // initialization
    input logic          init_valid_i,
    input dir_row_addr_t init_row_i,

    // read, one cycle after issue
    input logic     read_valid_i,
    input dir_set_t read_dir_set_i,

    // lookup, three cycles after issue, and the line of the operation a cycle behind it
    input  line_t        next_line_i,
    input  logic         look_valid_i,
    input  line_t        look_line_i,
    input  dir_way_vec_t lock_i,
    output dir_look_t    look_o,

    // write register load, five cycles after issue
    input logic         write_valid_i,
    input dir_set_t     write_dir_set_i,
    input dir_entries_t write_entries_i,
    input dir_way_vec_t write_quarantine_i,
    input dir_plru_t    write_plru_i,
    input logic         write_mark_i,

    // marked sets, cleared at the end of a whole-cache invalidation
    input  logic job_cache_i,
    input  logic marks_clear_i,
    output logic marked_o
);

  typedef struct packed {
    logic     valid;
    dir_set_t dir_set;
  } pending_t;

  typedef struct packed {
    logic     valid;
    logic     fresh;
    dir_set_t dir_set;
  } marked_t;

  pending_t wr_q;
  pending_t hist_q;
  logic mark_q;
  dir_row_t wr_row_q;
  dir_row_t hist_row_q;
  dir_dec_row_t wr_dec_q;
  dir_dec_row_t hist_dec_q;
  dir_row_t write_row;
  dir_dec_row_t look_row;
  dir_set_t look_dir_set;
  dir_row_t [BANKS-1:0] bank_rdata;
  marked_t [MARKED_SETS-1:0] marked_q;
  logic marked_whole_q;
  logic whole_fresh_q;

  assign look_dir_set = line_dir_set(look_line_i);

  // banks
  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    logic          init;
    logic          write;
    logic          read;
    logic          req;
    dir_row_addr_t addr;
    dir_row_t      wdata;

    assign init = init_valid_i;
    assign write = wr_q.valid && wr_q.dir_set[BANK_W-1:0] == bank_t'(b);
    assign read = read_valid_i && read_dir_set_i[BANK_W-1:0] == bank_t'(b);
    assign req = init || write || read;
    assign addr  = init ? init_row_i : write ? wr_q.dir_set[DIR_SET_BITS-1:BANK_W] : read_dir_set_i[DIR_SET_BITS-1:BANK_W];
    assign wdata = init ? '0 : wr_row_q;

    sol_ram_1p #(
        .WIDTH  (DIR_ROW_W),
        .DEPTH  (DIR_ROWS),
        .OUT_REG(1'b0)
    ) u_dir_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (init || write),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[b])
    );

    `SOL_ASSERT(no_read_while_written, !(read && (write || init)), clk_i, rst_ni)
  end

  // bank select registered one-hot, decode before the output register
  logic         [BANKS-1:0] bank_select_q;
  logic                     out_valid_q;
  dir_row_t                 ram_row;
  dir_dec_row_t             ram_dec;
  dir_dec_row_t             ram_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_select_q <= '0;
      out_valid_q   <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        bank_select_q[b] <= read_valid_i && read_dir_set_i[BANK_W-1:0] == bank_t'(b);
      end
      out_valid_q <= read_valid_i;
    end
  end

  always_comb begin
    ram_row = '0;
    for (int b = 0; b < BANKS; b++) begin
      ram_row |= bank_select_q[b] ? bank_rdata[b] : '0;
    end
  end

  sol_dir_row_dec u_row_dec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(out_valid_q),
      .row_i  (ram_row),
      .row_o  (ram_dec)
  );

  always_ff @(posedge clk_i) begin
    ram_dec_q <= ram_dec;
  end

  // Forwarding from the two rows written after this row was read. The sets are compared a
  // cycle early, against the operations that will be in the write register and its copy.
  logic fwd_wr_q;
  logic fwd_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_wr_q   <= 1'b0;
      fwd_hist_q <= 1'b0;
    end else begin
      fwd_wr_q   <= write_dir_set_i == line_dir_set(next_line_i);
      fwd_hist_q <= wr_q.valid && wr_q.dir_set == line_dir_set(next_line_i);
    end
  end

  always_comb begin
    if (wr_q.valid && fwd_wr_q) begin
      look_row = wr_dec_q;
    end else if (fwd_hist_q) begin
      look_row = hist_dec_q;
    end else begin
      look_row = ram_dec_q;
    end
  end

  dir_entries_t entries;
  dir_way_vec_t quarantine;
  dir_way_vec_t hit;
  dir_way_vec_t free_candidates;
  dir_way_vec_t victim_candidates;
  dir_plru_t plru;
  logic set_marked;

  assign entries    = look_row.entries;
  assign quarantine = look_row.quarantine;
  assign plru       = look_row.plru;

  // compare and classes

  always_comb begin
    for (int e = 0; e < DIR_WAYS; e++) begin
      hit[e] = !quarantine[e] && entries[e].valid && entries[e].tag == line_dir_tag(look_line_i);
      free_candidates[e] = !quarantine[e] && !lock_i[e] && !entries[e].valid;
      victim_candidates[e] = !quarantine[e] && !lock_i[e] && entries[e].valid;
    end
  end

  // A row that holds a quarantined entry counts as marked before its set is recorded,
  // because the pass that finds the error decides before the record is written.
  always_comb begin
    set_marked = marked_whole_q || |quarantine;
    for (int m = 0; m < MARKED_SETS; m++) begin
      set_marked |= marked_q[m].valid && marked_q[m].dir_set == look_dir_set;
    end
  end

  assign look_o.entries           = entries;
  assign look_o.quarantine        = quarantine;
  assign look_o.plru              = plru;
  assign look_o.hit               = |hit;
  assign look_o.hit_way           = first_way(hit);
  assign look_o.free_valid        = |free_candidates;
  assign look_o.free_way          = first_way(free_candidates);
  assign look_o.victim_valid      = |victim_candidates;
  assign look_o.victim_way        = plru_pick(plru, victim_candidates);
  assign look_o.lock              = lock_i;
  assign look_o.marked            = set_marked;

  always_comb begin
    marked_o = marked_whole_q;
    for (int m = 0; m < MARKED_SETS; m++) begin
      marked_o |= marked_q[m].valid;
    end
  end
  assign look_o.err               = look_row.err;

  // encode
  for (genvar e = 0; e < DIR_WAYS; e++) begin : gen_encode
    sol_dir_ecc_enc u_enc (
        .entry_i     (write_entries_i[e]),
        .quarantine_i(write_quarantine_i[e]),
        .code_o      (write_row[e*DIR_CODE_W+:DIR_CODE_W])
    );
  end

  assign write_row[DIR_WAYS*DIR_CODE_W+:DIR_REPL_W] = write_plru_i;

  // write register and the one-cycle-old copy that forwarding also reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q   <= '0;
      hist_q <= '0;
    end else begin
      wr_q.valid   <= write_valid_i;
      wr_q.dir_set <= write_dir_set_i;
      hist_q       <= wr_q;
    end
  end

  // the written row is kept decoded as well, without an error since it was encoded from it
  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      wr_row_q            <= write_row;
      wr_dec_q.entries    <= write_entries_i;
      wr_dec_q.quarantine <= write_quarantine_i;
      wr_dec_q.plru       <= write_plru_i;
      wr_dec_q.err        <= '0;
    end
    hist_row_q <= wr_row_q;
    hist_dec_q <= wr_dec_q;
  end

  // marked sets
  logic        mark_known;
  logic        mark_room;
  int unsigned mark_slot;

  always_comb begin
    mark_known = marked_whole_q;
    mark_room  = 1'b0;
    mark_slot  = 0;
    for (int m = MARKED_SETS - 1; m >= 0; m--) begin
      mark_known |= marked_q[m].valid && marked_q[m].dir_set == wr_q.dir_set;
      if (!marked_q[m].valid) begin
        mark_room = 1'b1;
        mark_slot = m;
      end
    end
  end

  // The record is taken from the write register, a cycle after the row write is decided,
  // which keeps the line compare's cancel out of it. Until then the quarantined entry in the
  // written or forwarded row marks the set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= 1'b0;
    end else begin
      mark_q <= write_mark_i;
    end
  end

  // A mark raised while a whole-cache invalidation runs is fresh and survives its clear, because
  // the job may already have passed the lines it protects. A mark raised again on a recorded
  // set, or absorbed by the whole-slice mark, makes that record fresh.
  logic mark_raise;

  assign mark_raise = wr_q.valid && mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q       <= '0;
      marked_whole_q <= 1'b0;
      whole_fresh_q  <= 1'b0;
    end else if (marks_clear_i) begin
      for (int m = 0; m < MARKED_SETS; m++) begin
        if (!marked_q[m].fresh) begin
          marked_q[m].valid <= 1'b0;
        end
        marked_q[m].fresh <= 1'b0;
      end
      if (!whole_fresh_q) begin
        marked_whole_q <= 1'b0;
      end
      whole_fresh_q <= 1'b0;
    end else if (mark_raise && !mark_known) begin
      if (mark_room) begin
        marked_q[mark_slot].valid   <= 1'b1;
        marked_q[mark_slot].fresh   <= job_cache_i;
        marked_q[mark_slot].dir_set <= wr_q.dir_set;
      end else begin
        marked_whole_q <= 1'b1;
        whole_fresh_q  <= job_cache_i;
      end
    end else if (mark_raise && job_cache_i) begin
      for (int m = 0; m < MARKED_SETS; m++) begin
        if (marked_q[m].valid && marked_q[m].dir_set == wr_q.dir_set) begin
          marked_q[m].fresh <= 1'b1;
        end
      end
      if (marked_whole_q) begin
        whole_fresh_q <= 1'b1;
      end
    end
  end

  `SOL_ASSERT(single_dir_hit, look_valid_i |-> $onehot0(hit), clk_i, rst_ni)
  `SOL_ASSERT(clear_not_beside_raise, marks_clear_i |-> !mark_raise, clk_i, rst_ni)
  `SOL_ASSERT(free_entry_unlocked,
              look_valid_i && look_o.free_valid |-> free_candidates[look_o.free_way], clk_i, rst_ni)
  `SOL_ASSERT(victim_entry_unlocked,
              look_valid_i && look_o.victim_valid |-> victim_candidates[look_o.victim_way], clk_i,
              rst_ni)
  `SOL_ASSERT(
      forward_match_early,
      look_valid_i |-> fwd_wr_q == (wr_q.dir_set == look_dir_set) && fwd_hist_q == (hist_q.valid && hist_q.dir_set == look_dir_set),
      clk_i, rst_ni)
  `SOL_ASSERT(
      forward_sources_exclusive,
      look_valid_i |-> !(wr_q.valid && wr_q.dir_set == look_dir_set && hist_q.valid && hist_q.dir_set == look_dir_set),
      clk_i, rst_ni)

`ifndef SYNTHESIS
  // the decoded copy of the write register must be the decode of its encoded row
  dir_dec_row_t wr_check;

  sol_dir_row_dec u_wr_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr_q.valid),
      .row_i  (wr_row_q),
      .row_o  (wr_check)
  );

  `SOL_ASSERT(forwarded_copy_decodes,
              wr_q.valid |-> wr_check.entries == wr_dec_q.entries &&
                  wr_check.quarantine == wr_dec_q.quarantine && wr_check.plru == wr_dec_q.plru &&
                  !wr_check.err.valid,
              clk_i, rst_ni)

  // a forwarded row must be exactly what the bank now holds
  for (genvar b = 0; b < BANKS; b++) begin : gen_forward_check
    `SOL_ASSERT(forwarded_row_in_ram,
                hist_q.valid && hist_q.dir_set[BANK_W-1:0] == bank_t'(b) |->
                    gen_bank[b].u_dir_ram.backdoor_read(
                    32'(hist_q.dir_set[DIR_SET_BITS-1:BANK_W])
                ) == hist_row_q,
                clk_i, rst_ni)
  end
`endif

endmodule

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

    output logic marked_o
);

  typedef struct packed {
    logic     valid;
    dir_set_t dir_set;
  } pending_t;

  typedef struct packed {
    logic     valid;
    dir_set_t dir_set;
  } marked_t;

  pending_t wr_q;
  pending_t hist_q;
  logic mark_q;
  dir_row_t wr_row_q;
  dir_row_t hist_row_q;
  dir_row_t write_row;
  dir_row_t look_row;
  dir_set_t look_dir_set;
  dir_row_t [BANKS-1:0] bank_rdata;
  marked_t [MARKED_SETS-1:0] marked_q;
  logic marked_whole_q;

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
        .WIDTH(DIR_ROW_W),
        .DEPTH(DIR_ROWS)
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
      look_row = wr_row_q;
    end else if (fwd_hist_q) begin
      look_row = hist_row_q;
    end else begin
      look_row = bank_rdata[look_dir_set[BANK_W-1:0]];
    end
  end

  // decode
  dir_entries_t entries;
  dir_way_vec_t single;
  dir_way_vec_t double;
  dir_way_vec_t marked;
  dir_way_vec_t quarantine;
  dir_way_vec_t hit;
  dir_way_vec_t free_candidates;
  dir_way_vec_t victim_candidates;
  logic [DIR_WAYS-1:0][DIR_ECC_W-1:0] syndrome;
  dir_plru_t plru;
  dir_way_t err_way;
  logic set_marked;

  assign plru = look_row[DIR_WAYS*DIR_CODE_W+:DIR_REPL_W];

  for (genvar e = 0; e < DIR_WAYS; e++) begin : gen_entry
    sol_dir_ecc_dec u_dec (
        .code_i       (look_row[e*DIR_CODE_W+:DIR_CODE_W]),
        .entry_o      (entries[e]),
        .syndrome_o   (syndrome[e]),
        .single_o     (single[e]),
        .double_o     (double[e]),
        .quarantined_o(marked[e])
    );
  end

  // compare and classes
  assign quarantine = marked | double;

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

  assign err_way                  = |double ? first_way(double) : first_way(single);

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
  assign look_o.err.valid         = |double || |single;
  assign look_o.err.uncorrectable = |double;
  assign look_o.err.way           = err_way;
  assign look_o.err.syndrome      = SYNDROME_W'(syndrome[err_way]);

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

  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      wr_row_q <= write_row;
    end
    hist_row_q <= wr_row_q;
  end

  // marked sets, cleared only by reset until whole-cache maintenance exists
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q       <= '0;
      marked_whole_q <= 1'b0;
    end else if (wr_q.valid && mark_q && !mark_known) begin
      if (mark_room) begin
        marked_q[mark_slot].valid   <= 1'b1;
        marked_q[mark_slot].dir_set <= wr_q.dir_set;
      end else begin
        marked_whole_q <= 1'b1;
      end
    end
  end

  `SOL_ASSERT(single_dir_hit, look_valid_i |-> $onehot0(hit), clk_i, rst_ni)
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

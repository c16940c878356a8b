`include "sol_assert.svh"

module sol_data
  import sol_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     rd_valid_i,
    input  data_rd_t                 rd_i,
    output data_room_t               rd_free_o,
    output logic                     rsp_next_valid_o,
    output data_rd_t                 rsp_next_o,
    output logic                     rsp_valid_o,
    output data_rd_rsp_t             rsp_o,
    output wb_mask_t                 wb_pend_o,
    input  logic         [BANKS-1:0] wr_valid_i,
    input  data_wr_t     [BANKS-1:0] wr_i,
    output logic         [BANKS-1:0] wr_ready_o,
    output logic         [BANKS-1:0] wr_wait_o,
    output err_rec_t                 err_o
);

  localparam int unsigned ROWS = LLC_SETS / BANKS * LLC_WAYS * BEATS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned KEY_W = BANK_W + ROW_W;
  localparam int unsigned WAIT_LIMIT = 4;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 2);
  localparam int unsigned SCRUB_DEPTH = 2;
  localparam int unsigned WORD_INDEX_W = $clog2(WORDS);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [KEY_W-1:0] key_t;

  // a key holds the sub-bank above the row {set[high:2], way, beat}
  function automatic key_t key_of(set_t set, way_t way, logic beat);
    return {set[BANK_W-1:0], set[LLC_SET_BITS-1:BANK_W], way, beat};
  endfunction

  // ready from the first cycle after reset, so nothing is taken while in reset
  logic                                          active_q;

  // read queue, oldest entry first
  data_rd_t   [  DATA_QUEUE-1:0]                 queue_q;
  data_rd_t   [  DATA_QUEUE-1:0]                 queue_d;
  logic       [  DATA_QUEUE-1:0]                 queue_valid_q;
  logic       [  DATA_QUEUE-1:0]                 queue_valid_d;
  logic       [  DATA_QUEUE_W:0]                 queue_count_q;
  logic       [  DATA_QUEUE_W:0]                 queue_tail;
  bank_t                                         head_bank;
  logic       [       BANKS-1:0][DATA_QUEUE-1:0] queue_same_line;
  logic                                          queue_pop;
  logic                                          queue_push;
  logic                                          head_wait_q;
  wb_mask_t                                      wb_pend_q;

  // read schedule
  logic                                          start;
  logic                                          bypass;
  logic                                          bypass_ready;
  data_rd_t                                      start_rd;
  bank_t                                         arrive_bank;
  row_t                                          read_row;
  key_t                                          follow_key;
  row_t                                          next_read_row;
  logic                                          follow_valid_q;
  data_rd_t                                      follow_q;
  logic       [       BANKS-1:0]                 read_next;
  logic       [       BANKS-1:0]                 read_held;
  logic       [       BANKS-1:0]                 read_arrive;

  // read stages: on the wrapper pins, on the macro pins, in the macro, in the group register
  logic                                          issue_valid_q;
  data_rd_t                                      issue_q;
  logic                                          issue_beat_q;
  logic                                          dist_valid_q;
  data_rd_t                                      dist_q;
  logic                                          dist_beat_q;
  logic                                          dist_stale_q;
  logic                                          macro_valid_q;
  data_rd_t                                      macro_q;
  logic                                          macro_beat_q;
  logic                                          macro_stale_q;
  logic                                          out_valid_q;
  data_rd_t                                      out_q;
  logic                                          out_beat_q;
  logic                                          out_stale_q;
  key_t                                          issue_key;
  key_t                                          dist_key;
  key_t                                          macro_key;
  key_t                                          out_key;

  // writes, port b to sub-bank b
  row_t       [       BANKS-1:0]                 write_addr;
  logic       [       BANKS-1:0]                 write_blocked;
  logic       [       BANKS-1:0]                 write_refused;
  logic       [       BANKS-1:0]                 write_line_queued;
  logic       [       BANKS-1:0][DATA_ROW_W-1:0] write_code;
  logic       [       BANKS-1:0]                 write_to;
  logic       [       BANKS-1:0][    WAIT_W-1:0] wait_count_q;
  logic       [       BANKS-1:0]                 wait_q;

  // scrub queue
  logic       [ SCRUB_DEPTH-1:0]                 scrub_valid_q;
  data_wr_t   [ SCRUB_DEPTH-1:0]                 scrub_q;
  key_t       [ SCRUB_DEPTH-1:0]                 scrub_key;
  logic       [ SCRUB_DEPTH-1:0]                 scrub_cancel;
  logic       [ SCRUB_DEPTH-1:0]                 scrub_eligible;
  logic       [ SCRUB_DEPTH-1:0]                 scrub_eligible_read;
  logic       [ SCRUB_DEPTH-1:0]                 scrub_issue;
  logic       [ SCRUB_DEPTH-1:0]                 scrub_issue_idle;
  logic       [ SCRUB_DEPTH-1:0]                 scrub_issue_read;
  logic       [ SCRUB_DEPTH-1:0]                 scrub_free;
  logic       [ SCRUB_DEPTH-1:0]                 scrub_slot;
  logic       [ SCRUB_DEPTH-1:0][DATA_ROW_W-1:0] scrub_code;
  logic       [       BANKS-1:0]                 scrub_to;
  logic       [       BANKS-1:0]                 scrub_here;
  row_t       [       BANKS-1:0]                 scrub_row;
  logic       [       BANKS-1:0][DATA_ROW_W-1:0] scrub_bank_code;
  logic                                          scrub_enqueue;
  data_wr_t                                      scrub_entry;

  // sub-bank pins
  logic       [       BANKS-1:0]                 pin_req_q;
  logic       [       BANKS-1:0]                 pin_we_q;
  row_t       [       BANKS-1:0]                 pin_addr_q;
  logic       [       BANKS-1:0][DATA_ROW_W-1:0] pin_wdata_q;
  logic       [       BANKS-1:0][DATA_ROW_W-1:0] bank_rdata;

  // correction
  beat_data_t                                    fixed_data;
  poison_t                                       fixed_poison;
  logic       [       WORDS-1:0]                 word_single;
  logic       [       WORDS-1:0]                 word_double;
  logic       [       WORDS-1:0][DATA_ECC_W-1:0] word_syndrome;
  logic                                          out_error;
  logic       [WORD_INDEX_W-1:0]                 report_word;
  err_rec_t                                      err_d;
  err_rec_t                                      err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // writes first
  // The ready comes from registers and the port's own set and way, never from rd_valid_i,
  // which arrives late behind the line compare. A read that meets an accepted write on its
  // sub-bank waits instead.
  assign head_bank = queue_q[0].set[BANK_W-1:0];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      write_addr[bank] = {wr_i[bank].set[LLC_SET_BITS-1:BANK_W], wr_i[bank].way, wr_i[bank].beat};
      for (int unsigned slot = 0; slot < DATA_QUEUE; slot++) begin
        queue_same_line[bank][slot] = queue_valid_q[slot] && queue_q[slot].set == wr_i[bank].set &&
            queue_q[slot].way == wr_i[bank].way;
      end
    end
  end

  // a write of a line whose read still waits would overtake it and change the data it returns
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      write_blocked[bank] = !active_q ||
          (follow_valid_q && follow_key[ROW_W+:BANK_W] == bank_t'(bank)) ||
          (head_wait_q && head_bank == bank_t'(bank));
      write_line_queued[bank] = |queue_same_line[bank];
      wr_ready_o[bank] = !write_blocked[bank] && !write_line_queued[bank];
      write_to[bank] = wr_valid_i[bank] && wr_ready_o[bank];
      write_refused[bank] = wr_valid_i[bank] && !wr_ready_o[bank];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_write_enc
    sol_data_ecc_enc u_write_enc (
        .data_i  (wr_i[bank].data),
        .poison_i(wr_i[bank].poison),
        .code_o  (write_code[bank])
    );
  end

  // read start
  // One read starts every two cycles at most, the oldest queued one, else the arriving one. A
  // younger queued read never needs to pass the oldest, because the oldest can only be held
  // back by a write in its first cycle at the head, when it is the only entry.
  assign queue_pop = queue_valid_q[0] && !follow_valid_q && !write_to[head_bank];
  assign arrive_bank = rd_i.set[BANK_W-1:0];
  assign bypass_ready = !follow_valid_q && !queue_pop && !write_to[arrive_bank];
  assign bypass = rd_valid_i && bypass_ready;
  assign start = queue_pop || bypass;
  assign queue_push = rd_valid_i && !bypass_ready;
  assign start_rd = queue_pop ? queue_q[0] : rd_i;

  // queue update
  assign queue_tail = queue_count_q - (DATA_QUEUE_W + 1)'(queue_pop);

  always_comb begin
    queue_d = queue_q;
    queue_valid_d = queue_valid_q;
    if (queue_pop) begin
      for (int unsigned slot = 0; slot + 1 < DATA_QUEUE; slot++) begin
        queue_d[slot] = queue_q[slot+1];
        queue_valid_d[slot] = queue_valid_q[slot+1];
      end
      queue_valid_d[DATA_QUEUE-1] = 1'b0;
    end
    for (int unsigned slot = 0; slot < DATA_QUEUE; slot++) begin
      if (queue_push && queue_tail == (DATA_QUEUE_W + 1)'(slot)) begin
        queue_d[slot] = rd_i;
        queue_valid_d[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_count_q <= '0;
      head_wait_q   <= 1'b0;
    end else begin
      queue_valid_q <= queue_valid_d;
      queue_count_q <= queue_tail + (DATA_QUEUE_W + 1)'(queue_push);
      head_wait_q   <= queue_valid_q[0] && !queue_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  assign rd_free_o = (DATA_QUEUE_W + 1)'(DATA_QUEUE) - queue_count_q;

  // beat 0 is on the pins in the cycle after the start and beat 1 in the cycle after that
  // rd_valid_i arrives late behind the victim line check, so it only enters the last gate of
  // each read select. No read starts while a beat 1 follows, so the row select needs no start.
  assign read_row = {start_rd.set[LLC_SET_BITS-1:BANK_W], start_rd.way, 1'b0};
  assign follow_key = key_of(follow_q.set, follow_q.way, 1'b1);
  assign next_read_row = follow_valid_q ? follow_key[ROW_W-1:0] : read_row;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      read_held[bank] = (queue_pop && head_bank == bank_t'(bank)) ||
          (follow_valid_q && follow_key[ROW_W+:BANK_W] == bank_t'(bank));
      read_arrive[bank] = bypass_ready && arrive_bank == bank_t'(bank);
      read_next[bank] = read_held[bank] || (rd_valid_i && read_arrive[bank]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_valid_q <= 1'b0;
      follow_q       <= '0;
    end else begin
      follow_valid_q <= start;
      if (!follow_valid_q) begin
        follow_q <= start_rd;
      end
    end
  end

  // writeback entries whose array beats are still to come
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pend_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        if (rd_valid_i && rd_i.dest == DEST_WB && rd_i.dest_id == trk_id_t'(entry)) begin
          wb_pend_q[entry] <= 1'b1;
        end else if (out_valid_q && out_beat_q && out_q.dest == DEST_WB &&
                     out_q.dest_id == trk_id_t'(entry)) begin
          wb_pend_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign wb_pend_o = wb_pend_q;

  // read stages
  // a write that lands after a read's pin cycle makes that read's scrub stale
  function automatic logic written(key_t key);
    return write_to[key[ROW_W+:BANK_W]] && write_addr[key[ROW_W+:BANK_W]] == key[ROW_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_q       <= '0;
      issue_beat_q  <= 1'b0;
      dist_valid_q  <= 1'b0;
      dist_q        <= '0;
      dist_beat_q   <= 1'b0;
      dist_stale_q  <= 1'b0;
      macro_valid_q <= 1'b0;
      macro_q       <= '0;
      macro_beat_q  <= 1'b0;
      macro_stale_q <= 1'b0;
      out_valid_q   <= 1'b0;
      out_q         <= '0;
      out_beat_q    <= 1'b0;
      out_stale_q   <= 1'b0;
    end else begin
      issue_valid_q <= start || follow_valid_q;
      issue_q       <= follow_valid_q ? follow_q : start_rd;
      issue_beat_q  <= follow_valid_q;
      dist_valid_q  <= issue_valid_q;
      dist_q        <= issue_q;
      dist_beat_q   <= issue_beat_q;
      dist_stale_q  <= written(issue_key);
      macro_valid_q <= dist_valid_q;
      macro_q       <= dist_q;
      macro_beat_q  <= dist_beat_q;
      macro_stale_q <= dist_stale_q || written(dist_key);
      out_valid_q   <= macro_valid_q;
      out_q         <= macro_q;
      out_beat_q    <= macro_beat_q;
      out_stale_q   <= macro_stale_q || written(macro_key);
    end
  end

  assign issue_key = key_of(issue_q.set, issue_q.way, issue_beat_q);
  assign dist_key  = key_of(dist_q.set, dist_q.way, dist_beat_q);
  assign macro_key = key_of(macro_q.set, macro_q.way, macro_beat_q);
  assign out_key   = key_of(out_q.set, out_q.way, out_beat_q);

  // write wait
  // A write refused five cycles in a row makes the tag pipeline hold back reads to its bank.
  // A wait for a queued read of the same line does not count, because holding back new reads
  // does not help it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
      wait_q       <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (!write_refused[bank] || write_line_queued[bank]) begin
          wait_count_q[bank] <= '0;
        end else if (wait_count_q[bank] <= WAIT_W'(WAIT_LIMIT)) begin
          wait_count_q[bank] <= wait_count_q[bank] + 1'b1;
        end
        wait_q[bank] <= write_refused[bank] && !write_line_queued[bank] &&
            wait_count_q[bank] >= WAIT_W'(WAIT_LIMIT);
      end
    end
  end

  assign wr_wait_o = wait_q;

  // scrub issue
  // a tracker write to the same beat supersedes a queued correction, so the entry is dropped
  always_comb begin
    for (int unsigned slot = 0; slot < SCRUB_DEPTH; slot++) begin
      scrub_key[slot] = key_of(scrub_q[slot].set, scrub_q[slot].way, scrub_q[slot].beat);
      scrub_cancel[slot] = scrub_valid_q[slot] && written(scrub_key[slot]);
      scrub_eligible[slot] = scrub_valid_q[slot] && !scrub_cancel[slot] &&
          !read_held[scrub_key[slot][ROW_W+:BANK_W]] && !write_to[scrub_key[slot][ROW_W+:BANK_W]];
      scrub_eligible_read[slot] = scrub_eligible[slot] && !read_arrive[scrub_key[slot][ROW_W+:BANK_W]];
    end
  end

  // the choice is made for both outcomes of the arriving read and taken by rd_valid_i
  always_comb begin
    scrub_issue_idle = '0;
    scrub_issue_read = '0;
    for (int slot = SCRUB_DEPTH - 1; slot >= 0; slot--) begin
      if (scrub_eligible[slot]) begin
        scrub_issue_idle = '0;
        scrub_issue_idle[slot] = 1'b1;
      end
      if (scrub_eligible_read[slot]) begin
        scrub_issue_read = '0;
        scrub_issue_read[slot] = 1'b1;
      end
    end
  end

  assign scrub_issue = rd_valid_i ? scrub_issue_read : scrub_issue_idle;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      scrub_to[bank] = 1'b0;
      for (int unsigned slot = 0; slot < SCRUB_DEPTH; slot++) begin
        scrub_to[bank] |= scrub_issue[slot] && scrub_key[slot][ROW_W+:BANK_W] == bank_t'(bank);
      end
    end
  end

  for (genvar slot = 0; slot < SCRUB_DEPTH; slot++) begin : gen_scrub_enc
    sol_data_ecc_enc u_scrub_enc (
        .data_i  (scrub_q[slot].data),
        .poison_i(scrub_q[slot].poison),
        .code_o  (scrub_code[slot])
    );
  end

  // Row and code of the first entry of each sub-bank, taken from registers only. A scrub that
  // goes to a sub-bank is always its first entry, because the read, the write and a cancel
  // that keep one entry of a sub-bank out keep all of them out.
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      scrub_here[bank]      = 1'b0;
      scrub_row[bank]       = scrub_key[0][ROW_W-1:0];
      scrub_bank_code[bank] = scrub_code[0];
      for (int slot = SCRUB_DEPTH - 1; slot >= 0; slot--) begin
        if (scrub_valid_q[slot] && scrub_key[slot][ROW_W+:BANK_W] == bank_t'(bank)) begin
          scrub_here[bank]      = 1'b1;
          scrub_row[bank]       = scrub_key[slot][ROW_W-1:0];
          scrub_bank_code[bank] = scrub_code[slot];
        end
      end
    end
  end

  // scrub enqueue
  // with the queue full the correction is dropped and the error is found again on the next read
  assign scrub_enqueue = out_error && !out_stale_q && !written(out_key);

  assign scrub_entry = '{
          set: out_q.set,
          way: out_q.way,
          beat: out_beat_q,
          data: fixed_data,
          poison: fixed_poison
      };

  // the slot comes from the registers alone, so an entry leaving in this cycle makes no room
  always_comb begin
    scrub_free = '0;
    for (int slot = SCRUB_DEPTH - 1; slot >= 0; slot--) begin
      if (!scrub_valid_q[slot]) begin
        scrub_free = '0;
        scrub_free[slot] = 1'b1;
      end
    end
  end

  assign scrub_slot = scrub_enqueue ? scrub_free : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_valid_q <= '0;
    end else begin
      scrub_valid_q <= (scrub_valid_q & ~scrub_issue & ~scrub_cancel) | scrub_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < SCRUB_DEPTH; slot++) begin
      if (scrub_free[slot] && out_error) begin
        scrub_q[slot] <= scrub_entry;
      end
    end
  end

  // sub-bank pins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_req_q  <= '0;
      pin_we_q   <= '0;
      pin_addr_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        pin_req_q[bank] <= read_next[bank] || write_to[bank] || scrub_to[bank];
        pin_we_q[bank]  <= write_to[bank] || scrub_to[bank];
        if (write_to[bank]) begin
          pin_addr_q[bank] <= write_addr[bank];
        end else if (scrub_to[bank]) begin
          pin_addr_q[bank] <= scrub_row[bank];
        end else if (read_held[bank] || read_arrive[bank]) begin
          pin_addr_q[bank] <= next_read_row;
        end
      end
    end
  end

  // the write data enables see no read, because an accepted write always gets its pins
  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (write_to[bank]) begin
        pin_wdata_q[bank] <= write_code[bank];
      end else if (scrub_here[bank]) begin
        pin_wdata_q[bank] <= scrub_bank_code[bank];
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    sol_ram_1p #(
        .WIDTH     (DATA_ROW_W),
        .DEPTH     (ROWS),
        .DISTRIBUTE(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (pin_req_q[bank]),
        .we_i   (pin_we_q[bank]),
        .addr_i (pin_addr_q[bank]),
        .wdata_i(pin_wdata_q[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // correction
  sol_data_ecc_dec u_dec (
      .code_i    (bank_rdata[out_key[ROW_W+:BANK_W]]),
      .data_o    (fixed_data),
      .poison_o  (fixed_poison),
      .single_o  (word_single),
      .double_o  (word_double),
      .syndrome_o(word_syndrome)
  );

  assign rsp_next_valid_o = macro_valid_q && !macro_beat_q;
  assign rsp_next_o = macro_q;

  assign rsp_valid_o = out_valid_q;
  assign rsp_o = '{
          dest: out_q.dest,
          dest_id: out_q.dest_id,
          beat: out_beat_q,
          data: fixed_data,
          poison: fixed_poison
      };

  // error report
  // one record a cycle, an uncorrectable word ahead of a corrected one, the lowest word first
  assign out_error = out_valid_q && (|word_single || |word_double);

  always_comb begin
    report_word = '0;
    for (int word = WORDS - 1; word >= 0; word--) begin
      if (word_single[word]) begin
        report_word = WORD_INDEX_W'(word);
      end
    end
    for (int word = WORDS - 1; word >= 0; word--) begin
      if (word_double[word]) begin
        report_word = WORD_INDEX_W'(word);
      end
    end
  end

  always_comb begin
    err_d          = '0;
    err_d.valid    = out_error;
    err_d.kind     = |word_double ? ERR_DATA_UE : ERR_DATA_CE;
    err_d.set      = out_q.set;
    err_d.way      = out_q.way;
    err_d.syndrome = SYNDROME_W'(word_syndrome[report_word]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= out_error ? err_d : '0;
    end
  end

  assign err_o = err_q;

  // assertions
  `SOL_ASSERT_INIT(rows_power_of_two, ROWS == 1 << ROW_W)
  `SOL_ASSERT_INIT(syndrome_fits, DATA_ECC_W <= SYNDROME_W)

  `SOL_ASSERT_KNOWN(rd_valid_known, rd_valid_i, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rd_known, rd_valid_i ? rd_i : '0, clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(wr_valid_known, wr_valid_i, clk_i, rst_ni)

  // read queue
  `SOL_ASSERT(queue_no_overflow,
              queue_push |-> queue_count_q < (DATA_QUEUE_W + 1)'(DATA_QUEUE) || queue_pop, clk_i,
              rst_ni)
  `SOL_ASSERT(queue_packed, queue_valid_q == DATA_QUEUE'((1 << queue_count_q) - 1), clk_i, rst_ni)
  `SOL_ASSERT(one_start_per_two_cycles, start |=> !start, clk_i, rst_ni)
  `SOL_ASSERT(
      unloaded_read_starts,
      rd_valid_i && queue_count_q == '0 && !follow_valid_q && !write_to[arrive_bank] |-> start,
      clk_i, rst_ni)
  `SOL_ASSERT(head_waits_at_most_two, head_wait_q && $past(head_wait_q) |-> queue_pop, clk_i,
              rst_ni)
  `SOL_ASSERT(
      head_alone_when_held,
      queue_valid_q[0] && !head_wait_q && !follow_valid_q |-> queue_count_q == (DATA_QUEUE_W + 1)'(1),
      clk_i, rst_ni)
  `SOL_ASSERT(no_write_behind_queued_read, (write_to & write_line_queued) == '0, clk_i, rst_ni)
  `SOL_ASSERT(wb_pend_single,
              rd_valid_i && rd_i.dest == DEST_WB |-> !wb_pend_q[rd_i.dest_id[WB_W-1:0]], clk_i,
              rst_ni)
  `SOL_COVER(queue_full, queue_count_q == (DATA_QUEUE_W + 1)'(DATA_QUEUE), clk_i, rst_ni)
  `SOL_COVER(read_passes_held_head, bypass && queue_valid_q[0], clk_i, rst_ni)
  `SOL_COVER(write_behind_queued_read, (wr_valid_i & write_line_queued) != '0, clk_i, rst_ni)
  `SOL_COVER(write_beside_queued_read,
             (wr_valid_i & write_line_queued) != '0 && (write_to & ~write_line_queued) != '0,
             clk_i, rst_ni)
  `SOL_COVER(two_writes, $countones(write_to) >= 2, clk_i, rst_ni)
  `SOL_ASSERT(read_dest_fits,
              rd_valid_i && rd_i.dest == DEST_WB |-> 32'(rd_i.dest_id) < WB_ENTRIES, clk_i, rst_ni)
  `SOL_ASSERT(read_dest_legal, rd_valid_i |-> rd_i.dest != 2'd3, clk_i, rst_ni)
  `SOL_ASSERT(read_slot_fits,
              rd_valid_i && rd_i.dest == DEST_RELOC |-> 32'(rd_i.dest_id) < RELOC_SLOTS, clk_i,
              rst_ni)

  `SOL_ASSERT(write_not_on_read_slot, (read_next & (write_to | scrub_to)) == '0, clk_i, rst_ni)
  `SOL_ASSERT(one_write_per_bank, (write_to & scrub_to) == '0, clk_i, rst_ni)

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_pin_check
    `SOL_ASSERT_KNOWN(wr_key_known,
                      wr_valid_i[bank] ? {wr_i[bank].set, wr_i[bank].way, wr_i[bank].beat} : '0,
                      clk_i, rst_ni)
    `SOL_ASSERT(write_on_own_bank, wr_valid_i[bank] |-> wr_i[bank].set[BANK_W-1:0] == bank_t'(bank),
                clk_i, rst_ni)
    `SOL_ASSERT(write_held,
                wr_valid_i[bank] && !wr_ready_o[bank] |=> wr_valid_i[bank] && $stable(wr_i[bank]),
                clk_i, rst_ni)
    `SOL_ASSERT(
        no_read_and_write_of_one_line,
        !(rd_valid_i && write_to[bank] && rd_i.set == wr_i[bank].set && rd_i.way == wr_i[bank].way),
        clk_i, rst_ni)
    `SOL_ASSERT(read_on_pins, read_next[bank] |=> pin_req_q[bank] && !pin_we_q[bank], clk_i, rst_ni)
    `SOL_ASSERT(read_row, read_next[bank] |=> pin_addr_q[bank] == $past(next_read_row), clk_i,
                rst_ni)
    `SOL_ASSERT(write_on_pins, write_to[bank] |=> pin_req_q[bank] && pin_we_q[bank], clk_i, rst_ni)
    `SOL_ASSERT(write_row, write_to[bank] |=> pin_addr_q[bank] == $past(write_addr[bank]), clk_i,
                rst_ni)
    `SOL_ASSERT(scrub_on_pins, scrub_to[bank] |=> pin_req_q[bank] && pin_we_q[bank], clk_i, rst_ni)
    `SOL_ASSERT(pins_idle,
                !read_next[bank] && !write_to[bank] && !scrub_to[bank] |=> !pin_req_q[bank], clk_i,
                rst_ni)
  end

  `SOL_ASSERT(beat0_timing, start |-> ##4 rsp_valid_o && !rsp_o.beat, clk_i, rst_ni)
  `SOL_ASSERT(beat1_timing, start |-> ##5 rsp_valid_o && rsp_o.beat, clk_i, rst_ni)
  `SOL_ASSERT(beat0_dest, rsp_valid_o && !rsp_o.beat |-> rsp_o.dest == $past(start_rd.dest, 4)
                          && rsp_o.dest_id == $past(start_rd.dest_id, 4), clk_i, rst_ni)
  `SOL_ASSERT(beat1_dest, rsp_valid_o && rsp_o.beat |-> rsp_o.dest == $past(start_rd.dest, 5)
                          && rsp_o.dest_id == $past(start_rd.dest_id, 5), clk_i, rst_ni)
  `SOL_ASSERT(response_after_start, rsp_valid_o |-> $past(start, 4) || $past(start, 5), clk_i,
              rst_ni)
  `SOL_ASSERT(next_names_beat0,
              rsp_next_valid_o |=> rsp_valid_o && !rsp_o.beat && rsp_o.dest == $past
              (rsp_next_o.dest) && rsp_o.dest_id == $past(rsp_next_o.dest_id), clk_i, rst_ni)
  `SOL_ASSERT_KNOWN(rsp_known, rsp_valid_o ? rsp_o : '0, clk_i, rst_ni)

  `SOL_ASSERT(error_after_response, err_o.valid |-> $past(rsp_valid_o), clk_i, rst_ni)
  `SOL_ASSERT(double_returned_poisoned, rsp_valid_o |-> (word_double & ~rsp_o.poison) == '0, clk_i,
              rst_ni)

  `SOL_ASSERT(scrub_issue_onehot, $onehot0(scrub_issue), clk_i, rst_ni)
  `SOL_ASSERT(scrub_issue_from_entry, (scrub_issue & ~scrub_valid_q) == '0, clk_i, rst_ni)
  `SOL_ASSERT(scrub_slot_onehot, $onehot0(scrub_slot), clk_i, rst_ni)
  `SOL_ASSERT(scrub_slot_free, (scrub_slot & scrub_valid_q) == '0, clk_i, rst_ni)
  `SOL_ASSERT(scrub_only_after_error, scrub_slot != '0 |-> scrub_enqueue, clk_i, rst_ni)
  for (genvar slot = 0; slot < SCRUB_DEPTH; slot++) begin : gen_scrub_check
    `SOL_ASSERT(scrub_first_of_bank,
                scrub_issue[slot] |-> scrub_row[scrub_key[slot][ROW_W+:BANK_W]] == scrub_key[slot][ROW_W-1:0],
                clk_i, rst_ni)
  end
  `SOL_COVER(scrub_queue_full, scrub_enqueue && scrub_slot == '0, clk_i, rst_ni)
  `SOL_COVER(scrub_cancelled, scrub_cancel != '0, clk_i, rst_ni)

  `SOL_ASSERT(wait_only_while_refused, (wr_wait_o & ~$past(write_refused)) == '0, clk_i, rst_ni)

endmodule

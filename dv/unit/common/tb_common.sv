module tb_common;

  import sol_pkg::*;

  // ram shapes: flops, then each fakeram7 column kind and depth tiling
  localparam int unsigned RAM_1P_TESTS = 5;
  localparam int unsigned RAM_1P_WIDTH[RAM_1P_TESTS] = '{16, 288, 290, 300, 944};
  localparam int unsigned RAM_1P_DEPTH[RAM_1P_TESTS] = '{64, 512, 300, 40, 16};

  // flops, wide but shallow flops, then each fakeregfile
  localparam int unsigned RAM_1R1W_TESTS = 5;
  localparam int unsigned RAM_1R1W_WIDTH[RAM_1R1W_TESTS] = '{8, 512, 100, 64, 150};
  localparam int unsigned RAM_1R1W_DEPTH[RAM_1R1W_TESTS] = '{16, 16, 256, 96, 48};

  localparam int unsigned FIFO_TESTS = 6;
  localparam int unsigned FIFO_DEPTH[FIFO_TESTS] = '{1, 2, 5, 1, 2, 5};
  localparam bit FIFO_FALL_THROUGH[FIFO_TESTS] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1};

  localparam int unsigned ARB_TESTS = 3;
  localparam int unsigned ARB_N[ARB_TESTS] = '{1, 5, 16};

  localparam int unsigned UNIT_TESTS = RAM_1P_TESTS + RAM_1R1W_TESTS + FIFO_TESTS + ARB_TESTS;

  // marks of the three codes, as the chapters on the tag pipeline and the data array give them
  localparam logic [TAG_ECC_W-1:0] TAG_MARK = 7'h7f;
  localparam logic [DIR_ECC_W-1:0] DIR_MARK = 8'h7f;
  localparam logic [DATA_ECC_W-1:0] DATA_MARK = 8'h7f;
  localparam int unsigned CODE_TRIALS = 4;

  logic        clk;
  logic        rst_n;
  logic        unit_done  [UNIT_TESTS];
  int unsigned unit_errors[UNIT_TESTS];
  string       unit_name  [UNIT_TESTS];
  int unsigned passed;
  int unsigned failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // unit harnesses

  for (genvar test = 0; test < RAM_1P_TESTS; test++) begin : g_ram_1p
    tb_ram_1p_check #(
        .WIDTH(RAM_1P_WIDTH[test]),
        .DEPTH(RAM_1P_DEPTH[test])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (unit_done[test]),
        .errors_o(unit_errors[test])
    );
    initial
      unit_name[test] = $sformatf("sol_ram_1p %0dx%0d", RAM_1P_DEPTH[test], RAM_1P_WIDTH[test]);
  end

  for (genvar test = 0; test < RAM_1R1W_TESTS; test++) begin : g_ram_1r1w
    localparam int unsigned SLOT = RAM_1P_TESTS + test;
    tb_ram_1r1w_check #(
        .WIDTH(RAM_1R1W_WIDTH[test]),
        .DEPTH(RAM_1R1W_DEPTH[test])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (unit_done[SLOT]),
        .errors_o(unit_errors[SLOT])
    );
    initial
      unit_name[SLOT] =
          $sformatf("sol_ram_1r1w %0dx%0d", RAM_1R1W_DEPTH[test], RAM_1R1W_WIDTH[test]);
  end

  for (genvar test = 0; test < FIFO_TESTS; test++) begin : g_fifo
    localparam int unsigned SLOT = RAM_1P_TESTS + RAM_1R1W_TESTS + test;
    tb_fifo_check #(
        .DEPTH       (FIFO_DEPTH[test]),
        .FALL_THROUGH(FIFO_FALL_THROUGH[test])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (unit_done[SLOT]),
        .errors_o(unit_errors[SLOT])
    );
    initial
      unit_name[SLOT] = $sformatf("sol_fifo depth %0d fall-through %0d", FIFO_DEPTH[test],
                                  FIFO_FALL_THROUGH[test]);
  end

  for (genvar test = 0; test < ARB_TESTS; test++) begin : g_arb
    localparam int unsigned SLOT = RAM_1P_TESTS + RAM_1R1W_TESTS + FIFO_TESTS + test;
    tb_rr_arb_check #(
        .N(ARB_N[test])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (unit_done[SLOT]),
        .errors_o(unit_errors[SLOT])
    );
    initial unit_name[SLOT] = $sformatf("sol_rr_arb %0d requesters", ARB_N[test]);
  end

  // reset synchronizer

  logic sync_rst_n;
  logic sync_rst_out_n;

  sol_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_n),
      .rst_no(sync_rst_out_n)
  );

  // check codes

  tag_entry_t                  tag_entry;
  logic                        tag_quarantine;
  logic       [TAG_CODE_W-1:0] tag_code;
  logic       [TAG_CODE_W-1:0] tag_stored;
  tag_entry_t                  tag_read;
  logic       [ TAG_ECC_W-1:0] tag_syndrome;
  logic                        tag_single;
  logic                        tag_double;
  logic                        tag_quarantined;

  sol_tag_ecc_enc u_tag_enc (
      .entry_i     (tag_entry),
      .quarantine_i(tag_quarantine),
      .code_o      (tag_code)
  );

  sol_tag_ecc_dec u_tag_dec (
      .code_i       (tag_stored),
      .entry_o      (tag_read),
      .syndrome_o   (tag_syndrome),
      .single_o     (tag_single),
      .double_o     (tag_double),
      .quarantined_o(tag_quarantined)
  );

  dir_entry_t                  dir_entry;
  logic                        dir_quarantine;
  logic       [DIR_CODE_W-1:0] dir_code;
  logic       [DIR_CODE_W-1:0] dir_stored;
  dir_entry_t                  dir_read;
  logic       [ DIR_ECC_W-1:0] dir_syndrome;
  logic                        dir_single;
  logic                        dir_double;
  logic                        dir_quarantined;

  sol_dir_ecc_enc u_dir_enc (
      .entry_i     (dir_entry),
      .quarantine_i(dir_quarantine),
      .code_o      (dir_code)
  );

  sol_dir_ecc_dec u_dir_dec (
      .code_i       (dir_stored),
      .entry_o      (dir_read),
      .syndrome_o   (dir_syndrome),
      .single_o     (dir_single),
      .double_o     (dir_double),
      .quarantined_o(dir_quarantined)
  );

  beat_data_t                                  beat;
  poison_t                                     beat_poison;
  logic       [DATA_ROW_W-1:0]                 beat_code;
  logic       [DATA_ROW_W-1:0]                 beat_stored;
  beat_data_t                                  beat_read;
  poison_t                                     beat_poisoned;
  logic       [     WORDS-1:0]                 beat_single;
  logic       [     WORDS-1:0]                 beat_double;
  logic       [     WORDS-1:0][DATA_ECC_W-1:0] beat_syndrome;

  sol_data_ecc_enc u_data_enc (
      .data_i  (beat),
      .poison_i(beat_poison),
      .code_o  (beat_code)
  );

  sol_data_ecc_dec u_data_dec (
      .code_i    (beat_stored),
      .data_o    (beat_read),
      .poison_o  (beat_poisoned),
      .single_o  (beat_single),
      .double_o  (beat_double),
      .syndrome_o(beat_syndrome)
  );

  function automatic logic [127:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic beat_data_t random_beat();
    return {random_bits(), random_bits()};
  endfunction

  // Every single and double-bit pattern on clean and quarantined entries. Trial 0 is all
  // zeros, trial 1 all ones, the rest random.
  task automatic check_tag_code(output int unsigned errors);
    int unsigned lost_marks;
    errors = 0;
    lost_marks = 0;
    for (int unsigned trial = 0; trial < CODE_TRIALS; trial++) begin
      for (int unsigned marked = 0; marked < 2; marked++) begin
        tag_entry = trial == 0 ? '0 : trial == 1 ? '1 : TAG_ENTRY_W'(random_bits());
        tag_quarantine = marked == 1;
        #1 tag_stored = tag_code;
        #1;
        if (tag_single || tag_double || tag_quarantined != tag_quarantine ||
            tag_read !== tag_entry || tag_syndrome != (tag_quarantine ? TAG_MARK : '0)) begin
          errors++;
          $display("tag code: entry %h with mark %0d reads as syndrome %h", tag_entry, marked,
                   tag_syndrome);
        end

        // one flipped bit is corrected, and on a marked entry is uncorrectable
        for (int unsigned position = 0; position < TAG_CODE_W; position++) begin
          tag_stored = tag_code ^ (TAG_CODE_W'(1) << position);
          #1;
          if (marked == 0 && (!tag_single || tag_double || tag_quarantined ||
                              tag_read !== tag_entry)) begin
            errors++;
            $display("tag code: bit %0d of %h not corrected", position, tag_code);
          end
          if (marked == 1 && (tag_single || !tag_double || tag_quarantined)) begin
            errors++;
            $display("tag code: bit %0d of marked %h not uncorrectable", position, tag_code);
          end
        end

        // Two flipped bits on a clean entry are uncorrectable and never read as the mark. On a
        // marked entry they act as a triple error, which must not read as intact or marked.
        for (int unsigned first = 0; first < TAG_CODE_W; first++) begin
          for (int unsigned second = first + 1; second < TAG_CODE_W; second++) begin
            tag_stored = tag_code ^ (TAG_CODE_W'(1) << first) ^ (TAG_CODE_W'(1) << second);
            #1;
            if (marked == 0 && (tag_single || !tag_double || tag_quarantined)) begin
              errors++;
              $display("tag code: bits %0d and %0d of %h not uncorrectable", first, second,
                       tag_code);
            end
            if (marked == 1 && (tag_quarantined || !(tag_single || tag_double))) begin
              errors++;
              $display("tag code: bits %0d and %0d of marked %h read as intact or marked", first,
                       second, tag_code);
            end
            if (marked == 1 && tag_single) lost_marks++;
          end
        end
      end
    end
    $display("tag code: %0d double-bit patterns on marked entries read as correctable", lost_marks);
  endtask

  // Every single and double-bit pattern on clean and quarantined entries. Trial 0 is all
  // zeros, trial 1 all ones, the rest random.
  task automatic check_dir_code(output int unsigned errors);
    int unsigned lost_marks;
    errors = 0;
    lost_marks = 0;
    for (int unsigned trial = 0; trial < CODE_TRIALS; trial++) begin
      for (int unsigned marked = 0; marked < 2; marked++) begin
        dir_entry = trial == 0 ? '0 : trial == 1 ? '1 : DIR_ENTRY_W'(random_bits());
        dir_quarantine = marked == 1;
        #1 dir_stored = dir_code;
        #1;
        if (dir_single || dir_double || dir_quarantined != dir_quarantine ||
            dir_read !== dir_entry || dir_syndrome != (dir_quarantine ? DIR_MARK : '0)) begin
          errors++;
          $display("dir code: entry %h with mark %0d reads as syndrome %h", dir_entry, marked,
                   dir_syndrome);
        end

        // one flipped bit is corrected, and on a marked entry is uncorrectable
        for (int unsigned position = 0; position < DIR_CODE_W; position++) begin
          dir_stored = dir_code ^ (DIR_CODE_W'(1) << position);
          #1;
          if (marked == 0 && (!dir_single || dir_double || dir_quarantined ||
                              dir_read !== dir_entry)) begin
            errors++;
            $display("dir code: bit %0d of %h not corrected", position, dir_code);
          end
          if (marked == 1 && (dir_single || !dir_double || dir_quarantined)) begin
            errors++;
            $display("dir code: bit %0d of marked %h not uncorrectable", position, dir_code);
          end
        end

        // Two flipped bits on a clean entry are uncorrectable and never read as the mark. On a
        // marked entry they act as a triple error, which must not read as intact or marked.
        for (int unsigned first = 0; first < DIR_CODE_W; first++) begin
          for (int unsigned second = first + 1; second < DIR_CODE_W; second++) begin
            dir_stored = dir_code ^ (DIR_CODE_W'(1) << first) ^ (DIR_CODE_W'(1) << second);
            #1;
            if (marked == 0 && (dir_single || !dir_double || dir_quarantined)) begin
              errors++;
              $display("dir code: bits %0d and %0d of %h not uncorrectable", first, second,
                       dir_code);
            end
            if (marked == 1 && (dir_quarantined || !(dir_single || dir_double))) begin
              errors++;
              $display("dir code: bits %0d and %0d of marked %h read as intact or marked", first,
                       second, dir_code);
            end
            if (marked == 1 && dir_single) lost_marks++;
          end
        end
      end
    end
    $display("dir code: %0d double-bit patterns on marked entries read as correctable", lost_marks);
  endtask

  task automatic check_data_code(output int unsigned errors);
    int unsigned word;
    int unsigned lost_marks;
    errors = 0;
    lost_marks = 0;
    for (int unsigned trial = 0; trial < CODE_TRIALS; trial++) begin
      beat = trial == 0 ? '0 : trial == 1 ? '1 : random_beat();
      beat_poison = '0;
      #1 beat_stored = beat_code;
      #1;
      if (beat_single != '0 || beat_double != '0 || beat_poisoned != '0 || beat_read !== beat ||
          beat_syndrome != '0) begin
        errors++;
        $display("data code: clean beat %h flagged", beat);
      end

      for (int unsigned position = 0; position < DATA_ROW_W; position++) begin
        word = position / DATA_CODE_W;
        beat_stored = beat_code ^ (DATA_ROW_W'(1) << position);
        #1;
        if (beat_single != (WORDS'(1) << word) || beat_double != '0 || beat_poisoned != '0 ||
            beat_read !== beat) begin
          errors++;
          $display("data code: bit %0d of %h not corrected", position, beat_code);
        end
      end

      // both bits in one word, each word in turn
      for (int unsigned target = 0; target < WORDS; target++) begin
        for (int unsigned first = 0; first < DATA_CODE_W; first++) begin
          for (int unsigned second = first + 1; second < DATA_CODE_W; second++) begin
            beat_stored = beat_code ^ (DATA_ROW_W'(1) << (target * DATA_CODE_W + first)) ^
                (DATA_ROW_W'(1) << (target * DATA_CODE_W + second));
            #1;
            if (beat_single != '0 || beat_poisoned != (WORDS'(1) << target) ||
                beat_double != (WORDS'(1) << target)) begin
              errors++;
              $display("data code: bits %0d and %0d of word %0d not detected", first, second,
                       target);
            end
          end
        end
      end

      // one bit in each of two words
      for (int unsigned pair = 0; pair < 256; pair++) begin
        int unsigned first;
        int unsigned second;
        first  = $urandom_range(DATA_ROW_W - 1, 0);
        second = $urandom_range(DATA_ROW_W - 1, 0);
        if (first / DATA_CODE_W != second / DATA_CODE_W) begin
          beat_stored = beat_code ^ (DATA_ROW_W'(1) << first) ^ (DATA_ROW_W'(1) << second);
          #1;
          if (beat_single != ((WORDS'(1) << (first / DATA_CODE_W)) |
                              (WORDS'(1) << (second / DATA_CODE_W))) ||
              beat_double != '0 || beat_poisoned != '0 || beat_read !== beat) begin
            errors++;
            $display("data code: bits %0d and %0d in two words not corrected", first, second);
          end
        end
      end

      for (int unsigned mask = 1; mask < (1 << WORDS); mask++) begin
        beat_poison = WORDS'(mask);
        #1 beat_stored = beat_code;
        #1;
        if (beat_poisoned != beat_poison || beat_single != '0 || beat_double != '0 ||
            beat_read !== beat) begin
          errors++;
          $display("data code: poison %b reads as %b", beat_poison, beat_poisoned);
        end
        for (int unsigned index = 0; index < WORDS; index++) begin
          if (beat_syndrome[index] != (beat_poison[index] ? DATA_MARK : '0)) begin
            errors++;
            $display("data code: word %0d syndrome %h under poison %b", index,
                     beat_syndrome[index], beat_poison);
          end
        end
      end

      // Every word poisoned, one or two flipped bits in each word in turn. One bit makes the
      // word uncorrectable and keeps its poison. Two bits act as a triple error, which must
      // not read as intact or as the mark.
      beat_poison = '1;
      #1;
      for (int unsigned target = 0; target < WORDS; target++) begin
        for (int unsigned first = 0; first < DATA_CODE_W; first++) begin
          beat_stored = beat_code ^ (DATA_ROW_W'(1) << (target * DATA_CODE_W + first));
          #1;
          if (beat_single != '0 || beat_double != (WORDS'(1) << target) ||
              beat_poisoned != '1) begin
            errors++;
            $display("data code: bit %0d of poisoned word %0d not uncorrectable", first, target);
          end
          for (int unsigned second = first + 1; second < DATA_CODE_W; second++) begin
            beat_stored = beat_code ^ (DATA_ROW_W'(1) << (target * DATA_CODE_W + first)) ^
                (DATA_ROW_W'(1) << (target * DATA_CODE_W + second));
            #1;
            if ((beat_single & ~(WORDS'(1) << target)) != '0 ||
                (beat_double & ~(WORDS'(1) << target)) != '0 ||
                (beat_poisoned | (WORDS'(1) << target)) != '1 ||
                !(beat_single[target] || beat_double[target]) ||
                beat_syndrome[target] == DATA_MARK) begin
              errors++;
              $display("data code: bits %0d and %0d of poisoned word %0d read as intact or marked",
                       first, second, target);
            end
            if (beat_single[target]) lost_marks++;
          end
        end
      end
    end
    $display("data code: %0d double-bit patterns on poisoned words read as correctable",
             lost_marks);
  endtask

  // asynchronous assertion, release on the second rising edge
  task automatic check_rst_sync(output int unsigned errors);
    errors = 0;
    sync_rst_n = 1'b0;
    #1;
    if (sync_rst_out_n !== 1'b0) begin
      errors++;
      $display("reset synchronizer: output high under reset");
    end
    @(negedge clk);
    sync_rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (sync_rst_out_n !== 1'b0) begin
      errors++;
      $display("reset synchronizer: released after one edge");
    end
    @(posedge clk);
    #1;
    if (sync_rst_out_n !== 1'b1) begin
      errors++;
      $display("reset synchronizer: not released after two edges");
    end
    repeat (3) @(posedge clk);
    #2 sync_rst_n = 1'b0;
    #1;
    if (sync_rst_out_n !== 1'b0) begin
      errors++;
      $display("reset synchronizer: output did not follow the input between edges");
    end
    @(negedge clk);
    sync_rst_n = 1'b1;
  endtask

  // the harness instances sit in generate blocks, so this reaches into them
  task automatic check_generate_backdoor(output int unsigned errors);
    logic [  RAM_1P_WIDTH[3]-1:0] wide;
    logic [  RAM_1P_WIDTH[0]-1:0] narrow;
    logic [RAM_1R1W_WIDTH[4]-1:0] regfile;
    errors = 0;
    wide = RAM_1P_WIDTH[3]'({random_bits(), random_bits(), random_bits()});
    narrow = RAM_1P_WIDTH[0]'($urandom);
    regfile = RAM_1R1W_WIDTH[4]'({random_bits(), random_bits()});
    if (tb_common.g_ram_1p[3].u_check.u_ram.backdoor_read(
            3
        ) !== g_ram_1p[3].u_check.model[3] || g_ram_1p[0].u_check.u_ram.backdoor_read(
            3
        ) !== g_ram_1p[0].u_check.model[3] || g_ram_1r1w[4].u_check.u_ram.backdoor_read(
            3
        ) !== g_ram_1r1w[4].u_check.model[3]) begin
      errors++;
      $display("backdoor: reads through generate blocks disagree with the models");
    end
    tb_common.g_ram_1p[3].u_check.u_ram.backdoor_write(3, wide);
    g_ram_1p[0].u_check.u_ram.backdoor_write(3, narrow);
    g_ram_1r1w[4].u_check.u_ram.backdoor_write(3, regfile);
    if (g_ram_1p[3].u_check.u_ram.backdoor_read(
            3
        ) !== wide || g_ram_1p[0].u_check.u_ram.backdoor_read(
            3
        ) !== narrow || g_ram_1r1w[4].u_check.u_ram.backdoor_read(
            3
        ) !== regfile) begin
      errors++;
      $display("backdoor: writes through generate blocks did not read back");
    end
  endtask

  task automatic report(string name, int unsigned errors);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, errors);
    end
  endtask

  initial begin
    int unsigned errors;
    bit          all_done;

    passed = 0;
    failed = 0;
    sync_rst_n = 1'b0;
    tag_entry = '0;
    tag_quarantine = 1'b0;
    tag_stored = '0;
    dir_entry = '0;
    dir_quarantine = 1'b0;
    dir_stored = '0;
    beat = '0;
    beat_poison = '0;
    beat_stored = '0;

    check_tag_code(errors);
    report("tag secded 50+7", errors);
    check_dir_code(errors);
    report("directory secded 68+8", errors);
    check_data_code(errors);
    report("data secded 4 x (64+8)", errors);

    wait (rst_n);
    check_rst_sync(errors);
    report("sol_rst_sync", errors);

    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int unsigned test = 0; test < UNIT_TESTS; test++) begin
        all_done &= unit_done[test];
      end
    end
    for (int unsigned test = 0; test < UNIT_TESTS; test++) begin
      report(unit_name[test], unit_errors[test]);
    end

    check_generate_backdoor(errors);
    report("backdoor through generate blocks", errors);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "common parts testbench failed");
    end
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "common parts testbench timed out");
  end

endmodule

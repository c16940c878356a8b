module tb_sol_data;
  import sol_pkg::*;

  localparam int unsigned TRAFFIC_CYCLES = 6000;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned ROWS = LLC_SETS / BANKS * LLC_WAYS * BEATS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned POOL_SETS = 8;
  localparam int unsigned POOL_WAYS = 3;
  localparam int unsigned LOCATIONS = POOL_SETS * POOL_WAYS * BEATS;
  localparam int unsigned WAIT_LIMIT = 4;
  localparam int unsigned CYCLE_LIMIT = 40000;

  typedef enum logic [3:0] {
    CHECK_TIMING,
    CHECK_DATA,
    CHECK_POISON,
    CHECK_ERRORS,
    CHECK_WRITE_READY,
    CHECK_WRITE_WAIT,
    CHECK_SCRUB,
    CHECK_RESET,
    CHECK_QUEUE,
    CHECK_GROUPS
  } check_e;

  typedef struct {
    data_dest_e       dest;
    trk_id_t          dest_id;
    logic             beat;
    int unsigned      location;
    beat_data_t       data;
    poison_t          poison;
    logic [WORDS-1:0] single;
    logic [WORDS-1:0] double;
    int unsigned      writes;
    int               due;
  } response_t;

  typedef struct {
    set_t set;
    way_t way;
    logic beat;
    int   lands;
  } landing_t;

  logic                     clk;
  logic                     rst_n;
  logic                     rd_valid;
  data_rd_t                 rd;
  data_room_t               rd_free;
  logic                     rsp_next_valid;
  data_rd_t                 rsp_next;
  logic                     rsp_valid;
  data_rd_rsp_t             rsp;
  wb_mask_t                 wb_pend;
  logic     [BANKS-1:0] wr_valid;
  data_wr_t [BANKS-1:0] wr;
  logic     [BANKS-1:0] wr_ready;
  logic         [BANKS-1:0] wr_wait;
  err_rec_t                 err;

  sol_data dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_valid_i (rd_valid),
      .rd_i       (rd),
      .rd_free_o  (rd_free),
      .rsp_next_valid_o(rsp_next_valid),
      .rsp_next_o (rsp_next),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .wb_pend_o  (wb_pend),
      .wr_valid_i (wr_valid),
      .wr_i       (wr),
      .wr_ready_o (wr_ready),
      .wr_wait_o  (wr_wait),
      .err_o      (err)
  );

  // sub-bank requests, observed in the cycle after the wrapper pins, when the wrapper's own
  // registers have put them on the macros
  logic [BANKS-1:0]            pin_req;
  logic [BANKS-1:0]            pin_we;
  logic [BANKS-1:0][ROW_W-1:0] pin_addr;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_probe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pin_req[bank]  <= 1'b0;
        pin_we[bank]   <= 1'b0;
        pin_addr[bank] <= '0;
      end else begin
        pin_req[bank]  <= dut.gen_bank[bank].u_ram.req_i;
        pin_we[bank]   <= dut.gen_bank[bank].u_ram.we_i;
        pin_addr[bank] <= dut.gen_bank[bank].u_ram.addr_i;
      end
    end
  end

  // results
  int unsigned                  passes          [       16];
  int unsigned                  failures        [       16];
  int unsigned                  reports;

  // reference model, per location: contents, clean stored code and state
  beat_data_t                   model_data      [LOCATIONS];
  poison_t                      model_poison    [LOCATIONS];
  logic        [DATA_ROW_W-1:0] clean_code      [LOCATIONS];
  bit                           known           [LOCATIONS];
  int unsigned                  write_count     [LOCATIONS];
  bit                           scrub_allowed   [LOCATIONS];
  response_t                    pending         [        $];
  response_t                    responses_due   [        $];
  response_t                    errors_due      [        $];
  landing_t                     landings        [        $];
  int unsigned                  captures        [        $];

  int                           cycle;
  int unsigned                  refused_run     [BANKS];
  bit                           write_taken     [BANKS];
  bit                           bank_written    [      BANKS];
  bit                           wr_wait_seen    [      BANKS];
  int unsigned                  since_reset;
  int unsigned                  scrub_writes;
  int unsigned                  error_count;
  int                           hold_bank       [BANKS];
  int unsigned                  read_percent;
  int unsigned                  inject_percent;

  // scheduler reference: queued reads, the read started in the cycle before and whether the
  // oldest queued read waited in the cycle before
  data_rd_t                     ref_queue       [        $];
  bit                           ref_follow;
  int unsigned                  ref_follow_bank;
  bit                           ref_head_waited;
  bit                           ref_pend        [WB_ENTRIES];
  int unsigned                  starts;
  int unsigned                  out_of_order;
  int unsigned                  queue_peak;
  int unsigned                  same_line_waits;
  int unsigned                  passed_waiting_port;
  int unsigned                  write_percent;
  bit                           measuring;
  longint unsigned              measure_cycles;
  longint unsigned              measure_presented;
  longint unsigned              measure_writes;
  longint unsigned              measure_reads;
  longint unsigned              measure_queued;

  function automatic void check(check_e group, bit condition, string message);
    if (condition) begin
      passes[group]++;
    end else begin
      failures[group]++;
      if (reports < MAX_REPORTS) begin
        $display("[%0d] FAIL %s: %s", cycle, group.name(), message);
      end
      reports++;
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t value;
    for (int unsigned part = 0; part < BEAT_W / 32; part++) begin
      value[part*32+:32] = $urandom;
    end
    return value;
  endfunction

  // locations: eight sets over the four sub-banks, three ways, two beats
  function automatic set_t location_set(int unsigned location);
    return set_t'(location / (POOL_WAYS * BEATS));
  endfunction

  function automatic way_t location_way(int unsigned location);
    int unsigned index = (location / BEATS) % POOL_WAYS;
    return index == 0 ? way_t'(0) : index == 1 ? way_t'(5) : way_t'(LLC_WAYS - 1);
  endfunction

  function automatic logic location_beat(int unsigned location);
    return 1'(location % BEATS);
  endfunction

  function automatic int unsigned location_of(set_t set, way_t way, logic beat);
    int unsigned way_index = way == way_t'(0) ? 0 : way == way_t'(5) ? 1 : 2;
    return (32'(set) * POOL_WAYS + way_index) * BEATS + 32'(beat);
  endfunction

  function automatic int unsigned location_bank(int unsigned location);
    return 32'(location_set(location)) % BANKS;
  endfunction

  // row {set[high:2], way, beat} as the arrays chapter gives it
  function automatic int unsigned location_row(int unsigned location);
    logic [LLC_SET_BITS-BANK_W-1:0] set_row = (LLC_SET_BITS - BANK_W)'(location_set(
        location
    ) >> BANK_W);
    return 32'({set_row, location_way(location), location_beat(location)});
  endfunction

  function automatic logic [DATA_ROW_W-1:0] peek(int unsigned location);
    int unsigned row = location_row(location);
    case (location_bank(
        location
    ))
      0: return dut.gen_bank[0].u_ram.backdoor_read(row);
      1: return dut.gen_bank[1].u_ram.backdoor_read(row);
      2: return dut.gen_bank[2].u_ram.backdoor_read(row);
      default: return dut.gen_bank[3].u_ram.backdoor_read(row);
    endcase
  endfunction

  task automatic poke(int unsigned location, logic [DATA_ROW_W-1:0] value);
    int unsigned row = location_row(location);
    case (location_bank(
        location
    ))
      0: dut.gen_bank[0].u_ram.backdoor_write(row, value);
      1: dut.gen_bank[1].u_ram.backdoor_write(row, value);
      2: dut.gen_bank[2].u_ram.backdoor_write(row, value);
      default: dut.gen_bank[3].u_ram.backdoor_write(row, value);
    endcase
  endtask

  function automatic int unsigned word_flips(int unsigned location, int unsigned word);
    logic [DATA_ROW_W-1:0] difference = peek(location) ^ clean_code[location];
    return $countones(difference[word*DATA_CODE_W+:DATA_CODE_W]);
  endfunction

  // pins: writes landing in the macros and the stored codes they leave
  task automatic observe_pins();
    foreach (captures[index]) begin
      clean_code[captures[index]] = peek(captures[index]);
    end
    captures.delete();
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (pin_req[bank] && pin_we[bank]) begin
        int match = -1;
        int unsigned location = LOCATIONS;
        for (int unsigned candidate = 0; candidate < LOCATIONS; candidate++) begin
          if (location_bank(
                  candidate
              ) == bank && location_row(
                  candidate
              ) == 32'(pin_addr[bank])) begin
            location = candidate;
          end
        end
        check(CHECK_SCRUB, location < LOCATIONS, $sformatf(
              "write to row %0d of bank %0d", pin_addr[bank], bank));
        if (location == LOCATIONS) continue;
        foreach (landings[index]) begin
          if (match < 0 && landings[index].lands == cycle && location_of(
                  landings[index].set, landings[index].way, landings[index].beat
              ) == location) begin
            match = index;
          end
        end
        if (match >= 0) begin
          landings.delete(match);
          scrub_allowed[location] = 1'b0;
        end else begin
          check(CHECK_SCRUB, scrub_allowed[location], $sformatf(
                "scrub write to location %0d without an error", location));
          scrub_writes++;
        end
        captures.push_back(location);
      end
    end
    foreach (landings[index]) begin
      check(CHECK_TIMING, landings[index].lands > cycle, "accepted write missing on the pins");
    end
  endtask

  // A read beat returns the data written before it reached the wrapper pins, and its stored
  // code is judged a cycle later, when it is on the macro pins.
  task automatic observe_reads();
    for (int index = pending.size() - 1; index >= 0; index--) begin
      if (pending[index].due == cycle + 1) begin
        pending[index].data   = model_data[pending[index].location];
        pending[index].poison = model_poison[pending[index].location];
        pending[index].writes = write_count[pending[index].location];
      end
    end
    for (int index = pending.size() - 1; index >= 0; index--) begin
      if (pending[index].due == cycle) begin
        response_t   expected = pending[index];
        int unsigned location = expected.location;
        pending.delete(index);
        for (int unsigned word = 0; word < WORDS; word++) begin
          int unsigned flips = word_flips(location, word);
          expected.single[word] = flips == 1;
          expected.double[word] = flips == 2;
          // a write taken after the read reached the wrapper pins replaces the poisoned word
          if (flips == 2) begin
            if (write_count[location] == expected.writes) model_poison[location][word] = 1'b1;
            expected.poison[word] = 1'b1;
          end
          if (flips != 0) scrub_allowed[location] = 1'b1;
        end
        expected.due = cycle + 2;
        responses_due.push_back(expected);
      end
    end
  endtask

  task automatic check_response();
    response_t expected;
    bit        next_due;
    if (responses_due.size() > 0 && responses_due[0].due == cycle) begin
      expected = responses_due.pop_front();
      if (expected.dest == DEST_WB && expected.beat) ref_pend[expected.dest_id[WB_W-1:0]] = 1'b0;
      check(CHECK_TIMING,
            rsp_valid && rsp.beat == expected.beat && rsp.dest == expected.dest &&
            rsp.dest_id == expected.dest_id,
            "response missing or out of its cycle");
      check(CHECK_POISON, rsp.poison == expected.poison, $sformatf(
            "poison %b, expected %b at location %0d", rsp.poison, expected.poison, expected.location
            ));
      for (int unsigned word = 0; word < WORDS; word++) begin
        if (!expected.poison[word]) begin
          check(CHECK_DATA, rsp.data[word*WORD_W+:WORD_W] == expected.data[word*WORD_W+:WORD_W],
                $sformatf("word %0d of location %0d", word, expected.location));
        end
      end
      if (expected.single != '0 || expected.double != '0) begin
        expected.due = cycle + 1;
        errors_due.push_back(expected);
        error_count++;
      end
    end else begin
      check(CHECK_TIMING, !rsp_valid, "response without a read");
    end
    next_due = responses_due.size() > 0 && responses_due[0].due == cycle + 1 &&
        !responses_due[0].beat;
    check(CHECK_TIMING, rsp_next_valid == next_due && (!next_due || (
          rsp_next.dest == responses_due[0].dest && rsp_next.dest_id == responses_due[0].dest_id &&
          rsp_next.set == location_set(responses_due[0].location) &&
          rsp_next.way == location_way(responses_due[0].location))),
          "beat 0 not announced in the cycle before");
  endtask

  task automatic check_error();
    if (errors_due.size() > 0 && errors_due[0].due == cycle) begin
      response_t expected = errors_due.pop_front();
      err_kind_e kind = expected.double != '0 ? ERR_DATA_UE : ERR_DATA_CE;
      check(CHECK_ERRORS, err.valid && err.kind == kind && err.set == location_set(expected.location
            ) && err.way == location_way(expected.location) && err.syndrome != '0, $sformatf(
            "error record %p for location %0d, expected %s", err, expected.location, kind.name()));
    end else begin
      check(CHECK_ERRORS, !err.valid, $sformatf("error record %p without an error", err));
    end
  endtask

  function automatic bit presented(set_t set, way_t way);
    for (int unsigned port = 0; port < BANKS; port++) begin
      if (wr_valid[port] && wr[port].set == set && wr[port].way == way) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_queued(set_t set, way_t way);
    foreach (ref_queue[index]) begin
      if (ref_queue[index].set == set && ref_queue[index].way == way) return 1'b1;
    end
    return 1'b0;
  endfunction

  // registered state seen in this cycle, before the cycle's own updates
  task automatic check_state();
    check(CHECK_QUEUE, 32'(rd_free) == DATA_QUEUE - ref_queue.size(), $sformatf(
          "read queue room %0d with %0d reads queued", rd_free, ref_queue.size()));
    for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
      check(CHECK_QUEUE, wb_pend[entry] == ref_pend[entry], $sformatf(
            "writeback entry %0d pending %0d", entry, wb_pend[entry]));
    end
  endtask

  // Writes go first. A write is refused when the read started in the cycle before owns its
  // sub-bank, when the oldest queued read waited in the cycle before on its sub-bank, and when
  // a queued read names its set and way. Each port is judged alone.
  task automatic observe_write();
    bit                   same_line[BANKS];
    logic [BANKS-1:0] wait_expected = '0;
    foreach (bank_written[bank]) bank_written[bank] = 1'b0;
    for (int unsigned port = 0; port < BANKS; port++) begin
      int unsigned bank = 32'(wr[port].set) % BANKS;
      bit busy;
      same_line[port] = line_queued(wr[port].set, wr[port].way);
      busy = (ref_follow && ref_follow_bank == bank) ||
          (ref_head_waited && 32'(ref_queue[0].set) % BANKS == bank) || same_line[port] ||
          since_reset == 1;
      if (refused_run[port] > WAIT_LIMIT) wait_expected[hold_bank[port]] = 1'b1;
      if (wr_valid[port]) begin
        check(CHECK_WRITE_READY, bank == port, $sformatf(
              "port %0d driven with a write to sub-bank %0d", port, bank));
        check(CHECK_WRITE_READY, wr_ready[port] == !busy, $sformatf(
              "ready %0d of port %0d with the sub-bank %s", wr_ready[port], port,
              busy ? "busy" : "free"));
        if (same_line[port]) same_line_waits++;
      end
      hold_bank[port]   = int'(bank);
      refused_run[port] = wr_valid[port] && !wr_ready[port] && !same_line[port] ?
          refused_run[port] + 1 : 0;
      write_taken[port] = wr_valid[port] && wr_ready[port];
      if (write_taken[port]) begin
        automatic int unsigned location = location_of(wr[port].set, wr[port].way, wr[port].beat);
        bank_written[bank]     = 1'b1;
        landings.push_back('{set: wr[port].set, way: wr[port].way, beat: wr[port].beat,
                             lands: cycle + 2});
        model_data[location]   = wr[port].data;
        model_poison[location] = wr[port].poison;
        write_count[location]++;
        known[location]        = 1'b1;
      end
    end
    foreach (wr_wait_seen[bank]) wr_wait_seen[bank] |= wr_wait[bank];
    check(CHECK_WRITE_WAIT, wr_wait == wait_expected, $sformatf(
          "wait %b, expected %b", wr_wait, wait_expected));
    for (int unsigned port = 0; port < BANKS; port++) begin
      bit other_taken = 1'b0;
      for (int unsigned other = 0; other < BANKS; other++) begin
        if (other != port && write_taken[other]) other_taken = 1'b1;
      end
      if (wr_valid[port] && same_line[port] && other_taken) passed_waiting_port++;
      if (measuring) begin
        measure_presented += 64'(wr_valid[port]);
        measure_writes += 64'(write_taken[port]);
      end
    end
  endtask

  // One read starts every two cycles at most: the oldest queued read whose sub-bank took no
  // write in this cycle, else the arriving read. A read that does not start is queued.
  task automatic observe_read_request();
    bit          go = 1'b0;
    int          index = -1;
    bit          head_waited;
    data_rd_t    read;
    if (!ref_follow) begin
      foreach (ref_queue[slot]) begin
        if (!go && !bank_written[32'(ref_queue[slot].set)%BANKS]) begin
          go    = 1'b1;
          index = slot;
        end
      end
      if (!go && rd_valid && !bank_written[32'(rd.set)%BANKS]) go = 1'b1;
    end
    head_waited = ref_queue.size() > 0 && !(go && index == 0);
    if (go) begin
      read = index >= 0 ? ref_queue[index] : rd;
      if (index >= 0) ref_queue.delete(index);
      if (index > 0) out_of_order++;
      starts++;
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        response_t read_beat;
        read_beat.dest     = read.dest;
        read_beat.dest_id  = read.dest_id;
        read_beat.beat     = 1'(beat);
        read_beat.location = location_of(read.set, read.way, 1'b0) + beat;
        read_beat.due      = cycle + 2 + beat;
        pending.push_back(read_beat);
      end
      ref_follow_bank = 32'(read.set) % BANKS;
    end
    if (rd_valid && !(go && index < 0)) begin
      check(CHECK_QUEUE, ref_queue.size() < DATA_QUEUE, "read queue overflow");
      ref_queue.push_back(rd);
    end
    if (rd_valid && rd.dest == DEST_WB) ref_pend[rd.dest_id[WB_W-1:0]] = 1'b1;
    if (ref_queue.size() > queue_peak) queue_peak = ref_queue.size();
    if (measuring) begin
      measure_cycles++;
      measure_reads += 64'(rd_valid);
      measure_queued += 64'(ref_queue.size());
    end
    ref_follow      = go;
    ref_head_waited = head_waited;
  endtask

  task automatic reset_reference();
    ref_queue.delete();
    ref_follow      = 1'b0;
    ref_follow_bank = 0;
    ref_head_waited = 1'b0;
    foreach (ref_pend[entry]) ref_pend[entry] = 1'b0;
  endtask

  // stimulus, driven at the falling edge
  task automatic drive(bit traffic, int only_bank);
    // writes held until taken, each port on its own sub-banks
    for (int unsigned port = 0; port < BANKS; port++) begin
      if (!wr_valid[port] || write_taken[port]) begin
        wr_valid[port] = 1'b0;
        if (traffic && chance(write_percent)) begin
          int unsigned set = port + BANKS * $urandom_range(0, POOL_SETS / BANKS - 1);
          int unsigned location = set * POOL_WAYS * BEATS + $urandom_range(0, POOL_WAYS * BEATS - 1);
          if (only_bank < 0 || location_bank(location) == only_bank) begin
            wr_valid[port] = 1'b1;
            wr[port] = '{
                set: location_set(location),
                way: location_way(location),
                beat: location_beat(location),
                data: random_beat(),
                poison: chance(10) ? poison_t'($urandom_range(1, 15)) : '0
            };
          end
        end
      end
    end

    // reads in any cycle while the queue has room, never of the line the write presents
    rd_valid = 1'b0;
    if (traffic && ref_queue.size() < DATA_QUEUE && chance(read_percent)) begin
      int unsigned location = $urandom_range(0, LOCATIONS / BEATS - 1) * BEATS;
      if (only_bank >= 0) begin
        location = (location % (POOL_WAYS * BEATS)) + POOL_WAYS * BEATS * 32'(only_bank);
      end
      if (known[location] && known[location+1] && !wr_wait[location_bank(location)] &&
          !presented(location_set(location), location_way(location))) begin
        rd_valid = 1'b1;
        rd = '{
            set: location_set(location),
            way: location_way(location),
            dest: data_dest_e'($urandom_range(0, 2)),
            dest_id: trk_id_t'($urandom_range(0, WB_ENTRIES - 1))
        };
        if (rd.dest == DEST_RELOC) rd.dest_id = trk_id_t'($urandom_range(0, RELOC_SLOTS - 1));
        if (rd.dest == DEST_WB && ref_pend[rd.dest_id[WB_W-1:0]]) rd.dest = DEST_TRACKER;
      end
    end

    // errors injected into clean, unpoisoned words
    if (traffic && chance(inject_percent)) begin
      int unsigned location = $urandom_range(0, LOCATIONS - 1);
      int unsigned word = $urandom_range(0, WORDS - 1);
      bit landing = 1'b0;
      foreach (captures[index]) landing |= captures[index] == location;
      // a beat whose write has just landed is left alone until its stored code is taken
      if (known[location] && !model_poison[location][word] && word_flips(location, word) == 0 &&
          !landing) begin
        logic [DATA_ROW_W-1:0] code = peek(location);
        int unsigned first = $urandom_range(0, DATA_CODE_W - 1);
        code[word*DATA_CODE_W+first] ^= 1'b1;
        if (chance(35)) begin
          code[word*DATA_CODE_W+(first+$urandom_range(1, DATA_CODE_W-1))%DATA_CODE_W] ^= 1'b1;
        end
        poke(location, code);
      end
    end
  endtask

  task automatic step(bit traffic, int only_bank);
    @(posedge clk);
    cycle++;
    since_reset++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_sol_data stopped at cycle %0d", cycle);
    check_state();
    observe_pins();
    observe_reads();
    check_response();
    check_error();
    observe_write();
    observe_read_request();
    @(negedge clk);
    drive(traffic, only_bank);
  endtask

  task automatic idle_inputs();
    rd_valid = 1'b0;
    rd       = '0;
    wr_valid = '0;
    wr       = '0;
  endtask

  // every location written once so its stored code is known
  task automatic fill_all();
    for (int unsigned location = 0; location < LOCATIONS; location++) begin
      automatic int unsigned port = location_bank(location) % BANKS;
      wr_valid[port] = 1'b1;
      wr[port] = '{
          set: location_set(location),
          way: location_way(location),
          beat: location_beat(location),
          data: random_beat(),
          poison: '0
      };
      step(1'b0, -1);
      while (!write_taken[port]) step(1'b0, -1);
      wr_valid[port] = 1'b0;
    end
    wr_valid = '0;
    repeat (4) step(1'b0, -1);
  endtask

  // reads of every location, two cycles apart
  task automatic sweep();
    for (int unsigned location = 0; location < LOCATIONS; location += BEATS) begin
      rd_valid = 1'b1;
      rd = '{
          set: location_set(location),
          way: location_way(location),
          dest: DEST_TRACKER,
          dest_id: trk_id_t'(location / BEATS)
      };
      step(1'b0, -1);
      rd_valid = 1'b0;
      step(1'b0, -1);
    end
    repeat (8) step(1'b0, -1);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    automatic int unsigned seed = 1;
    automatic int unsigned groups_passed = 0;
    automatic int unsigned groups_failed = 0;
    automatic int unsigned errors_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sol_data seed %0d", seed);

    cycle = 0;
    foreach (hold_bank[port]) hold_bank[port] = 0;
    foreach (refused_run[port]) refused_run[port] = 0;
    reset_reference();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    since_reset = 0;

    fill_all();

    // reads and writes on a few rows, then errors as well
    read_percent   = 60;
    write_percent  = 40;
    inject_percent = 0;
    repeat (TRAFFIC_CYCLES) step(1'b1, -1);
    check(CHECK_SCRUB, scrub_writes == 0, "scrub write without an injected error");
    inject_percent = 6;
    repeat (TRAFFIC_CYCLES) step(1'b1, -1);
    repeat (8) step(1'b0, -1);

    // every error found again until its scrub lands, and none after that
    sweep();
    sweep();
    errors_before = error_count;
    sweep();
    check(CHECK_SCRUB, error_count == errors_before, $sformatf(
          "%0d errors still stored after two sweeps", error_count - errors_before));
    check(CHECK_SCRUB, scrub_writes > 0, "no scrub write seen");

    // Streaming load of a dirty miss stream at 0.4 lines per cycle: 0.4 write beats per port
    // and 0.4 reads per cycle. The waits are printed, the checks are those of any traffic.
    read_percent  = 44;
    write_percent = 46;
    measuring     = 1'b1;
    repeat (TRAFFIC_CYCLES) step(1'b1, -1);
    measuring = 1'b0;
    $display("streaming load: %0.3f writes per cycle, %0.2f cycles presented per write, %0.3f reads per cycle, %0.2f reads queued on average",
             real'(measure_writes) / real'(measure_cycles),
             real'(measure_presented) / real'(measure_writes),
             real'(measure_reads) / real'(measure_cycles),
             real'(measure_queued) / real'(measure_cycles));
    read_percent  = 60;
    write_percent = 40;

    // a write kept out of its sub-bank by back-to-back reads raises wait, on each port
    read_percent   = 100;
    inject_percent = 0;
    repeat (400) step(1'b1, 1);
    check(CHECK_WRITE_WAIT, wr_wait_seen[1], "wait of sub-bank 1 never raised");
    repeat (400) step(1'b1, 2);
    check(CHECK_WRITE_WAIT, wr_wait_seen[2], "wait of sub-bank 2 never raised");

    // reset in mid-traffic, then a read and a write in the first cycle
    read_percent = 60;
    repeat (300) step(1'b1, -1);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) begin
      @(posedge clk);
      cycle++;
      check(CHECK_RESET, !rsp_valid && !err.valid && wr_wait == '0 && pin_req == '0,
            "array active in reset");
    end
    @(negedge clk);
    pending.delete();
    responses_due.delete();
    errors_due.delete();
    foreach (landings[index]) begin
      known[location_of(landings[index].set, landings[index].way, landings[index].beat)] = 1'b0;
    end
    landings.delete();
    reset_reference();
    foreach (refused_run[port]) refused_run[port] = 0;
    rst_n = 1'b1;
    since_reset = 0;
    if (known[0] && known[1]) begin
      rd_valid = 1'b1;
      rd = '{set: location_set(0), way: location_way(0), dest: DEST_WB, dest_id: trk_id_t'(3)};
    end
    // location 13 is on sub-bank 2 and location 7 on sub-bank 1
    wr_valid = '0;
    wr_valid[2] = 1'b1;
    wr_valid[1] = 1'b1;
    wr[2] = '{
        set: location_set(13),
        way: location_way(13),
        beat: location_beat(13),
        data: random_beat(),
        poison: '0
    };
    wr[1] = '{
        set: location_set(7),
        way: location_way(7),
        beat: location_beat(7),
        data: random_beat(),
        poison: '0
    };
    step(1'b0, -1);
    check(CHECK_RESET, !write_taken[2] && !write_taken[1],
          "write taken in the first cycle after reset");
    step(1'b0, -1);
    check(CHECK_RESET, write_taken[2] && write_taken[1],
          "write refused in the second cycle after reset");
    fill_all();
    repeat (TRAFFIC_CYCLES / 2) step(1'b1, -1);
    repeat (8) step(1'b0, -1);

    for (int group = 0; group < CHECK_GROUPS; group++) begin
      automatic check_e name = check_e'(group);
      automatic bit good = failures[group] == 0 && passes[group] > 0;
      $display("%-18s %8d checks %6d failures %s", name.name(), passes[group] + failures[group],
               failures[group], good ? "pass" : "FAIL");
      if (good) groups_passed++;
      else groups_failed++;
    end
    $display("errors found %0d, scrub writes %0d", error_count, scrub_writes);
    check(CHECK_WRITE_READY, passed_waiting_port > 0,
          "no write taken beside a port that waits for a queued read of its line");
    $display("reads started %0d, queued reads passed %0d, queue peak %0d, writes behind a queued read %0d",
             starts, out_of_order, queue_peak, same_line_waits);
    $display("writes taken beside a port waiting for a queued read %0d", passed_waiting_port);
    $display("%0d passed, %0d failed", groups_passed, groups_failed);
    if (groups_failed != 0) $fatal(1, "tb_sol_data failed");
    $finish;
  end

endmodule

module tb_ingress;

  import sol_pkg::*;
  import tb_ingress_pkg::*;

  // libc exit ends the run with its status, because $finish under Verilator always returns 0
  // and prints lines after the summary
  import "DPI-C" function void exit(input int status);

  localparam int unsigned WINDOW = 2000;
  localparam real RETURN_BOUND = 0.9;
  localparam real REQUEST_BOUND = 0.9;
  localparam real PORT_BOUND = 0.99;
  localparam longint REQUEST_LATENCY = 2;
  localparam longint RETURN_LATENCY = 2;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          init_done = 1'b0;
  logic                          hold = 1'b0;
  logic                          idle;
  cfg_t                          cfg = '0;

  core_knobs_t                   core_knobs        [ NUM_CORES];
  slice_knobs_t                  slice_knobs       [NUM_SLICES];

  logic         [ NUM_CORES-1:0] core_req_valid;
  logic         [ NUM_CORES-1:0] core_req_ready;
  core_req_t    [ NUM_CORES-1:0] core_req;
  logic         [ NUM_CORES-1:0] core_wdata_valid;
  logic         [ NUM_CORES-1:0] core_wdata_ready;
  core_wdata_t  [ NUM_CORES-1:0] core_wdata;
  logic         [ NUM_CORES-1:0] core_rsp_valid;
  logic         [ NUM_CORES-1:0] core_rsp_ready;
  core_rsp_t    [ NUM_CORES-1:0] core_rsp;
  logic         [ NUM_CORES-1:0] core_rdata_valid;
  logic         [ NUM_CORES-1:0] core_rdata_ready;
  core_rdata_t  [ NUM_CORES-1:0] core_rdata;
  logic         [ NUM_CORES-1:0] core_snp_valid;
  logic         [ NUM_CORES-1:0] core_snp_ready;
  core_snp_t    [ NUM_CORES-1:0] core_snp;
  logic         [ NUM_CORES-1:0] core_snprsp_valid;
  logic         [ NUM_CORES-1:0] core_snprsp_ready;
  core_snprsp_t [ NUM_CORES-1:0] core_snprsp;

  logic         [NUM_SLICES-1:0] slc_req_valid;
  slc_req_t     [NUM_SLICES-1:0] slc_req;
  logic         [NUM_SLICES-1:0] slc_credit;
  logic         [NUM_SLICES-1:0] slc_evict_credit;
  logic         [NUM_SLICES-1:0] slc_wdata_valid;
  slc_wdata_t   [NUM_SLICES-1:0] slc_wdata;
  logic         [NUM_SLICES-1:0] slc_snprsp_valid;
  slc_snprsp_t  [NUM_SLICES-1:0] slc_snprsp;
  trk_vec_t     [NUM_SLICES-1:0] slc_deliver;
  core_vec_t    [NUM_SLICES-1:0] slc_rdata_offer;
  slc_grant_t   [NUM_SLICES-1:0] slc_rdata_grant;
  logic         [NUM_SLICES-1:0] slc_rdata_valid;
  slc_rdata_t   [NUM_SLICES-1:0] slc_rdata;
  core_vec_t    [NUM_SLICES-1:0] slc_rsp_offer;
  slc_grant_t   [NUM_SLICES-1:0] slc_rsp_grant;
  logic         [NUM_SLICES-1:0] slc_rsp_valid;
  slc_rsp_t     [NUM_SLICES-1:0] slc_rsp;
  core_vec_t    [NUM_SLICES-1:0] slc_snp_offer;
  slc_grant_t   [NUM_SLICES-1:0] slc_snp_grant;
  logic         [NUM_SLICES-1:0] slc_snp_valid;
  core_snp_t    [NUM_SLICES-1:0] slc_snp;

  int                            core_errors       [ NUM_CORES];
  int                            core_busy         [ NUM_CORES];
  int                            slice_errors      [NUM_SLICES];
  int                            slice_busy        [NUM_SLICES];

  always #5 clk = !clk;

  sol_ingress u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .init_done_i        (init_done),
      .hold_i             (hold),
      .idle_o             (idle),
      .core_req_valid_i   (core_req_valid),
      .core_req_ready_o   (core_req_ready),
      .core_req_i         (core_req),
      .core_wdata_valid_i (core_wdata_valid),
      .core_wdata_ready_o (core_wdata_ready),
      .core_wdata_i       (core_wdata),
      .core_rsp_valid_o   (core_rsp_valid),
      .core_rsp_ready_i   (core_rsp_ready),
      .core_rsp_o         (core_rsp),
      .core_rdata_valid_o (core_rdata_valid),
      .core_rdata_ready_i (core_rdata_ready),
      .core_rdata_o       (core_rdata),
      .core_snp_valid_o   (core_snp_valid),
      .core_snp_ready_i   (core_snp_ready),
      .core_snp_o         (core_snp),
      .core_snprsp_valid_i(core_snprsp_valid),
      .core_snprsp_ready_o(core_snprsp_ready),
      .core_snprsp_i      (core_snprsp),
      .slc_req_valid_o    (slc_req_valid),
      .slc_req_o          (slc_req),
      .slc_credit_i       (slc_credit),
      .slc_evict_credit_i (slc_evict_credit),
      .slc_wdata_valid_o  (slc_wdata_valid),
      .slc_wdata_o        (slc_wdata),
      .slc_snprsp_valid_o (slc_snprsp_valid),
      .slc_snprsp_o       (slc_snprsp),
      .slc_deliver_o      (slc_deliver),
      .slc_rdata_offer_i  (slc_rdata_offer),
      .slc_rdata_grant_o  (slc_rdata_grant),
      .slc_rdata_valid_i  (slc_rdata_valid),
      .slc_rdata_i        (slc_rdata),
      .slc_rsp_offer_i    (slc_rsp_offer),
      .slc_rsp_grant_o    (slc_rsp_grant),
      .slc_rsp_valid_i    (slc_rsp_valid),
      .slc_rsp_i          (slc_rsp),
      .slc_snp_offer_i    (slc_snp_offer),
      .slc_snp_grant_o    (slc_snp_grant),
      .slc_snp_valid_i    (slc_snp_valid),
      .slc_snp_i          (slc_snp)
  );

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    tb_ingress_core #(
        .CORE_ID(c)
    ) u_core (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .knobs_i       (core_knobs[c]),
        .req_valid_o   (core_req_valid[c]),
        .req_ready_i   (core_req_ready[c]),
        .req_o         (core_req[c]),
        .wdata_valid_o (core_wdata_valid[c]),
        .wdata_ready_i (core_wdata_ready[c]),
        .wdata_o       (core_wdata[c]),
        .rsp_valid_i   (core_rsp_valid[c]),
        .rsp_ready_o   (core_rsp_ready[c]),
        .rsp_i         (core_rsp[c]),
        .rdata_valid_i (core_rdata_valid[c]),
        .rdata_ready_o (core_rdata_ready[c]),
        .rdata_i       (core_rdata[c]),
        .snp_valid_i   (core_snp_valid[c]),
        .snp_ready_o   (core_snp_ready[c]),
        .snp_i         (core_snp[c]),
        .snprsp_valid_o(core_snprsp_valid[c]),
        .snprsp_ready_i(core_snprsp_ready[c]),
        .snprsp_o      (core_snprsp[c]),
        .errors_o      (core_errors[c]),
        .busy_o        (core_busy[c])
    );
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
    tb_ingress_slice #(
        .SLICE_ID(s)
    ) u_slice (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .init_done_i   (init_done),
        .knobs_i       (slice_knobs[s]),
        .req_valid_i   (slc_req_valid[s]),
        .req_i         (slc_req[s]),
        .credit_o      (slc_credit[s]),
        .evict_credit_o(slc_evict_credit[s]),
        .wdata_valid_i (slc_wdata_valid[s]),
        .wdata_i       (slc_wdata[s]),
        .snprsp_valid_i(slc_snprsp_valid[s]),
        .snprsp_i      (slc_snprsp[s]),
        .deliver_i     (slc_deliver[s]),
        .rdata_offer_o (slc_rdata_offer[s]),
        .rdata_grant_i (slc_rdata_grant[s]),
        .rdata_valid_o (slc_rdata_valid[s]),
        .rdata_o       (slc_rdata[s]),
        .rsp_offer_o   (slc_rsp_offer[s]),
        .rsp_grant_i   (slc_rsp_grant[s]),
        .rsp_valid_o   (slc_rsp_valid[s]),
        .rsp_o         (slc_rsp[s]),
        .snp_offer_o   (slc_snp_offer[s]),
        .snp_grant_i   (slc_snp_grant[s]),
        .snp_valid_o   (slc_snp_valid[s]),
        .snp_o         (slc_snp[s]),
        .errors_o      (slice_errors[s]),
        .busy_o        (slice_busy[s])
    );
  end

  // scoreboards
  typedef struct {
    slice_id_t  slice;
    slc_rdata_t message;
  } rdata_item_t;

  typedef struct {
    slice_id_t slice;
    slc_rsp_t  message;
  } rsp_item_t;

  core_req_t                     expected_req        [ NUM_CORES] [NUM_SLICES] [$];
  slice_id_t                     writeback_slice     [ NUM_CORES] [         $];
  int                            writeback_beats     [ NUM_CORES];
  core_wdata_t                   expected_wb         [ NUM_CORES] [NUM_SLICES] [$];
  core_wdata_t                   expected_snpdata    [ NUM_CORES] [NUM_SLICES] [$];
  core_snprsp_t                  expected_snprsp     [ NUM_CORES] [NUM_SLICES] [$];
  rdata_item_t                   expected_rdata      [ NUM_CORES] [         $];
  rsp_item_t                     expected_rsp        [ NUM_CORES] [         $];
  core_snp_t                     expected_snp        [ NUM_CORES] [         $];
  trk_vec_t     [NUM_SLICES-1:0] expected_delivery;
  slc_grant_t   [NUM_SLICES-1:0] second_beat;

  int                            monitor_errors = 0;
  logic                          measuring = 1'b0;
  core_vec_t                     measured_cores = '1;
  int                            return_beats        [NUM_SLICES];
  int                            requests_sent       [NUM_SLICES];
  int                            requests_from_core  [ NUM_CORES];
  int                            port_beats          [ NUM_CORES];
  int                            port_responses      [ NUM_CORES];

  function automatic void fail(string message);
    monitor_errors++;
    if (monitor_errors <= 20) begin
      $display("[%0t] monitor: %s", $time, message);
    end
  endfunction

  function automatic logic eviction(req_op_e op);
    return op inside {REQ_EVICT, REQ_WRITEBACK};
  endfunction

  function automatic void clear_scoreboards();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        expected_req[c][s].delete();
        expected_wb[c][s].delete();
        expected_snpdata[c][s].delete();
        expected_snprsp[c][s].delete();
      end
      writeback_slice[c].delete();
      writeback_beats[c] = 0;
      expected_rdata[c].delete();
      expected_rsp[c].delete();
      expected_snp[c].delete();
    end
    expected_delivery = '0;
    second_beat = '0;
  endfunction

  function automatic int scoreboard_entries();
    int count;
    count = 0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        count += expected_req[c][s].size() + expected_wb[c][s].size() +
            expected_snpdata[c][s].size() + expected_snprsp[c][s].size();
      end
      count += writeback_slice[c].size() + expected_rdata[c].size() + expected_rsp[c].size() +
          expected_snp[c].size();
    end
    return count;
  endfunction

  // requests, write data and snoop answers on their way to a slice
  function automatic int toward_slices();
    int count;
    count = 0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        count += expected_req[c][s].size() + expected_wb[c][s].size() +
            expected_snpdata[c][s].size() + expected_snprsp[c][s].size();
      end
      count += writeback_slice[c].size();
    end
    return count;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_scoreboards();
    end else begin
      trk_vec_t [NUM_SLICES-1:0] next_delivery;
      next_delivery = '0;

      if (hold && core_req_ready != '0) begin
        fail("a core port is ready while the ingress holds");
      end

      // nothing moves before initialization
      if (!init_done) begin
        if (core_req_ready != '0 || core_wdata_ready != '0 || core_snprsp_ready != '0) begin
          fail("a core port is ready before initialization");
        end
        if (core_rsp_valid != '0 || core_rdata_valid != '0 || core_snp_valid != '0) begin
          fail("a core port is valid before initialization");
        end
      end

      // core side
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (core_req_valid[c] && core_req_ready[c]) begin
          slice_id_t s;
          s = reference_slice(core_req[c].line, cfg.slices);
          expected_req[c][s].push_back(core_req[c]);
          if (core_req[c].op == REQ_WRITEBACK) begin
            writeback_slice[c].push_back(s);
          end
        end
        if (core_wdata_valid[c] && core_wdata_ready[c]) begin
          if (core_wdata[c].kind == WDATA_WRITEBACK) begin
            if (writeback_slice[c].size() == 0) begin
              fail($sformatf("core %0d sent WriteBack data without a request", c));
            end else begin
              expected_wb[c][writeback_slice[c][0]].push_back(core_wdata[c]);
              writeback_beats[c]++;
              if (writeback_beats[c] == BEATS) begin
                writeback_beats[c] = 0;
                void'(writeback_slice[c].pop_front());
              end
            end
          end else begin
            expected_snpdata[c][core_wdata[c].tag.slice].push_back(core_wdata[c]);
          end
        end
        if (core_snprsp_valid[c] && core_snprsp_ready[c]) begin
          expected_snprsp[c][core_snprsp[c].tag.slice].push_back(core_snprsp[c]);
        end
        if (core_rsp_valid[c] && core_rsp_ready[c]) begin
          port_responses[c] += int'(measuring);
          if (expected_rsp[c].size() == 0) begin
            fail($sformatf("core %0d got a response nobody sent", c));
          end else begin
            rsp_item_t item;
            item = expected_rsp[c].pop_front();
            if (core_rsp[c] != item.message.rsp) begin
              fail($sformatf("core %0d response differs", c));
            end
            next_delivery[item.slice][item.message.tracker] = 1'b1;
          end
        end
        if (core_rdata_valid[c] && core_rdata_ready[c]) begin
          port_beats[c] += int'(measuring);
          if (expected_rdata[c].size() == 0) begin
            fail($sformatf("core %0d got read data nobody sent", c));
          end else begin
            rdata_item_t item;
            item = expected_rdata[c].pop_front();
            if (core_rdata[c] != item.message.beat) begin
              fail($sformatf("core %0d read data differs", c));
            end
            if (item.message.beat.beat) begin
              next_delivery[item.slice][item.message.tracker] = 1'b1;
            end
          end
        end
        if (core_snp_valid[c] && core_snp_ready[c]) begin
          if (expected_snp[c].size() == 0) begin
            fail($sformatf("core %0d got a snoop nobody sent", c));
          end else if (core_snp[c] != expected_snp[c].pop_front()) begin
            fail($sformatf("core %0d snoop differs", c));
          end
        end
      end

      // slice side
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (slc_req_valid[s]) begin
          core_id_t c;
          c = slc_req[s].core;
          requests_sent[s] += int'(measuring);
          requests_from_core[c] += int'(measuring);
          // reads and evictions each keep their order, and evictions may pass reads
          begin
            int index;
            index = -1;
            foreach (expected_req[c][s][i]) begin
              if (index < 0 && eviction(expected_req[c][s][i].op) == eviction(slc_req[s].op)) begin
                index = i;
              end
            end
            if (index < 0) begin
              fail($sformatf("slice %0d got a request from core %0d that was not sent to it", s, c
                   ));
            end else begin
              core_req_t sent;
              sent = expected_req[c][s][index];
              expected_req[c][s].delete(index);
              if (slc_req[s].op != sent.op || slc_req[s].line != sent.line ||
                  slc_req[s].txn != sent.txn || slc_req[s].part != sent.part) begin
                fail($sformatf("slice %0d request from core %0d differs or is out of order", s, c));
              end
            end
          end
        end
        if (slc_wdata_valid[s]) begin
          core_id_t c;
          c = slc_wdata[s].core;
          if (slc_wdata[s].kind == WDATA_WRITEBACK) begin
            if (expected_wb[c][s].size() == 0) begin
              fail($sformatf("slice %0d got WriteBack data core %0d did not send", s, c));
            end else begin
              core_wdata_t sent;
              sent = expected_wb[c][s].pop_front();
              if (slc_wdata[s].beat != sent.beat || slc_wdata[s].data != sent.data) begin
                fail($sformatf("slice %0d WriteBack data from core %0d differs", s, c));
              end
            end
          end else begin
            if (expected_snpdata[c][s].size() == 0) begin
              fail($sformatf("slice %0d got snoop data core %0d did not send", s, c));
            end else begin
              core_wdata_t sent;
              sent = expected_snpdata[c][s].pop_front();
              if (slc_wdata[s].beat != sent.beat || slc_wdata[s].data != sent.data ||
                  slc_wdata[s].tracker != sent.tag.tracker) begin
                fail($sformatf("slice %0d snoop data from core %0d differs", s, c));
              end
            end
          end
        end
        if (slc_snprsp_valid[s]) begin
          core_id_t c;
          c = slc_snprsp[s].core;
          if (expected_snprsp[c][s].size() == 0) begin
            fail($sformatf("slice %0d got a snoop response core %0d did not send", s, c));
          end else begin
            core_snprsp_t sent;
            sent = expected_snprsp[c][s].pop_front();
            if (slc_snprsp[s].tracker != sent.tag.tracker || slc_snprsp[s].held != sent.held ||
                slc_snprsp[s].dirty != sent.dirty) begin
              fail($sformatf("slice %0d snoop response from core %0d differs", s, c));
            end
          end
        end

        // return channels, routed by the grant of this cycle or the one before
        if (slc_rdata_valid[s]) begin
          core_id_t c;
          if (slc_rdata_grant[s].valid && second_beat[s].valid) begin
            fail($sformatf("slice %0d granted rdata while sending a second beat", s));
          end
          if (slc_rdata_grant[s].valid) begin
            c = slc_rdata_grant[s].core;
          end else if (second_beat[s].valid) begin
            c = second_beat[s].core;
          end else begin
            fail($sformatf("slice %0d sent read data without a grant", s));
            c = '0;
          end
          expected_rdata[c].push_back('{slice: slice_id_t'(s), message: slc_rdata[s]});
          if (measuring && measured_cores[c]) begin
            return_beats[s]++;
          end
        end
        second_beat[s] = '{
            valid: slc_rdata_grant[s].valid && slc_rdata_valid[s],
            core: slc_rdata_grant[s].core
        };
        if (slc_rsp_valid[s]) begin
          if (!slc_rsp_grant[s].valid) begin
            fail($sformatf("slice %0d sent a response without a grant", s));
          end
          expected_rsp[slc_rsp_grant[s].core].push_back('{slice: slice_id_t'(s),
                                                        message: slc_rsp[s]});
        end
        if (slc_snp_valid[s]) begin
          if (!slc_snp_grant[s].valid) begin
            fail($sformatf("slice %0d sent a snoop without a grant", s));
          end
          expected_snp[slc_snp_grant[s].core].push_back(slc_snp[s]);
        end
      end

      // delivery follows the core's acceptance by one cycle
      if (slc_deliver != expected_delivery) begin
        fail("delivery reports differ from the responses accepted in the cycle before");
      end
      expected_delivery = next_delivery;
    end
  end

  // A slice sends a request in every cycle in which some head may go to it, and its
  // round-robin pointer never passes a head that keeps requesting, so such a head waits
  // for at most one send of every other core. The port's own read and eviction heads for
  // one slice take turns, which doubles the bound.
  localparam int STARVATION_BOUND = 2 * NUM_CORES - 1;

  int read_wait[NUM_CORES][NUM_SLICES];
  int evict_wait[NUM_CORES];
  int longest_wait = 0;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_fairness
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_wait[c]  = '{default: 0};
        evict_wait[c] = 0;
      end else begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          if (u_dut.gen_port[c].u_port.read_ready[s] &&
              !u_dut.gen_port[c].u_port.read_taken[s]) begin
            read_wait[c][s]++;
          end else begin
            read_wait[c][s] = 0;
          end
          if (read_wait[c][s] > longest_wait) begin
            longest_wait = read_wait[c][s];
          end
          if (read_wait[c][s] == STARVATION_BOUND + 1) begin
            fail($sformatf(
                 "core %0d read head for slice %0d waits past %0d sends", c, s, STARVATION_BOUND));
          end
        end
        if (u_dut.gen_port[c].u_port.evict_ready != '0 &&
            !u_dut.gen_port[c].u_port.evict_taken) begin
          evict_wait[c]++;
        end else begin
          evict_wait[c] = 0;
        end
        if (evict_wait[c] > longest_wait) begin
          longest_wait = evict_wait[c];
        end
        if (evict_wait[c] == STARVATION_BOUND + 1) begin
          fail($sformatf("core %0d eviction head waits past %0d sends", c, STARVATION_BOUND));
        end
      end
    end
  end

  // test control
  int passed = 0;
  int failed = 0;

  function automatic int total_errors();
    int count;
    count = monitor_errors;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      count += core_errors[c];
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      count += slice_errors[s];
    end
    return count;
  endfunction

  function automatic int busy_total();
    int count;
    count = scoreboard_entries();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      count += core_busy[c];
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      count += slice_busy[s];
    end
    return count;
  endfunction

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_quiet();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c] = CORE_QUIET;
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s] = SLICE_QUIET;
    end
  endtask

  task automatic set_random(int unsigned withdraw_percent);
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c] = '{
          traffic: 1'b1,
          req_percent: 8'($urandom_range(20, 80)),
          writeback_percent: 8'(25),
          ready_percent: 8'($urandom_range(40, 100)),
          stall: 1'b0,
          dirty_percent: 8'(50),
          gap_percent: 8'(20),
          snoop_delay: 8'(8),
          free_run: 1'b0,
          aim: 1'b0,
          aim_slice: '0
      };
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s] = '{
          hold_credits: 1'b0,
          credit_percent: 8'($urandom_range(30, 100)),
          offer_percent: 8'($urandom_range(50, 100)),
          withdraw_percent: 8'(withdraw_percent),
          snoop_percent: 8'(15),
          response_delay: 8'(24),
          hold_responses: 1'b0,
          stream: '0,
          stream_rsp: 1'b0,
          sink: 1'b0
      };
    end
  endtask

  // stop new work and wait until every model, queue and scoreboard is empty
  task automatic drain(string name);
    int waited;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c].traffic = 1'b0;
      core_knobs[c].stall = 1'b0;
      core_knobs[c].ready_percent = 8'(100);
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s].snoop_percent = '0;
      slice_knobs[s].stream = '0;
      slice_knobs[s].stream_rsp = 1'b0;
      slice_knobs[s].hold_credits = 1'b0;
      slice_knobs[s].hold_responses = 1'b0;
      slice_knobs[s].withdraw_percent = '0;
    end
    waited = 0;
    while (busy_total() != 0 && waited < 5000) begin
      cycles(1);
      waited++;
    end
    cycles(10);
    if (busy_total() != 0) begin
      fail($sformatf("%s: %0d items still in flight after the drain", name, busy_total()));
    end
  endtask

  task automatic finish_test(string name, int errors_before);
    if (total_errors() == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, total_errors() - errors_before);
    end
  endtask

  // tests
  task automatic test_init();
    int errors_before;
    errors_before = total_errors();
    set_quiet();
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c].traffic = 1'b1;
      core_knobs[c].req_percent = 8'(100);
      core_knobs[c].writeback_percent = 8'(30);
    end
    rst_n = 1'b0;
    init_done = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    cycles(40);
    if (core_req_valid != '1) begin
      fail("init: cores do not present requests before initialization");
    end
    @(negedge clk);
    init_done = 1'b1;
    #1;
    if (core_req_ready != '1) begin
      fail("init: a request is refused in the first cycle after initialization");
    end
    cycles(200);
    drain("init");
    finish_test("nothing accepted before initialization, first access right after", errors_before);
  endtask

  task automatic test_random(string name, slice_count_e count, int unsigned withdraw_percent,
                             int length);
    int errors_before;
    errors_before = total_errors();
    cfg.slices = count;
    set_random(withdraw_percent);
    cycles(length);
    drain(name);
    set_quiet();
    finish_test(name, errors_before);
  endtask

  task automatic test_writeback_deadlock();
    int errors_before;
    line_t third_line;
    errors_before = total_errors();
    set_quiet();
    cfg.slices = SLICES_8;

    // every credit of slice 3 is taken by requests of other cores that stay open, the general
    // ones by reads and the eviction credits by two Evicts each from cores 12 to 15
    slice_knobs[3].hold_credits = 1'b1;
    slice_knobs[3].hold_responses = 1'b1;
    for (int unsigned c = 1; c < 12; c++) begin
      core_knobs[c].traffic = 1'b1;
      core_knobs[c].req_percent = 8'(50);
      core_knobs[c].aim = 1'b1;
      core_knobs[c].aim_slice = slice_id_t'(3);
    end
    cycles(200);
    for (int unsigned c = 1; c < 12; c++) begin
      core_knobs[c].traffic = 1'b0;
    end
    gen_core[12].u_core.push_request(REQ_EVICT, line_for_slice(3, SLICES_8));
    gen_core[13].u_core.push_request(REQ_EVICT, line_for_slice(3, SLICES_8));
    gen_core[14].u_core.push_request(REQ_EVICT, line_for_slice(3, SLICES_8));
    gen_core[15].u_core.push_request(REQ_EVICT, line_for_slice(3, SLICES_8));
    gen_core[12].u_core.push_request(REQ_EVICT, line_for_slice(3, SLICES_8));
    gen_core[13].u_core.push_request(REQ_EVICT, line_for_slice(3, SLICES_8));
    gen_core[14].u_core.push_request(REQ_EVICT, line_for_slice(3, SLICES_8));
    gen_core[15].u_core.push_request(REQ_EVICT, line_for_slice(3, SLICES_8));
    cycles(20);
    if (u_dut.u_reqxbar.gen_slice[3].credit_q != '0 ||
        u_dut.u_reqxbar.gen_slice[3].evict_credit_q != '0) begin
      fail("writeback deadlock: slice 3 still has credits");
    end

    // Slice 3 waits on dirty snoop data from core 0, which first writes back a line of slice 3
    // and one of slice 5 with their data, which fill the buffer, and then presents a third
    // WriteBack before it answers the snoop.
    core_knobs[0].dirty_percent = 8'(100);
    core_knobs[0].snoop_delay   = 8'(12);
    gen_slice[3].u_slice.send_snoop(0);
    gen_core[0].u_core.push_request(REQ_WRITEBACK, line_for_slice(3, SLICES_8));
    gen_core[0].u_core.push_request(REQ_WRITEBACK, line_for_slice(5, SLICES_8));
    third_line = line_for_slice(6, SLICES_8);
    gen_core[0].u_core.push_request(REQ_WRITEBACK, third_line);
    cycles(150);
    if (gen_slice[3].u_slice.snoops_waiting_data(0) != 0) begin
      fail("writeback deadlock: snoop data from core 0 did not get past its WriteBacks");
    end
    if (gen_slice[3].u_slice.requests_from(0, REQ_WRITEBACK) != 0) begin
      fail("writeback deadlock: the WriteBack reached slice 3 without a credit");
    end
    if (gen_slice[5].u_slice.requests_from(0, REQ_WRITEBACK) != 0) begin
      fail("writeback deadlock: a second WriteBack passed the one without a credit");
    end
    if (int'(u_dut.gen_port[0].u_port.unsent_q) != 2 || int'(u_dut.gen_port[0].u_port.held_q) != 4) begin
      fail("writeback deadlock: the port does not hold two unsent WriteBacks with their data");
    end
    if (!core_req_valid[0] || core_req[0].line != third_line) begin
      fail("writeback deadlock: the third WriteBack is not waiting at the port");
    end

    // releasing the credits lets every WriteBack through
    drain("writeback deadlock");
    set_quiet();
    finish_test("snoop data passes two uncredited WriteBacks (R1)", errors_before);
  endtask

  // held beats of port 0 when a send meets an arriving beat of an unsent WriteBack
  logic [sol_ingress_pkg::WB_BUFFER_DEPTH:0] send_meets_beat;

  always @(posedge clk) begin
    if (rst_n && u_dut.gen_port[0].u_port.writeback_sent &&
        u_dut.gen_port[0].u_port.wb_beat_accept && u_dut.gen_port[0].u_port.beat_of_unsent) begin
      send_meets_beat[u_dut.gen_port[0].u_port.held_q] = 1'b1;
    end
  end

  task automatic reset_quiet();
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(30);
    @(negedge clk);
    init_done = 1'b1;
  endtask

  // A WriteBack sent in the cycle in which a beat of an unsent WriteBack arrives (X1). Slice 3
  // starts from reset without credits and core 0 holds its data. The release of the data is
  // swept against the release of the credits, so that the send of the first WriteBack meets
  // each beat of one or two WriteBacks to slice 3, behind 0 to 3 held beats.
  task automatic test_writeback_send_cycle();
    int errors_before;
    logic [sol_ingress_pkg::WB_BUFFER_DEPTH:0] expected;
    errors_before = total_errors();
    send_meets_beat = '0;
    for (int writebacks = 1; writebacks <= 2; writebacks++) begin
      for (int offset = -6; offset <= 6; offset++) begin
        set_quiet();
        cfg.slices = SLICES_8;
        slice_knobs[3].hold_credits = 1'b1;
        core_knobs[0].gap_percent = 8'(100);
        reset_quiet();
        for (int w = 0; w < writebacks; w++) begin
          gen_core[0].u_core.push_request(REQ_WRITEBACK, line_for_slice(3, SLICES_8));
        end
        cycles(10);
        if (int'(u_dut.gen_port[0].u_port.unsent_q) != writebacks) begin
          fail($sformatf("send cycle: %0d WriteBacks presented, %0d unsent at the port", writebacks,
                         u_dut.gen_port[0].u_port.unsent_q));
        end
        @(negedge clk);
        if (offset < 0) begin
          core_knobs[0].gap_percent = 8'(0);
          cycles(-offset);
          slice_knobs[3].hold_credits = 1'b0;
        end else begin
          slice_knobs[3].hold_credits = 1'b0;
          cycles(offset);
          core_knobs[0].gap_percent = 8'(0);
        end
        drain("send cycle");
      end
    end
    set_quiet();
    cfg.slices = SLICES_8;
    expected = '0;
    expected[3:0] = 4'hf;
    $display("  held beats met by a send in the cycle of an arriving beat: %b (bit per count)",
             send_meets_beat);
    if ((send_meets_beat & expected) != expected) begin
      fail("send cycle: a send did not meet an arriving beat behind each of 0 to 3 held beats");
    end
    finish_test("WriteBack sent in the cycle of an arriving beat (X1)", errors_before);
  endtask

  task automatic measure_return(string label, output real worst);
    return_beats = '{default: 0};
    cycles(200);
    measuring = 1'b1;
    cycles(WINDOW);
    measuring = 1'b0;
    worst = 2.0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      real rate;
      rate = real'(return_beats[s]) / real'(WINDOW);
      if (rate < worst) begin
        worst = rate;
      end
    end
    $display("  %s: lowest rdata throughput %0.3f beats per cycle per slice", label, worst);
  endtask

  // The streaming slice models send responses that answer no request, which the open counts
  // of the ports flag. Those checks are off while they stream, and a reset afterwards clears
  // the counts before the next test.
  bit unsolicited;

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_unsolicited
    for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
      always @(unsolicited) begin
        if (unsolicited) begin
          $assertoff(0, u_dut.gen_port[c].u_port.gen_open_check[s].response_was_open);
          $assertoff(0, u_dut.gen_port[c].u_port.gen_open_check[s].two_responses_were_open);
          $assertoff(0, u_dut.gen_port[c].u_port.gen_open_check[s].open_within_limit);
        end else begin
          $asserton(0, u_dut.gen_port[c].u_port.gen_open_check[s].response_was_open);
          $asserton(0, u_dut.gen_port[c].u_port.gen_open_check[s].two_responses_were_open);
          $asserton(0, u_dut.gen_port[c].u_port.gen_open_check[s].open_within_limit);
        end
      end
    end
  end

  task automatic reset_after_streaming();
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    unsolicited = 1'b0;
    cycles(30);
    @(negedge clk);
    init_done = 1'b1;
    cycles(2);
  endtask

  task automatic test_return_backpressure();
    int  errors_before;
    real baseline;
    real stalled;
    errors_before = total_errors();
    set_quiet();
    cfg.slices = SLICES_8;
    unsolicited = 1'b1;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s].stream = '1;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c].free_run = 1'b1;
    end
    measured_cores = '1;
    measure_return("every core ready", baseline);
    core_knobs[0].stall = 1'b1;
    measured_cores = ~core_vec_t'(1);
    measure_return("core 0 holding ready low, other cores", stalled);
    if (baseline < RETURN_BOUND || stalled < RETURN_BOUND) begin
      fail($sformatf("return throughput below %0.2f beats per cycle per slice", RETURN_BOUND));
    end
    measured_cores = '1;
    drain("return backpressure");
    set_quiet();
    reset_after_streaming();
    finish_test("a stalled core does not slow the others (R9)", errors_before);
  endtask

  task automatic test_port_rate();
    int  errors_before;
    real beats;
    real responses;
    errors_before = total_errors();
    set_quiet();
    cfg.slices = SLICES_8;
    unsolicited = 1'b1;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s].stream = core_vec_t'(1) << 5;
      slice_knobs[s].stream_rsp = 1'b1;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c].free_run = 1'b1;
    end
    cycles(200);
    port_beats = '{default: 0};
    port_responses = '{default: 0};
    measuring = 1'b1;
    cycles(WINDOW);
    measuring = 1'b0;
    beats = real'(port_beats[5]) / real'(WINDOW);
    responses = real'(port_responses[5]) / real'(WINDOW);
    $display("  core 5 takes %0.3f rdata beats and %0.3f responses per cycle", beats, responses);
    if (beats < PORT_BOUND || responses < PORT_BOUND) begin
      fail("a port fed by every slice does not run at full rate");
    end
    drain("port rate");
    set_quiet();
    reset_after_streaming();
    finish_test("one port receives at full rate", errors_before);
  endtask

  // polls in the middle of each cycle so that every signal has settled
  task automatic wait_cycles_until(string what, ref longint cycle, input int limit,
                                   input int which);
    int waited;
    waited = 0;
    forever begin
      @(negedge clk);
      cycle++;
      case (which)
        0: if (core_req_valid[0] && core_req_ready[0]) break;
        1: if (slc_req_valid[2]) break;
        2: if (slc_rdata_offer[2][0]) break;
        default: if (core_rdata_valid[0]) break;
      endcase
      waited++;
      if (waited > limit) begin
        fail($sformatf("latency: no %s", what));
        break;
      end
    end
  endtask

  task automatic test_latency();
    int errors_before;
    longint cycle;
    longint accepted;
    longint delivered;
    longint offered;
    longint presented;
    errors_before = total_errors();
    set_quiet();
    cfg.slices = SLICES_8;
    cycles(20);
    cycle = 0;
    gen_core[0].u_core.push_request(REQ_READ_SHARED, line_for_slice(2, SLICES_8));
    wait_cycles_until("request at the port", cycle, 20, 0);
    accepted = cycle;
    wait_cycles_until("request at the slice", cycle, 20, 1);
    delivered = cycle;
    wait_cycles_until("offer", cycle, 20, 2);
    offered = cycle;
    wait_cycles_until("read data at the port", cycle, 20, 3);
    presented = cycle;
    $display(
        "  request at the slice %0d cycle after acceptance, read data at the port %0d cycles after the offer",
        delivered - accepted, presented - offered);
    if (delivered - accepted != REQUEST_LATENCY || presented - offered != RETURN_LATENCY) begin
      fail("latency differs from the documented cycle counts");
    end
    drain("latency");
    finish_test("unloaded latency through the crossbars", errors_before);
  endtask

  task automatic test_request_throughput();
    int  errors_before;
    real worst;
    real mean;
    errors_before = total_errors();
    set_quiet();
    cfg.slices = SLICES_8;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s].sink = 1'b1;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c].traffic = 1'b1;
      core_knobs[c].req_percent = 8'(100);
      core_knobs[c].free_run = 1'b1;
    end
    cycles(200);
    requests_sent = '{default: 0};
    measuring = 1'b1;
    cycles(WINDOW);
    measuring = 1'b0;
    worst = 2.0;
    mean = 0.0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      real rate;
      rate = real'(requests_sent[s]) / real'(WINDOW);
      mean += rate / real'(NUM_SLICES);
      if (rate < worst) begin
        worst = rate;
      end
    end
    $display("  request throughput %0.3f per cycle per slice, lowest slice %0.3f", mean, worst);
    if (mean < REQUEST_BOUND) begin
      fail($sformatf("request throughput below %0.2f per cycle per slice", REQUEST_BOUND));
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c].traffic = 1'b0;
    end
    cycles(50);
    drain("request throughput");
    set_quiet();
    finish_test("request crossbar throughput (R8)", errors_before);
  endtask

  task automatic test_request_fairness();
    int errors_before;
    int fewest;
    errors_before = total_errors();
    set_quiet();
    cfg.slices = SLICES_8;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s].sink = 1'b1;
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c].traffic = 1'b1;
      core_knobs[c].req_percent = 8'(100);
      core_knobs[c].free_run = 1'b1;
      core_knobs[c].aim = 1'b1;
      core_knobs[c].aim_slice = slice_id_t'(2);
    end
    cycles(200);
    longest_wait = 0;
    requests_from_core = '{default: 0};
    measuring = 1'b1;
    cycles(WINDOW);
    measuring = 1'b0;
    fewest = WINDOW;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (requests_from_core[c] < fewest) begin
        fewest = requests_from_core[c];
      end
    end
    $display(
        "  longest wait of an eligible head %0d sends (bound %0d), fewest requests of a core %0d of %0d",
        longest_wait, STARVATION_BOUND, fewest, WINDOW);
    if (longest_wait > STARVATION_BOUND) begin
      fail("a request head waited past the starvation bound");
    end
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      core_knobs[c].traffic = 1'b0;
    end
    cycles(50);
    drain("request fairness");
    set_quiet();
    finish_test("request arbiter fairness at one slice", errors_before);
  endtask

  task automatic test_hold();
    int errors_before;
    int idle_run;
    int waited;
    int refused;
    errors_before = total_errors();
    cfg.slices = SLICES_8;
    set_random(0);
    cycles(2000);

    // queued requests drain, write data and snoop answers keep flowing
    @(negedge clk);
    hold = 1'b1;
    refused = 0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s].snoop_percent = 8'(5);
    end
    repeat (300) begin
      @(posedge clk);
      refused += $countones(core_req_valid);
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_knobs[s].snoop_percent = '0;
    end
    idle_run = 0;
    waited = 0;
    while (idle_run < 4 && waited < 5000) begin
      @(posedge clk);
      idle_run = idle ? idle_run + 1 : 0;
      refused += $countones(core_req_valid);
      waited++;
    end
    if (idle_run < 4) begin
      fail("hold: the ingress does not report idle");
    end else if (toward_slices() != 0) begin
      fail($sformatf("hold: idle with %0d items on their way to a slice", toward_slices()));
    end
    if (refused == 0) begin
      fail("hold: no core presented a request while the ingress held");
    end

    // release and carry on
    @(negedge clk);
    hold = 1'b0;
    set_random(0);
    cycles(2000);
    drain("hold");
    set_quiet();
    finish_test("hold drains the queues and idle reports it", errors_before);
  endtask

  task automatic test_reset_in_traffic();
    int errors_before;
    errors_before = total_errors();
    cfg.slices = SLICES_8;
    set_random(0);
    cycles(1500);
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(30);
    @(negedge clk);
    init_done = 1'b1;
    cycles(2000);
    drain("reset in traffic");
    set_quiet();
    finish_test("reset in mid-traffic", errors_before);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    set_quiet();
    test_init();
    test_random("random traffic, 8 slices", SLICES_8, 0, 20000);
    test_random("random traffic with withdrawn grants", SLICES_8, 10, 8000);
    test_random("random traffic, 4 slices", SLICES_4, 0, 6000);
    test_random("random traffic, 2 slices", SLICES_2, 0, 6000);
    test_latency();
    test_writeback_deadlock();
    test_writeback_send_cycle();
    test_return_backpressure();
    test_port_rate();
    test_request_throughput();
    test_request_fairness();
    test_hold();
    test_reset_in_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    exit(failed != 0 ? 1 : 0);
  end

endmodule

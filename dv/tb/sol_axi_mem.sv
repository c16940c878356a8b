package sol_axi_mem_pkg;
  import sol_pkg::*;
  import sol_tb_pkg::*;
  import sol_ref_pkg::*;

  localparam int unsigned MAX_OUTSTANDING = 48;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    line_data_t          data;
    line_poison_t        poison;
    logic [1:0]          resp;
    longint unsigned     due;
    bit                  beat;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    logic                user;
    int unsigned         beats;
    line_data_t          data;
    line_poison_t        poison;
    longint unsigned     due;
    bit                  presented;
  } write_t;

  // one AXI slave port of the shared memory
  class sol_axi_port;
    int unsigned slice;
    read_t reads[$];
    write_t writes[$];
    axi_w_t beats[$];
    int r_sel;
    int b_sel;
    bit w_second;
    int unsigned ar_run;
    int unsigned aw_run;
    int unsigned w_run;
    int unsigned r_run;
    int unsigned b_run;

    // port values, outputs as driven in the current cycle
    logic arvalid;
    axi_ax_t ar;
    logic awvalid;
    axi_ax_t aw;
    logic wvalid;
    axi_w_t w;
    logic bready;
    logic rready;
    logic arready;
    logic awready;
    logic wready;
    logic rvalid;
    axi_r_t r;
    logic bvalid;
    axi_b_t b;

    function new(int unsigned index);
      slice = index;
      reset();
    endfunction

    function void reset();
      reads.delete();
      writes.delete();
      beats.delete();
      r_sel = -1;
      b_sel = -1;
      w_second = 1'b0;
      arready = 1'b0;
      awready = 1'b0;
      wready = 1'b0;
      rvalid = 1'b0;
      bvalid = 1'b0;
      r = '0;
      b = '0;
    endfunction

    function logic [1:0] pick_error(logic [1:0] map_resp, bit mapped);
      if (mapped) return map_resp;
      if (mem_ctl.err_rate_permille != 0 && $urandom_range(999) < mem_ctl.err_rate_permille)
        return $urandom_range(1) != 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      return AXI_RESP_OKAY;
    endfunction

    function int unsigned latency(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return $urandom_range(high, low);
    endfunction

    function void check_ax(axi_ax_t ax, string channel, logic user);
      string where;
      where = $sformatf("slice %0d %s", slice, channel);
      check(ax.len == 8'd1 && ax.size == 3'd5 && ax.burst == AXI_BURST_INCR,
            $sformatf("%s: burst len %0d size %0d type %0d", where, ax.len, ax.size, ax.burst));
      check(ax.addr[LINE_OFFSET_W-1:0] == '0, $sformatf("%s: address 0x%012h not line aligned", where, ax.addr));
      check(int'(ax.id) < TRACKERS, $sformatf("%s: id %0d out of range", where, ax.id));
      check(ax.lock == 1'b0 && ax.cache == 4'b0011 && ax.prot == 3'b000 && ax.qos == 4'd0,
            $sformatf("%s: lock %0d cache %0d prot %0d qos %0d", where, ax.lock, ax.cache, ax.prot, ax.qos));
      if (channel == "AR") check(user == 1'b0, $sformatf("%s: ARUSER set", where));
    endfunction

    function logic roll(int unsigned pct, ref int unsigned run);
      logic go;
      go = $urandom_range(99) < pct || run >= 3;
      run = go ? 0 : run + 1;
      return go;
    endfunction

    // The check rests while a full quiesce is open, because the testbench learns the cycle of the
    // load only from a later status read.
    function void check_home(string channel, line_t line);
      if (full_quiesce.open) return;
      check(home_slice(line) == slice, $sformatf("slice %0d: %s of %s, whose home is slice %0d of %0d", slice, channel,
                                                 hex_line(line), home_slice(line), active_slice_count()));
    endfunction

    function void accept_read(axi_ax_t address);
      read_t read;
      line_t line;
      line = address.addr[PA_W-1:LINE_OFFSET_W];
      check_ax(address, "AR", address.user);
      check(reads.size() < MAX_OUTSTANDING, $sformatf("slice %0d: more than %0d reads outstanding", slice,
                                                      MAX_OUTSTANDING));
      if (mem_image.writes_pending.exists(line) && mem_image.writes_pending[line] != 0)
        fail($sformatf("slice %0d: read of %s while a write to it awaits its response", slice, hex_line(line)));
      check_home("AR", line);
      read.id = address.id;
      read.line = line;
      read.data = mem_image.read_data(line);
      read.poison = mem_image.read_poison(line);
      read.resp = pick_error(mem_ctl.rd_err.exists(line) ? mem_ctl.rd_err[line] : AXI_RESP_OKAY,
                             mem_ctl.rd_err.exists(line));
      if (read.resp != AXI_RESP_OKAY) begin
        mem_ctl.read_errors++;
        ref_model.mark_bad(line, '1, 1'b1);
      end
      read.due = cycle + 64'(latency(mem_ctl.rd_lat_min, mem_ctl.rd_lat_max)) - 1;
      read.beat = 1'b0;
      reads.push_back(read);
      if (trace_on && line == trace_line)
        note($sformatf("slice %0d: AR of %s id %0d, resp %0d", slice, hex_line(line), address.id, read.resp));
      mem_ctl.reads++;
      mem_ctl.slice_reads[slice]++;
      if (mem_ctl.line_reads.exists(line)) mem_ctl.line_reads[line]++;
      else mem_ctl.line_reads[line] = 1;
      mem_ctl.outstanding++;
    endfunction

    function void accept_write(axi_ax_t address);
      write_t write;
      line_t line;
      line = address.addr[PA_W-1:LINE_OFFSET_W];
      check_ax(address, "AW", 1'b0);
      check(writes.size() < MAX_OUTSTANDING, $sformatf("slice %0d: more than %0d writes outstanding", slice,
                                                       MAX_OUTSTANDING));
      if (mem_image.writes_pending.exists(line) && mem_image.writes_pending[line] != 0)
        fail($sformatf("slice %0d: second write to %s before the first one's response", slice, hex_line(line)));
      check_home("AW", line);
      if (!mem_image.writes_pending.exists(line)) mem_image.writes_pending[line] = 0;
      mem_image.writes_pending[line]++;
      write = '{default: '0};
      write.id = address.id;
      write.line = line;
      write.user = address.user;
      writes.push_back(write);
      if (trace_on && line == trace_line) note($sformatf("slice %0d: AW of %s id %0d", slice, hex_line(line), address.id));
      pair_beats();
      mem_ctl.writes++;
      mem_ctl.slice_writes[slice]++;
      mem_ctl.outstanding++;
    endfunction

    // beats may come ahead of their address and go to the oldest write still short of data
    function void accept_beat(axi_w_t beat);
      check(beat.strb == '1, $sformatf("slice %0d: WSTRB 0x%08h", slice, beat.strb));
      check(beat.last == w_second, $sformatf("slice %0d: WLAST %0d on beat %0d", slice, beat.last, w_second));
      w_second = !w_second;
      beats.push_back(beat);
      pair_beats();
    endfunction

    function void pair_beats();
      for (int i = 0; i < writes.size() && beats.size() > 0; i++) begin
        while (writes[i].beats < 2 && beats.size() > 0) begin
          axi_w_t beat;
          beat = beats.pop_front();
          writes[i].data[writes[i].beats*BEAT_W+:BEAT_W] = beat.data;
          writes[i].poison[writes[i].beats*WORDS+:WORDS] = beat.user;
          writes[i].beats++;
          if (writes[i].beats == 2) begin
            check(writes[i].user == (writes[i].poison != '0),
                  $sformatf("slice %0d: AWUSER %0d for %s with poison 0x%02h", slice, writes[i].user,
                            hex_line(writes[i].line), writes[i].poison));
            writes[i].due = cycle + 64'(mem_ctl.write_latency(writes[i].line)) - 1;
          end
        end
      end
    endfunction

    function int choose_read();
      int eligible[$];
      for (int i = 0; i < reads.size(); i++) begin
        bit older;
        if (reads[i].due > cycle) continue;
        older = 1'b0;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1'b1;
        if (!older) eligible.push_back(i);
      end
      if (eligible.size() == 0) return -1;
      return eligible[$urandom_range(eligible.size() - 1)];
    endfunction

    function int choose_write();
      int eligible[$];
      for (int i = 0; i < writes.size(); i++) begin
        bit older;
        if (writes[i].beats < 2 || writes[i].due > cycle) continue;
        older = 1'b0;
        for (int j = 0; j < i; j++) if (writes[j].id == writes[i].id) older = 1'b1;
        if (!older) eligible.push_back(i);
      end
      if (eligible.size() == 0) return -1;
      return eligible[$urandom_range(eligible.size() - 1)];
    endfunction

    // the write takes effect when its response is first presented
    function logic [1:0] finish_write(int i);
      logic [1:0] resp;
      resp = pick_error(mem_ctl.wr_err.exists(writes[i].line) ? mem_ctl.wr_err[writes[i].line] : AXI_RESP_OKAY,
                        mem_ctl.wr_err.exists(writes[i].line));
      if (resp == AXI_RESP_OKAY) begin
        mem_image.write(writes[i].line, writes[i].data, writes[i].poison);
      end else begin
        mem_ctl.write_errors++;
        mem_ctl.write_error_lines.push_back(writes[i].line);
        ref_model.write_lost(writes[i].line);
      end
      writes[i].presented = 1'b1;
      return resp;
    endfunction


    function void step();
      if (arvalid && arready) accept_read(ar);
      if (awvalid && awready) accept_write(aw);
      if (wvalid && wready) accept_beat(w);

      if (rvalid && rready) begin
        if (reads[r_sel].beat) begin
          reads.delete(r_sel);
          mem_ctl.outstanding--;
        end else begin
          reads[r_sel].beat = 1'b1;
        end
        r_sel = -1;
      end

      if (bvalid && bready) begin
        mem_image.writes_pending[writes[b_sel].line]--;
        writes.delete(b_sel);
        mem_ctl.outstanding--;
        mem_ctl.slice_write_responses[slice]++;
        b_sel = -1;
      end

      if (r_sel < 0 && roll(mem_ctl.valid_pct, r_run)) begin
        r_sel = choose_read();
        if (r_sel >= 0) begin
          r.id = reads[r_sel].id;
          r.data = reads[r_sel].data[reads[r_sel].beat*BEAT_W+:BEAT_W];
          r.user = reads[r_sel].poison[reads[r_sel].beat*WORDS+:WORDS];
          r.resp = reads[r_sel].resp;
          r.last = reads[r_sel].beat;
        end
      end
      rvalid = r_sel >= 0;

      if (b_sel < 0 && roll(mem_ctl.valid_pct, b_run)) begin
        b_sel = choose_write();
        if (b_sel >= 0) begin
          b.id = writes[b_sel].id;
          b.resp = finish_write(b_sel);
        end
      end
      bvalid = b_sel >= 0;

      arready = roll(mem_ctl.ready_pct, ar_run);
      awready = roll(mem_ctl.ready_pct, aw_run);
      wready = roll(mem_ctl.ready_pct, w_run);
    endfunction
  endclass

endpackage

module sol_axi_mem
  import sol_pkg::*;
  import sol_tb_pkg::*;
  import sol_axi_mem_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic    [NUM_SLICES-1:0] awvalid_i,
  output logic    [NUM_SLICES-1:0] awready_o,
  input  axi_ax_t [NUM_SLICES-1:0] aw_i,
  input  logic    [NUM_SLICES-1:0] wvalid_i,
  output logic    [NUM_SLICES-1:0] wready_o,
  input  axi_w_t  [NUM_SLICES-1:0] w_i,
  output logic    [NUM_SLICES-1:0] bvalid_o,
  input  logic    [NUM_SLICES-1:0] bready_i,
  output axi_b_t  [NUM_SLICES-1:0] b_o,
  input  logic    [NUM_SLICES-1:0] arvalid_i,
  output logic    [NUM_SLICES-1:0] arready_o,
  input  axi_ax_t [NUM_SLICES-1:0] ar_i,
  output logic    [NUM_SLICES-1:0] rvalid_o,
  input  logic    [NUM_SLICES-1:0] rready_i,
  output axi_r_t  [NUM_SLICES-1:0] r_o
);

  // the memory restarts from its initial contents with the block
  always @(negedge rst_ni) begin
    mem_image.reset();
    mem_ctl.outstanding = 0;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_port
    sol_axi_port port = new(s);
    bit seeded;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port.reset();
      end else begin
        if (!seeded) begin
          seeded = 1'b1;
          void'($urandom(seed * 104729 + s));
        end
        port.arvalid = arvalid_i[s];
        port.ar = ar_i[s];
        port.awvalid = awvalid_i[s];
        port.aw = aw_i[s];
        port.wvalid = wvalid_i[s];
        port.w = w_i[s];
        port.bready = bready_i[s];
        port.rready = rready_i[s];
        port.step();
      end
      arready_o[s] <= port.arready;
      awready_o[s] <= port.awready;
      wready_o[s] <= port.wready;
      rvalid_o[s] <= port.rvalid;
      r_o[s] <= port.r;
      bvalid_o[s] <= port.bvalid;
      b_o[s] <= port.b;
    end

    // protocol rules on the design's channels
    a_ar_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      arvalid_i[s] && !arready_o[s] |=> arvalid_i[s] && $stable(ar_i[s]))
    else fail($sformatf("slice %0d: AR dropped or changed before ready", s));

    a_aw_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid_i[s] && !awready_o[s] |=> awvalid_i[s] && $stable(aw_i[s]))
    else fail($sformatf("slice %0d: AW dropped or changed before ready", s));

    a_w_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wvalid_i[s] && !wready_o[s] |=> wvalid_i[s] && $stable(w_i[s]))
    else fail($sformatf("slice %0d: W dropped or changed before ready", s));

    a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({arvalid_i[s], awvalid_i[s], wvalid_i[s], bready_i[s], rready_i[s]}))
    else fail($sformatf("slice %0d: unknown AXI control", s));
  end

endmodule

package sol_checker_pkg;
  import sol_pkg::*;
  import sol_tb_pkg::*;
  import sol_ref_pkg::*;
  import sol_core_pkg::*;

  typedef struct {
    int unsigned slice;
    int unsigned set;
    int unsigned way;
    bit          dirty;
  } loc_t;

  function automatic int unsigned loc_key(int unsigned slice, int unsigned set, int unsigned way);
    return (slice << 16) | (set << 8) | way;
  endfunction

  // copies of the tag, directory and data arrays and the checks made on them
  class sol_llc_arrays;
    logic [TAG_ROW_W-1:0] tag_rows[NUM_SLICES][BANKS][TAG_ROWS];
    logic [DIR_ROW_W-1:0] dir_rows[NUM_SLICES][BANKS][DIR_ROWS];
    logic [DATA_ROW_W-1:0] data_rows[NUM_SLICES][BANKS][DATA_ROWS];
    logic [TAG_ROW_W-1:0] watch_tag;
    logic [DIR_ROW_W-1:0] watch_dir;
    bit skip_tag[int unsigned];
    bit skip_dir[int unsigned];
    bit inclusive = 1'b1;

    function tag_entry_t tag_entry(int unsigned slice, int unsigned set, int unsigned way);
      logic [TAG_ROW_W-1:0] row;
      row = tag_rows[slice][set%BANKS][set/BANKS];
      return tag_entry_t'(row[way*TAG_CODE_W+:TAG_ENTRY_W]);
    endfunction

    function dir_entry_t dir_entry(int unsigned slice, int unsigned set, int unsigned way);
      logic [DIR_ROW_W-1:0] row;
      row = dir_rows[slice][set%BANKS][set/BANKS];
      return dir_entry_t'(row[way*DIR_CODE_W+:DIR_ENTRY_W]);
    endfunction

    function int unsigned data_row(int unsigned set, int unsigned way, int unsigned beat);
      return ((set / BANKS) * LLC_WAYS + way) * BEATS + beat;
    endfunction

    function line_data_t llc_data(int unsigned slice, int unsigned set, int unsigned way);
      line_data_t data;
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        logic [DATA_ROW_W-1:0] row;
        row = data_rows[slice][set%BANKS][data_row(set, way, beat)];
        for (int unsigned k = 0; k < WORDS; k++)
          data[(beat*WORDS+k)*WORD_W+:WORD_W] = row[k*DATA_CODE_W+:WORD_W];
      end
      return data;
    endfunction

    // way of a line in its home set from the last snapshot, -1 when absent
    function int find_way(line_t line);
      tag_entry_t entry;
      int unsigned slice;
      int unsigned set;
      slice = home_slice(line);
      set = int'(line_set(line));
      for (int unsigned way = 0; way < LLC_WAYS; way++) begin
        entry = tag_entry(slice, set, way);
        if (entry.valid && !entry.relocated && entry.tag == line_llc_tag(line)) return int'(way);
      end
      return -1;
    endfunction

    function int find_dir_way(line_t line);
      dir_entry_t entry;
      int unsigned slice;
      int unsigned set;
      slice = home_slice(line);
      set = int'(line_dir_set(line));
      for (int unsigned way = 0; way < DIR_WAYS; way++) begin
        entry = dir_entry(slice, set, way);
        if (entry.valid && entry.tag == line_dir_tag(line)) return int'(way);
      end
      return -1;
    endfunction

    function core_vec_t holders(line_t line);
      if (!ref_model.lines.exists(line)) return '0;
      return ref_model.lines[line].s_vec | ref_model.lines[line].e_vec | ref_model.lines[line].m_vec;
    endfunction

    function void compare_words(string where, line_t line, line_data_t seen);
      line_data_t expected;
      line_poison_t bad;
      expected = ref_model.lines[line].latest;
      bad = ref_model.lines[line].bad;
      for (int unsigned k = 0; k < LINE_WORDS; k++) begin
        if (bad[k]) continue;
        if (seen[k*WORD_W+:WORD_W] !== expected[k*WORD_W+:WORD_W])
          fail($sformatf("%s copy of %s word %0d: expected 0x%016h, seen 0x%016h", where, hex_line(line), k,
                         expected[k*WORD_W+:WORD_W], seen[k*WORD_W+:WORD_W]));
        else pass();
      end
    endfunction

    // a line wherever it lies in its home slice, relocated or not
    function bit find_anywhere(line_t line, output loc_t loc, output bit moved);
      tag_entry_t entry;
      int unsigned slice;
      slice = home_slice(line);
      moved = 1'b0;
      loc = '{slice: slice, set: 0, way: 0, dirty: 1'b0};
      for (int unsigned set = 0; set < LLC_SETS; set++) begin
        for (int unsigned way = 0; way < LLC_WAYS; way++) begin
          entry = tag_entry(slice, set, way);
          if (!entry.valid || entry.tag != line_llc_tag(line)) continue;
          if (entry.relocated ? entry.home != line_set(line) : set != int'(line_set(line))) continue;
          loc = '{slice: slice, set: set, way: way, dirty: entry.dirty};
          moved = entry.relocated;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // the core models' own caches: one writer or several readers, the latest value, and the reference's view
    function void check_cores();
      core_vec_t s_vec[line_t];
      core_vec_t e_vec[line_t];
      core_vec_t m_vec[line_t];
      line_data_t expected;
      line_poison_t bad;
      core_vec_t owners;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        foreach (agents[c].cache[l]) begin
          if (!s_vec.exists(l)) begin
            s_vec[l] = '0;
            e_vec[l] = '0;
            m_vec[l] = '0;
          end
          case (agents[c].cache[l].state)
            MESI_S: s_vec[l][c] = 1'b1;
            MESI_E: e_vec[l][c] = 1'b1;
            MESI_M: m_vec[l][c] = 1'b1;
            default: fail($sformatf("core %0d keeps %s in state I", c, hex_line(l)));
          endcase
          if (!ref_model.lines.exists(l)) begin
            fail($sformatf("core %0d holds %s, unknown to the reference model", c, hex_line(l)));
            continue;
          end
          expected = ref_model.lines[l].latest;
          bad = ref_model.lines[l].bad | agents[c].cache[l].poison;
          for (int unsigned k = 0; k < LINE_WORDS; k++) begin
            if (bad[k]) continue;
            check(agents[c].cache[l].data[k*WORD_W+:WORD_W] === expected[k*WORD_W+:WORD_W],
                  $sformatf("core %0d copy of %s word %0d: expected 0x%016h, seen 0x%016h", c, hex_line(l), k,
                            expected[k*WORD_W+:WORD_W], agents[c].cache[l].data[k*WORD_W+:WORD_W]));
          end
        end
      end
      foreach (s_vec[l]) begin
        owners = e_vec[l] | m_vec[l];
        check($countones(owners) <= 1 && (owners == '0 || s_vec[l] == '0),
              $sformatf("core caches break single writer on %s: S 0x%04h E 0x%04h M 0x%04h", hex_line(l), s_vec[l],
                        e_vec[l], m_vec[l]));
        if (!ref_model.lines.exists(l)) continue;
        check(s_vec[l] == ref_model.lines[l].s_vec && e_vec[l] == ref_model.lines[l].e_vec &&
              m_vec[l] == ref_model.lines[l].m_vec,
              $sformatf("core caches and reference model differ on %s", hex_line(l)));
      end
      foreach (ref_model.lines[l])
        if (!s_vec.exists(l))
          check((ref_model.lines[l].s_vec | ref_model.lines[l].e_vec | ref_model.lines[l].m_vec) == '0,
                $sformatf("reference model lists holders of %s that no core cache has", hex_line(l)));
    endfunction

    // the three invariants at a quiesce point, and the data when asked
    function void check_invariants(bit with_data);
      loc_t home_loc[line_t];
      loc_t moved_loc[line_t];
      dir_entry_t dir_of[line_t];
      int unsigned dir_slice[line_t];
      int unsigned pointers[int unsigned];
      line_t pointer_line[int unsigned];
      tag_entry_t te;
      dir_entry_t de;
      line_t line;
      core_vec_t held;
      core_vec_t owners;
      int unsigned key;
      loc_t loc;

      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        for (int unsigned d = 0; d < DIR_SETS; d++) begin
          for (int unsigned e = 0; e < DIR_WAYS; e++) begin
            if (skip_dir.exists(loc_key(s, d, e))) continue;
            de = dir_entry(s, d, e);
            if (!de.valid) continue;
            line = {de.tag, dir_set_t'(d)};
            if (home_slice(line) != s)
              fail($sformatf("directory entry of %s in slice %0d, home slice %0d of %0d active", hex_line(line), s,
                             home_slice(line), active_slice_count()));
            if (dir_of.exists(line))
              fail($sformatf("two directory entries for %s, in slices %0d and %0d", hex_line(line), dir_slice[line], s));
            dir_of[line] = de;
            dir_slice[line] = s;
            if (de.ptr_valid) begin
              key = loc_key(s, int'(de.ptr_set), int'(de.ptr_way));
              if (!pointers.exists(key)) pointers[key] = 0;
              pointers[key]++;
              pointer_line[key] = line;
            end
            if (inclusive) check(!de.llc_absent, $sformatf("directory entry of %s is LLC-absent in an inclusive policy",
                                            hex_line(line)));
            held = holders(line);
            check(de.sharers == held, $sformatf("directory of %s lists cores 0x%04h, cores 0x%04h hold it",
                                                hex_line(line), de.sharers, held));
            owners = ref_model.lines.exists(line) ? ref_model.lines[line].e_vec | ref_model.lines[line].m_vec : '0;
            if (owners != '0)
              check(de.state == DIR_EXCLUSIVE, $sformatf("directory of %s shared while core 0x%04h owns it",
                                                         hex_line(line), owners));
            else if (held != '0)
              check(de.state == DIR_SHARED, $sformatf("directory of %s exclusive while cores 0x%04h share it",
                                                      hex_line(line), held));
          end
        end

        for (int unsigned set = 0; set < LLC_SETS; set++) begin
          for (int unsigned way = 0; way < LLC_WAYS; way++) begin
            key = loc_key(s, set, way);
            if (skip_tag.exists(key)) continue;
            te = tag_entry(s, set, way);
            if (!te.valid) continue;
            loc = '{slice: s, set: set, way: way, dirty: te.dirty};
            if (!te.relocated) begin
              line = {te.tag, set_t'(set)};
              if (home_slice(line) != s)
                fail($sformatf("%s held in slice %0d, home slice %0d of %0d active", hex_line(line), s,
                               home_slice(line), active_slice_count()));
              if (home_loc.exists(line))
                fail($sformatf("%s valid twice at home, in slice %0d set %0d and slice %0d set %0d", hex_line(line),
                               home_loc[line].slice, home_loc[line].set, s, set));
              home_loc[line] = loc;
              if (pointers.exists(key))
                fail($sformatf("%s reached from its home set and through a directory pointer", hex_line(line)));
            end else begin
              line = {te.tag, te.home};
              if (home_slice(line) != s)
                fail($sformatf("relocated %s held in slice %0d, home slice %0d of %0d active", hex_line(line), s,
                               home_slice(line), active_slice_count()));
              if (moved_loc.exists(line)) fail($sformatf("%s relocated twice", hex_line(line)));
              if (dir_of.exists(line)) loc.dirty = loc.dirty | dir_of[line].reloc_dirty;
              moved_loc[line] = loc;
              if (!pointers.exists(key) || pointers[key] != 1 || pointer_line[key] != line)
                fail($sformatf("relocated %s at slice %0d set %0d way %0d not reached through exactly one pointer",
                               hex_line(line), s, set, way));
              if (int'(te.home) == set)
                fail($sformatf("%s relocated into its own home set %0d of slice %0d", hex_line(line), set, s));
              check(holders(line) != '0, $sformatf("relocated %s at slice %0d set %0d way %0d has no holder",
                                                   hex_line(line), s, set, way));
            end
            held = holders(line);
            check(te.priv == (held != '0), $sformatf("private bit %0d of %s, held by cores 0x%04h", te.priv,
                                                     hex_line(line), held));
          end
        end
      end

      foreach (moved_loc[l])
        if (home_loc.exists(l)) fail($sformatf("%s present at home and relocated", hex_line(l)));

      foreach (pointers[k]) begin
        te = tag_entry(k >> 16, (k >> 8) & 32'hFF, k & 32'hFF);
        if (!te.valid || !te.relocated || {te.tag, te.home} != pointer_line[k])
          fail($sformatf("directory pointer of %s to slice %0d set %0d way %0d finds no relocated copy of it",
                         hex_line(pointer_line[k]), k >> 16, (k >> 8) & 32'hFF, k & 32'hFF));
        else pass();
      end

      foreach (ref_model.lines[l]) begin
        held = holders(l);
        if (held == '0) continue;
        if (!dir_of.exists(l)) begin
          fail($sformatf("%s held by cores 0x%04h has no directory entry", hex_line(l), held));
          continue;
        end
        pass();
        if (!inclusive) continue;
        if (dir_of[l].ptr_valid) begin
          loc = '{slice: 0, set: LLC_SETS, way: LLC_WAYS, dirty: 1'b0};
          if (moved_loc.exists(l)) loc = moved_loc[l];
          check(!home_loc.exists(l) && loc.set == int'(dir_of[l].ptr_set) && loc.way == int'(dir_of[l].ptr_way),
                $sformatf("%s held by cores 0x%04h has no LLC copy at its pointer (set %0d way %0d)", hex_line(l),
                          held, dir_of[l].ptr_set, dir_of[l].ptr_way));
        end else begin
          check(home_loc.exists(l), $sformatf("%s held by cores 0x%04h has no LLC copy in its home set", hex_line(l),
                                              held));
        end
      end

      check_cores();

      if (!with_data) return;
      foreach (ref_model.lines[l]) begin
        if (ref_model.lines[l].m_vec != '0 || ref_model.lines[l].evicting != '0) continue;
        if (home_loc.exists(l)) loc = home_loc[l];
        else if (moved_loc.exists(l)) loc = moved_loc[l];
        else begin
          compare_words("memory", l, mem_image.read_data(l));
          continue;
        end
        compare_words($sformatf("LLC slice %0d set %0d way %0d", loc.slice, loc.set, loc.way), l,
                      llc_data(loc.slice, loc.set, loc.way));
        if (!loc.dirty) compare_words("memory (LLC copy clean)", l, mem_image.read_data(l));
      end
    endfunction

  endclass

  sol_llc_arrays arrays = new();

endpackage

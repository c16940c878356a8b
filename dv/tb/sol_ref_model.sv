package sol_ref_pkg;
  import sol_pkg::*;
  import sol_tb_pkg::*;

  typedef struct {
    line_data_t   latest;
    line_poison_t bad;
    bit           err_ok;
    core_vec_t    s_vec;
    core_vec_t    e_vec;
    core_vec_t    m_vec;
    core_vec_t    evicting;
    core_vec_t    reading;
  } line_rec_t;

  typedef struct {
    core_vec_t s_vec;
    core_vec_t e_vec;
    core_vec_t m_vec;
    core_vec_t evicting;
  } holder_snap_t;

  typedef struct {
    int unsigned  core;
    line_t        line;
    req_op_e      op;
    grant_e       state;
    line_data_t   data;
    line_poison_t poison;
    bit           err;
    bit           dataless;
  } grant_rec_t;

  typedef enum int unsigned {
    FOUND_NO_HOLDER,
    FOUND_SHARERS,
    FOUND_OTHER_OWNER,
    FOUND_REQUESTER_HOLDS
  } found_e;

  typedef enum int unsigned {
    RACE_EVICT_SNOOP,
    RACE_WRITEBACK_SNOOP,
    RACE_UPGRADE_LOST,
    RACE_STALE_WRITEBACK,
    RACE_SECOND_SNOOP,
    RACE_FILL_BEHIND_WRITE,
    RACE_DIR_ROW
  } race_e;

  localparam int unsigned RACE_KINDS = 7;

  typedef struct {
    int unsigned     core;
    line_t           line;
    longint unsigned cycle;
    bit              allocates;
  } sent_rec_t;

  typedef enum int unsigned {
    VICTIM_SHARED,
    VICTIM_EXCLUSIVE,
    VICTIM_MODIFIED,
    VICTIM_WRITEBACK,
    VICTIM_EVICTING
  } victim_e;

  class sol_coverage;
    int unsigned req_hits[5][4];
    int unsigned race_hits[RACE_KINDS];
    int unsigned dir_row_alloc_pairs;
    int unsigned victim_hits[5];
    int unsigned error_hits[16];
    int unsigned counter_hits[6];
    int unsigned rsp_err_hits;
    int unsigned rsp_poison_hits;

    covergroup cg_req with function sample (req_op_e req_op, found_e req_found);
      cp_op: coverpoint req_op {
        bins read_shared = {REQ_READ_SHARED};
        bins read_unique = {REQ_READ_UNIQUE};
        bins upgrade = {REQ_UPGRADE};
        bins evict = {REQ_EVICT};
        bins writeback = {REQ_WRITEBACK};
      }
      cp_found: coverpoint req_found {
        bins no_holder = {FOUND_NO_HOLDER};
        bins sharers = {FOUND_SHARERS};
        bins other_owner = {FOUND_OTHER_OWNER};
        bins requester_holds = {FOUND_REQUESTER_HOLDS};
      }
      op_x_found: cross cp_op, cp_found;
    endgroup

    covergroup cg_race with function sample (race_e race_kind);
      cp_race: coverpoint race_kind {
        bins evict_snoop = {RACE_EVICT_SNOOP};
        bins writeback_snoop = {RACE_WRITEBACK_SNOOP};
        bins upgrade_lost = {RACE_UPGRADE_LOST};
        bins stale_writeback = {RACE_STALE_WRITEBACK};
        bins second_snoop = {RACE_SECOND_SNOOP};
        bins fill_behind_write = {RACE_FILL_BEHIND_WRITE};
        bins dir_row_back_to_back = {RACE_DIR_ROW};
      }
    endgroup

    covergroup cg_victim with function sample (victim_e victim_state);
      cp_victim: coverpoint victim_state {
        bins shared = {VICTIM_SHARED};
        bins exclusive = {VICTIM_EXCLUSIVE};
        bins modified = {VICTIM_MODIFIED};
        bins writeback = {VICTIM_WRITEBACK};
        bins evicting = {VICTIM_EVICTING};
      }
    endgroup

    covergroup cg_counter with function sample (int unsigned counter_index);
      cp_counter: coverpoint counter_index {
        bins hits = {0};
        bins misses = {1};
        bins relocations = {2};
        bins inclusion_victims = {3};
        bins directory_victims = {4};
        bins corrected_errors = {5};
      }
    endgroup

    covergroup cg_error with function sample (int unsigned error_kind);
      cp_kind: coverpoint error_kind {
        bins data_ce = {ERR_DATA_CE};
        bins data_ue = {ERR_DATA_UE};
        bins tag_ce = {ERR_TAG_CE};
        bins tag_ue = {ERR_TAG_UE};
        bins dir_ce = {ERR_DIR_CE};
        bins dir_ue = {ERR_DIR_UE};
        bins axi_read = {ERR_AXI_READ};
        bins axi_write = {ERR_AXI_WRITE};
        bins snoop_timeout = {ERR_SNOOP_TIMEOUT};
        bins response_err = {14};
        bins response_poison = {15};
      }
    endgroup

    function new();
      cg_req = new();
      cg_race = new();
      cg_victim = new();
      cg_counter = new();
      cg_error = new();
    endfunction

    function void req(req_op_e op, found_e found);
      cg_req.sample(op, found);
      req_hits[int'(op)][int'(found)]++;
    endfunction

    function void race(race_e kind);
      cg_race.sample(kind);
      race_hits[int'(kind)]++;
    endfunction

    function void victim(victim_e state);
      cg_victim.sample(state);
      victim_hits[int'(state)]++;
    endfunction

    function void counter(int unsigned index);
      cg_counter.sample(index);
      counter_hits[index]++;
    endfunction

    function void error(int unsigned kind);
      cg_error.sample(kind);
      error_hits[kind]++;
    endfunction

    function void report();
      string text;
      string empty;
      string ops[5] = '{"ReadShared", "ReadUnique", "Upgrade", "Evict", "WriteBack"};
      string found_names[4] = '{"no_holder", "sharers", "other_owner", "requester_holds"};
      string race_names[RACE_KINDS] = '{"evict_snoop", "writeback_snoop", "upgrade_lost", "stale_writeback",
                                        "second_snoop", "fill_behind_write", "dir_row_back_to_back"};
      string victim_names[5] = '{"shared", "exclusive", "modified", "writeback", "evicting"};
      string counter_names[6] = '{"hits", "misses", "relocations", "inclusion_victims", "directory_victims",
                                  "corrected"};
      for (int op = 0; op < 5; op++) begin
        $display("COVER request %-10s no_holder %0d sharers %0d other_owner %0d requester_holds %0d",
                 ops[op], req_hits[op][0], req_hits[op][1], req_hits[op][2], req_hits[op][3]);
      end
      text = "";
      foreach (race_names[k]) text = {text, $sformatf(" %s %0d", race_names[k], race_hits[k])};
      $display("COVER race%s", text);
      $display("COVER race dir_row_back_to_back both allocating %0d", dir_row_alloc_pairs);
      $display("COVER victim_snoop shared %0d exclusive %0d modified %0d writeback %0d evicting %0d",
               victim_hits[0], victim_hits[1], victim_hits[2], victim_hits[3], victim_hits[4]);
      $display("COVER counter hits %0d misses %0d relocations %0d inclusion_victims %0d directory_victims %0d corrected %0d",
               counter_hits[0], counter_hits[1], counter_hits[2], counter_hits[3], counter_hits[4],
               counter_hits[5]);
      text = "";
      for (int k = 1; k < 10; k++) text = {text, $sformatf(" %0d", error_hits[k])};
      $display("COVER error_log kinds 1..9%s response_err %0d response_poison %0d", text, rsp_err_hits,
               rsp_poison_hits);

      // bins that this run never hit
      empty = "";
      for (int op = 0; op < 5; op++)
        for (int f = 0; f < 4; f++)
          if (req_hits[op][f] == 0) empty = {empty, $sformatf(" cg_req.%s.%s", ops[op], found_names[f])};
      foreach (race_names[k]) if (race_hits[k] == 0) empty = {empty, " cg_race.", race_names[k]};
      foreach (victim_names[k]) if (victim_hits[k] == 0) empty = {empty, " cg_victim.", victim_names[k]};
      foreach (counter_names[k]) if (counter_hits[k] == 0) empty = {empty, " cg_counter.", counter_names[k]};
      for (int k = 1; k < 10; k++) begin
        err_kind_e kind;
        kind = err_kind_e'(k);
        if (error_hits[k] == 0) empty = {empty, " cg_error.", kind.name()};
      end
      if (rsp_err_hits == 0) empty = {empty, " cg_error.response_err"};
      if (rsp_poison_hits == 0) empty = {empty, " cg_error.response_poison"};
      $display("COVER empty bins:%s", empty == "" ? " none" : empty);
    endfunction
  endclass

  // counter and error log model

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned COUNT_HITS = 0;
  localparam int unsigned COUNT_MISSES = 1;
  localparam int unsigned COUNT_RELOCATIONS = 2;
  localparam int unsigned COUNT_INCL_VICTIMS = 3;
  localparam int unsigned COUNT_DIR_VICTIMS = 4;
  localparam int unsigned COUNT_CORRECTED = 5;

  typedef enum int unsigned {
    LLC_OUT,
    LLC_IN,
    LLC_MAYBE
  } llc_e;

  // an injected array fault waiting for the operation that finds it
  typedef struct {
    err_kind_e   kind;
    line_t       line;
    int unsigned slice;
    int unsigned set;
    int unsigned way;
  } fault_t;

  typedef struct {
    err_kind_e   kind;
    int unsigned slice;
    int unsigned source;
    int unsigned set;
    int unsigned way;
  } count_rec_t;

  typedef class sol_ref_model;

  // The model decides the outcome of a lookup only where the specification fixes it. A line
  // that cores hold is in the LLC in the relocating and classic policies, a line never read
  // since reset is not, and a victim is an invalid way first, else by the policy's rules of
  // held and unheld ways. Which valid way the replacement policy takes is not fixed, so a
  // set whose victim is one of several lines loses its exact contents, and every count that
  // depends on them is marked undecided instead of guessed.
  class sol_count_model;
    sol_ref_model owner;
    bit enabled;
    bit policy_known;
    int unsigned incl;
    logic [LLC_WAYS-1:0] masks[NUM_PARTS];
    logic [LLC_WAYS-1:0] retired;

    llc_e where[line_t];
    bit entry_lost[line_t];
    line_t members[int unsigned][$];
    int set_part[int unsigned];
    bit inexact[int unsigned];
    int unsigned away[int unsigned];
    int unsigned incl_pending[int unsigned];

    longint unsigned expected[NUM_SLICES][COUNTERS];
    bit undecided[NUM_SLICES][COUNTERS];
    string reason[NUM_SLICES][COUNTERS];

    fault_t faults[$];
    count_rec_t records[$];

    function new(sol_ref_model parent);
      owner = parent;
      for (int unsigned p = 0; p < NUM_PARTS; p++) masks[p] = '1;
      retired = '0;
      incl = 0;
    endfunction

    function void reset();
      where.delete();
      entry_lost.delete();
      members.delete();
      set_part.delete();
      inexact.delete();
      away.delete();
      incl_pending.delete();
      faults.delete();
      records.delete();
      clear();
      for (int unsigned p = 0; p < NUM_PARTS; p++) masks[p] = '1;
      retired = '0;
      incl = 0;
    endfunction

    // reset policy and masks; the tests call configure after each commit of their own
    function void enable();
      enabled = 1'b1;
      policy_known = 1'b1;
    endfunction

    function void configure(int unsigned policy, logic [LLC_WAYS-1:0] part_masks[NUM_PARTS],
                            logic [LLC_WAYS-1:0] retired_ways);
      incl = policy;
      masks = part_masks;
      retired = retired_ways;
      policy_known = 1'b1;
    endfunction

    function void clear();
      for (int unsigned s = 0; s < NUM_SLICES; s++)
        for (int unsigned c = 0; c < COUNTERS; c++) begin
          expected[s][c] = 0;
          undecided[s][c] = 1'b0;
          reason[s][c] = "";
        end
    endfunction

    function void log_clear();
      records.delete();
    endfunction

    function void undecide(int unsigned slice, int unsigned index, string why);
      if (!undecided[slice][index]) reason[slice][index] = why;
      undecided[slice][index] = 1'b1;
    endfunction

    function void count(int unsigned slice, int unsigned index);
      expected[slice][index]++;
    endfunction

    function int unsigned key(line_t line);
      return home_slice(line) * LLC_SETS + int'(line_set(line));
    endfunction

    function int unsigned capacity(int unsigned part);
      return $countones(masks[part] & ~retired);
    endfunction

    // unheld members may have left, and lines of other sets may have come in
    function void lose_set(int unsigned k);
      inexact[k] = 1'b1;
      if (!members.exists(k)) return;
      for (int i = 0; i < members[k].size(); i++)
        if (owner.holders(members[k][i]) == '0 && where[members[k][i]] == LLC_IN) where[members[k][i]] = LLC_MAYBE;
    endfunction

    // A move into another set of the slice takes an invalid way or a way without holders, never
    // a held or relocated one. A set whose ways of its partition are all held keeps them.
    function void lose_slice(int unsigned slice, int unsigned except);
      for (int unsigned set = 0; set < LLC_SETS; set++) begin
        int unsigned k;
        k = slice * LLC_SETS + set;
        if (k == except) continue;
        if (!inexact.exists(k) && set_part.exists(k) && set_part[k] >= 0 && held_full(k)) continue;
        lose_set(k);
      end
    endfunction

    function bit held_full(int unsigned k);
      if (!members.exists(k) || members[k].size() - away_of(k) < capacity(set_part[k])) return 1'b0;
      for (int i = 0; i < members[k].size(); i++) if (owner.holders(members[k][i]) == '0) return 1'b0;
      return 1'b1;
    endfunction

    function int unsigned away_of(int unsigned k);
      return away.exists(k) ? away[k] : 0;
    endfunction

    function void add_member(line_t line, int unsigned part);
      int unsigned k;
      k = key(line);
      members[k].push_back(line);
      if (!set_part.exists(k)) set_part[k] = int'(part);
      else if (set_part[k] != int'(part)) set_part[k] = -1;
      where[line] = LLC_IN;
    endfunction

    function void drop_member(line_t line);
      int unsigned k;
      k = key(line);
      where[line] = LLC_OUT;
      if (!members.exists(k)) return;
      for (int i = 0; i < members[k].size(); i++)
        if (members[k][i] == line) begin
          members[k].delete(i);
          break;
        end
    endfunction

    // array faults

    function void inject(err_kind_e kind, line_t line, int unsigned way);
      fault_t fault;
      fault.kind = kind;
      fault.line = line;
      fault.slice = home_slice(line);
      fault.set = kind inside {ERR_DIR_CE, ERR_DIR_UE} ? int'(line_dir_set(line)) : int'(line_set(line));
      fault.way = way;
      faults.push_back(fault);
    endfunction

    function void record(fault_t fault);
      count_rec_t rec;
      rec.kind = fault.kind;
      rec.slice = fault.slice;
      rec.source = fault.kind inside {ERR_DATA_CE, ERR_DATA_UE} ? 1 : 0;
      rec.set = fault.set;
      rec.way = fault.way;
      records.push_back(rec);
      if (fault.kind inside {ERR_DATA_CE, ERR_TAG_CE, ERR_DIR_CE}) count(fault.slice, COUNT_CORRECTED);
      if (fault.kind == ERR_DIR_UE) entry_lost[fault.line] = 1'b1;
    endfunction

    // Every operation reads the tag row of its set and the directory row of its directory set.
    // The tag pipeline gives at most one record per cycle, so one operation that finds several
    // faults reports the first of tag UE, directory UE, tag CE and directory CE, lowest way first.
    function int unsigned fault_rank(fault_t fault);
      case (fault.kind)
        ERR_TAG_UE: return 0 * LLC_WAYS + fault.way;
        ERR_DIR_UE: return 1 * LLC_WAYS + fault.way;
        ERR_TAG_CE: return 2 * LLC_WAYS + fault.way;
        default: return 3 * LLC_WAYS + fault.way;
      endcase
    endfunction

    function void row_faults(line_t line);
      fault_t left[$];
      fault_t found[$];
      int first;
      foreach (faults[i]) begin
        if (faults[i].slice == home_slice(line) &&
            ((faults[i].kind inside {ERR_TAG_CE, ERR_TAG_UE} && faults[i].set == int'(line_set(line))) ||
             (faults[i].kind inside {ERR_DIR_CE, ERR_DIR_UE} && faults[i].set == int'(line_dir_set(line)))))
          found.push_back(faults[i]);
        else left.push_back(faults[i]);
      end
      faults = left;
      if (found.size() == 0) return;
      first = 0;
      foreach (found[i]) if (fault_rank(found[i]) < fault_rank(found[first])) first = i;
      record(found[first]);
      foreach (found[i]) if (found[i].kind == ERR_DIR_UE) entry_lost[found[i].line] = 1'b1;
    endfunction

    function void data_faults(line_t line);
      fault_t left[$];
      foreach (faults[i]) begin
        if (faults[i].line == line && faults[i].kind inside {ERR_DATA_CE, ERR_DATA_UE}) record(faults[i]);
        else left.push_back(faults[i]);
      end
      faults = left;
    endfunction

    // directed traffic: one request at a time, decided from the state at its transfer
    function void request(int unsigned core, line_t line, req_op_e op, int unsigned part);
      int unsigned slice;
      int unsigned k;
      core_vec_t others;
      if (!enabled) return;
      slice = home_slice(line);
      k = key(line);
      row_faults(line);
      if (!policy_known || incl > 1) begin
        for (int unsigned c = 0; c < COUNTERS; c++) undecide(slice, c, "policy not modelled");
        return;
      end
      others = owner.holders(line);
      others[core] = 1'b0;
      if (op == REQ_EVICT || op == REQ_WRITEBACK) begin
        undecide(slice, COUNT_HITS, "Evict or WriteBack, counting not specified");
        undecide(slice, COUNT_MISSES, "Evict or WriteBack, counting not specified");
        // a relocated line goes home or to memory when its last holder leaves
        if (others == '0 && away_of(k) > 0) begin
          lose_set(k);
          lose_slice(slice, k);
        end
        return;
      end
      if (op == REQ_UPGRADE) begin
        undecide(slice, COUNT_HITS, "Upgrade, counting not specified");
        undecide(slice, COUNT_MISSES, "Upgrade, counting not specified");
        return;
      end
      if (others == '0 && where.exists(line) && where[line] == LLC_MAYBE) begin
        undecide(slice, COUNT_HITS, "read of a line that replacement may have taken");
        undecide(slice, COUNT_MISSES, "read of a line that replacement may have taken");
        undecide(slice, COUNT_RELOCATIONS, "read of a line that replacement may have taken");
        undecide(slice, COUNT_INCL_VICTIMS, "read of a line that replacement may have taken");
        undecide(slice, COUNT_DIR_VICTIMS, "read of a line that replacement may have taken");
        where[line] = LLC_IN;
        lose_set(k);
        return;
      end
      if (others != '0 || (where.exists(line) && where[line] == LLC_IN)) begin
        count(slice, COUNT_HITS);
        data_faults(line);
        if (others == '0) new_entry(line, 1'b0);
        return;
      end
      count(slice, COUNT_MISSES);
      allocate(line, part);
    endfunction

    // a line without holders takes a directory entry, and a full directory set gives a victim
    function void new_entry(line_t line, bit reused);
      int unsigned slice;
      slice = home_slice(line);
      if (reused || owner.dir_entries(slice, int'(line_dir_set(line))) < DIR_WAYS) return;
      count(slice, COUNT_DIR_VICTIMS);
      // a relocated line that loses its holders this way goes home
      for (int unsigned set = int'(line_dir_set(line)); set < LLC_SETS; set += DIR_SETS)
        if (away_of(slice * LLC_SETS + set) > 0) lose_slice(slice, LLC_SETS * NUM_SLICES);
    endfunction

    function void allocate(line_t line, int unsigned part);
      int unsigned slice;
      int unsigned k;
      int unsigned entries;
      int unsigned held_here;
      line_t unheld[$];
      bit lost;
      slice = home_slice(line);
      k = key(line);
      if (inexact.exists(k) || (set_part.exists(k) && set_part[k] != int'(part))) begin
        undecide(slice, COUNT_RELOCATIONS, "miss into a set of unknown contents");
        undecide(slice, COUNT_INCL_VICTIMS, "miss into a set of unknown contents");
        undecide(slice, COUNT_DIR_VICTIMS, "miss into a set of unknown contents");
        lose_set(k);
        add_member(line, part);
        return;
      end
      held_here = 0;
      lost = 1'b0;
      if (members.exists(k))
        for (int i = 0; i < members[k].size(); i++) begin
          if (owner.holders(members[k][i]) == '0) unheld.push_back(members[k][i]);
          else held_here++;
          if (entry_lost.exists(members[k][i])) lost = 1'b1;
        end

      // an invalid way of the partition's mask is taken first
      if (!members.exists(k) || members[k].size() - away_of(k) < capacity(part)) begin
        new_entry(line, 1'b0);
        add_member(line, part);
        return;
      end

      // full set, a victim without holders: the same in both policies
      if (held_here == 0 || (incl == 0 && unheld.size() > 0)) begin
        new_entry(line, 1'b0);
        if (unheld.size() == 1 && owner.dir_entries(slice, int'(line_dir_set(line))) < DIR_WAYS) drop_member(unheld[0]);
        else lose_set(k);
        add_member(line, part);
        return;
      end

      // classic with held and unheld lines: replacement decides whether a held line goes
      if (incl == 1 && unheld.size() > 0) begin
        undecide(slice, COUNT_INCL_VICTIMS, "classic victim among held and unheld lines");
        undecide(slice, COUNT_DIR_VICTIMS, "classic victim among held and unheld lines");
        lose_set(k);
        add_member(line, part);
        return;
      end

      // every way held: classic back-invalidates and hands the entry over
      if (incl == 1) begin
        count(slice, COUNT_INCL_VICTIMS);
        incl_pending[k] = (incl_pending.exists(k) ? incl_pending[k] : 0) + 1;
        add_member(line, part);
        return;
      end

      // relocating with every way held
      entries = owner.dir_entries(slice, int'(line_dir_set(line)));
      if (lost) begin
        // a held victim whose entry was lost is back-invalidated as in the classic policy
        if (unheld.size() == 0 && members[k].size() == held_here) begin
          bit all_lost;
          all_lost = 1'b1;
          for (int i = 0; i < members[k].size(); i++) if (!entry_lost.exists(members[k][i])) all_lost = 1'b0;
          if (all_lost) begin
            count(slice, COUNT_INCL_VICTIMS);
            incl_pending[k] = (incl_pending.exists(k) ? incl_pending[k] : 0) + 1;
            new_entry(line, 1'b0);
            add_member(line, part);
            return;
          end
        end
        undecide(slice, COUNT_RELOCATIONS, "held lines with and without lost entries");
        undecide(slice, COUNT_INCL_VICTIMS, "held lines with and without lost entries");
        lose_set(k);
        add_member(line, part);
        return;
      end
      if (entries >= DIR_WAYS) begin
        // the directory victim goes first, and the replayed miss may then find a way without holders
        count(slice, COUNT_DIR_VICTIMS);
        undecide(slice, COUNT_RELOCATIONS, "held set and full directory set");
        lose_set(k);
        lose_slice(slice, k);
        add_member(line, part);
        return;
      end
      count(slice, COUNT_RELOCATIONS);
      away[k] = away_of(k) + 1;
      add_member(line, part);
      lose_slice(slice, k);
    endfunction

    // the invalidating snoop of a predicted inclusion victim names the line that left
    function void victim_seen(line_t line);
      int unsigned k;
      if (!enabled) return;
      k = key(line);
      if (!incl_pending.exists(k) || incl_pending[k] == 0 || !where.exists(line) || where[line] == LLC_OUT) return;
      incl_pending[k]--;
      entry_lost.delete(line);
      drop_member(line);
    endfunction
  endclass

  // a maintenance invalidate leaves the line at memory's value, one of the values it held
  // since its last clean, until a grant or a quiesce point shows which one
  typedef enum int unsigned {
    INV_NONE,
    INV_OPEN,
    INV_DONE
  } inv_state_e;

  class sol_ref_model;
    line_rec_t lines[line_t];
    line_data_t history[line_t][$];
    int unsigned clean_from[line_t];
    inv_state_e inv_state[line_t];
    holder_snap_t pre[line_t];
    line_t changed[$];
    grant_rec_t grants[$];
    sent_rec_t recent[$];
    longint unsigned grants_checked;
    sol_coverage cov;

    // invalidating snoops that no request of another core explains, one per line until it is granted again
    bit victim_open[line_t];
    longint unsigned victim_episodes[NUM_SLICES];
    string victim_log[$];

    // expected counters and error records of directed traffic
    sol_count_model counts;

    function new();
      cov = new();
      counts = new(this);
    endfunction

    function void reset();
      lines.delete();
      history.delete();
      clean_from.delete();
      inv_state.delete();
      pre.delete();
      changed.delete();
      grants.delete();
      recent.delete();
      victim_open.delete();
      victim_log.delete();
      foreach (victim_episodes[s]) victim_episodes[s] = 0;
      counts.reset();
    endfunction

    function core_vec_t holders(line_t line);
      if (!lines.exists(line)) return '0;
      return lines[line].s_vec | lines[line].e_vec | lines[line].m_vec;
    endfunction

    // one directory entry per line that a core holds or is still evicting
    function int unsigned dir_entries(int unsigned slice, int unsigned dir_set);
      int unsigned total;
      total = 0;
      foreach (lines[l])
        if (home_slice(l) == slice && int'(line_dir_set(l)) == dir_set &&
            (lines[l].s_vec | lines[l].e_vec | lines[l].m_vec | lines[l].evicting) != '0)
          total++;
      return total;
    endfunction

    // the walks of a full quiesce invalidate without a request, and no counter counts them
    function void victim_snoop(int unsigned core, line_t line, snp_op_e op);
      if (op == SNP_INVALIDATE) counts.victim_seen(line);
      if (op != SNP_INVALIDATE || victim_open.exists(line) || full_quiesce.open) return;
      victim_open[line] = 1'b1;
      victim_episodes[home_slice(line)]++;
      if (victim_log.size() < 32)
        victim_log.push_back($sformatf("cycle %0d core %0d %s", cycle, core, hex_line(line)));
    endfunction

    function void ensure(line_t line);
      line_rec_t rec;
      if (lines.exists(line)) return;
      rec.latest = mem_image.read_data(line);
      rec.bad = mem_image.read_poison(line);
      rec.err_ok = 1'b0;
      rec.s_vec = '0;
      rec.e_vec = '0;
      rec.m_vec = '0;
      rec.evicting = '0;
      rec.reading = '0;
      lines[line] = rec;
      history[line].push_back(rec.latest);
      inv_state[line] = INV_NONE;
    endfunction

    // keep the holders as they were at the start of the cycle
    function void touch(line_t line);
      holder_snap_t snap;
      ensure(line);
      if (pre.exists(line)) return;
      snap.s_vec = lines[line].s_vec;
      snap.e_vec = lines[line].e_vec;
      snap.m_vec = lines[line].m_vec;
      snap.evicting = lines[line].evicting;
      pre[line] = snap;
      changed.push_back(line);
    endfunction

    function void set_state(int unsigned core, line_t line, mesi_e state);
      touch(line);
      lines[line].s_vec[core] = state == MESI_S;
      lines[line].e_vec[core] = state == MESI_E;
      lines[line].m_vec[core] = state == MESI_M;
    endfunction

    function void set_evicting(int unsigned core, line_t line, bit value);
      touch(line);
      lines[line].evicting[core] = value;
    endfunction

    function void set_reading(int unsigned core, line_t line, bit value);
      ensure(line);
      lines[line].reading[core] = value;
    endfunction

    function bit other_reading(int unsigned core, line_t line);
      core_vec_t others;
      ensure(line);
      others = lines[line].reading;
      others[core] = 1'b0;
      return others != '0;
    endfunction

    // requests of two cores on sets that share a directory row, transferred at most one cycle apart
    function void req_sent(int unsigned core, line_t line, req_op_e op, int unsigned part = 0);
      sent_rec_t rec;
      ensure(line);
      counts.request(core, line, op, part);
      while (recent.size() > 0 && recent[0].cycle + 1 < cycle) void'(recent.pop_front());
      rec.core = core;
      rec.line = line;
      rec.cycle = cycle;
      rec.allocates = (op == REQ_READ_SHARED || op == REQ_READ_UNIQUE) &&
                      (lines[line].s_vec | lines[line].e_vec | lines[line].m_vec | lines[line].evicting) == '0;
      foreach (recent[i]) begin
        if (recent[i].core == core || home_slice(recent[i].line) != home_slice(line)) continue;
        if (line_dir_set(recent[i].line) != line_dir_set(line) || line_set(recent[i].line) == line_set(line)) continue;
        cov.race(RACE_DIR_ROW);
        if (rec.allocates && recent[i].allocates) cov.dir_row_alloc_pairs++;
      end
      recent.push_back(rec);
    endfunction

    function found_e found(int unsigned core, line_t line);
      core_vec_t self;
      core_vec_t owners;
      core_vec_t sharers;
      ensure(line);
      self = '0;
      self[core] = 1'b1;
      owners = (lines[line].e_vec | lines[line].m_vec) & ~self;
      sharers = lines[line].s_vec & ~self;
      if (owners != '0) return FOUND_OTHER_OWNER;
      if (sharers != '0) return FOUND_SHARERS;
      return FOUND_NO_HOLDER;
    endfunction

    function void store(int unsigned core, line_t line, int unsigned word, logic [WORD_W-1:0] value);
      ensure(line);
      if (!lines[line].e_vec[core] && !lines[line].m_vec[core])
        fail($sformatf("core %0d stores to %s without ownership", core, hex_line(line)));
      lines[line].latest[word*WORD_W+:WORD_W] = value;
      lines[line].bad[word] = 1'b0;
      history[line].push_back(lines[line].latest);
      // a store after the invalidate completed comes from a core granted after its point
      if (inv_state[line] == INV_DONE) settle(line, lines[line].latest, "store");
    endfunction

    // maintenance by address, issued when MAINT_CMD is written and done when DONE is seen
    function void maint_issue(line_t line, maint_op_e op);
      ensure(line);
      clean_from[line] = history[line].size() - 1;
      if (op == MAINT_INVALIDATE) inv_state[line] = INV_OPEN;
    endfunction

    function bit in_history(line_t line, line_data_t value, int unsigned from);
      for (int unsigned k = from; k < history[line].size(); k++) if (history[line][k] == value) return 1'b1;
      return 1'b0;
    endfunction

    // memory must hold the value at the command's point or a later one
    function void maint_done(line_t line, maint_op_e op, line_data_t memory);
      int unsigned from;
      ensure(line);
      from = clean_from.exists(line) ? clean_from[line] : 0;
      if (op == MAINT_INVALIDATE) begin
        inv_state[line] = INV_DONE;
        // a core that holds the line now was granted it after the command's point
        if ((lines[line].s_vec | lines[line].e_vec | lines[line].m_vec) != '0)
          settle(line, lines[line].latest, "holder");
        return;
      end
      if (!in_history(line, memory, from))
        fail($sformatf("clean of %s: memory holds a value the line did not have since the command", hex_line(line)));
      else pass();
      history[line] = history[line][from:$];
    endfunction

    // the first grant or quiesce point after an invalidate fixes the line's value
    function void settle(line_t line, line_data_t value, string what);
      if (inv_state[line] == INV_NONE) return;
      if (value != lines[line].latest) begin
        if (!in_history(line, value, 0))
          fail($sformatf("%s of %s after an invalidate: value held at no time since the last clean", what,
                         hex_line(line)));
        else pass();
        lines[line].latest = value;
        history[line].push_back(value);
      end
      if (inv_state[line] == INV_DONE) begin
        inv_state[line] = INV_NONE;
        history[line].delete();
        history[line].push_back(value);
      end
    endfunction

    function bit unsettled(line_t line);
      return inv_state.exists(line) && inv_state[line] == INV_DONE &&
          (lines[line].s_vec | lines[line].e_vec | lines[line].m_vec | lines[line].evicting) == '0;
    endfunction

    function line_data_t latest(line_t line);
      ensure(line);
      return lines[line].latest;
    endfunction

    function void check_load(int unsigned core, line_t line, line_data_t data, line_poison_t poison);
      ensure(line);
      for (int unsigned k = 0; k < LINE_WORDS; k++) begin
        if (poison[k]) continue;
        if (data[k*WORD_W+:WORD_W] !== lines[line].latest[k*WORD_W+:WORD_W])
          fail($sformatf("core %0d load of %s word %0d: expected 0x%016h, seen 0x%016h", core,
                         hex_line(line), k, lines[line].latest[k*WORD_W+:WORD_W],
                         data[k*WORD_W+:WORD_W]));
        else pass();
      end
    endfunction

    // data is compared at once, before the requester's own store, the granted state at the end of the cycle
    function void grant(int unsigned core, line_t line, req_op_e op, grant_e state, line_data_t data,
                        line_poison_t poison, bit err, bit dataless);
      grant_rec_t rec;
      rec.core = core;
      rec.line = line;
      rec.op = op;
      rec.state = state;
      rec.data = data;
      rec.poison = poison;
      rec.err = err;
      rec.dataless = dataless;
      ensure(line);
      if (!err && !dataless && poison == '0) settle(line, data, "grant");
      victim_open.delete(line);
      check_data(rec);
      if (!err) grants.push_back(rec);
    endfunction

    // allow errors and poison on a line, for injected faults
    function void mark_bad(line_t line, line_poison_t words, bit err_ok);
      ensure(line);
      lines[line].bad |= words;
      if (err_ok) lines[line].err_ok = 1'b1;
    endfunction

    // a write answered with an error leaves memory as it was
    function void write_lost(line_t line);
      ensure(line);
      lines[line].latest = mem_image.read_data(line);
      lines[line].bad |= mem_image.read_poison(line);
      history[line].push_back(lines[line].latest);
    endfunction

    function void check_data(grant_rec_t g);
      string what;
      line_rec_t rec;
      grants_checked++;
      rec = lines[g.line];
      what = $sformatf("core %0d %s of %s", g.core, g.op.name(), hex_line(g.line));
      if (g.err) begin
        cov.rsp_err_hits++;
        cov.error(14);
        if (!rec.err_ok) fail($sformatf("%s: err response with no injected fault", what));
        else pass();
        if (g.poison != '1) fail($sformatf("%s: err response with poison 0x%02h", what, g.poison));
        else pass();
        return;
      end
      if (g.poison != '0) begin
        cov.rsp_poison_hits++;
        cov.error(15);
      end
      if (!g.dataless) begin
        for (int unsigned k = 0; k < LINE_WORDS; k++) begin
          if (g.poison[k]) begin
            if (!rec.bad[k]) fail($sformatf("%s: word %0d poisoned with no injected fault", what, k));
            else pass();
          end else if (g.data[k*WORD_W+:WORD_W] !== rec.latest[k*WORD_W+:WORD_W]) begin
            fail($sformatf("%s: word %0d expected 0x%016h, seen 0x%016h", what, k,
                           rec.latest[k*WORD_W+:WORD_W], g.data[k*WORD_W+:WORD_W]));
          end else pass();
        end
      end
    endfunction

    function void check_grant(grant_rec_t g);
      holder_snap_t snap;
      core_vec_t self;
      core_vec_t holders_before;
      core_vec_t evicting_now;
      core_vec_t evicting_before;
      string what;
      line_rec_t rec;
      rec = lines[g.line];
      what = $sformatf("core %0d %s of %s", g.core, g.op.name(), hex_line(g.line));
      self = '0;
      self[g.core] = 1'b1;
      if (pre.exists(g.line)) snap = pre[g.line];
      else begin
        snap.s_vec = rec.s_vec;
        snap.e_vec = rec.e_vec;
        snap.m_vec = rec.m_vec;
        snap.evicting = rec.evicting;
      end
      holders_before = (snap.s_vec | snap.e_vec | snap.m_vec) & ~self;
      evicting_now = rec.evicting & ~self;
      evicting_before = snap.evicting & ~self;
      if (g.op == REQ_READ_SHARED) begin
        if ((holders_before & ~evicting_now) != '0) begin
          if (g.state != GRANT_S)
            fail($sformatf("%s: granted E while cores 0x%04h hold the line", what, holders_before));
          else pass();
        end else if ((evicting_now | evicting_before) == '0) begin
          if (g.state != GRANT_E) fail($sformatf("%s: granted S with no other holder", what));
          else pass();
        end
      end else begin
        if (g.state != GRANT_E) fail($sformatf("%s: granted S", what));
        else pass();
      end
    endfunction

    function void end_of_cycle();
      core_vec_t owners;
      core_vec_t sharers;
      foreach (grants[i]) check_grant(grants[i]);
      foreach (changed[i]) begin
        owners = lines[changed[i]].e_vec | lines[changed[i]].m_vec;
        sharers = lines[changed[i]].s_vec;
        if ($countones(owners) > 1 || (owners != '0 && (sharers & ~owners) != '0))
          fail($sformatf("single writer broken on %s: owners 0x%04h sharers 0x%04h",
                         hex_line(changed[i]), owners, sharers));
      end
      grants.delete();
      changed.delete();
      pre.delete();
    endfunction
  endclass

  sol_ref_model ref_model = new();

endpackage

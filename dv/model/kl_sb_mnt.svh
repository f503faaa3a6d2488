// Scoreboard part for maintenance and scrub, included inside kl_scoreboard

  // Operation in REG_MNT_CTRL terms
  localparam int MNT_CLEAN = 1;
  localparam int MNT_INV = 2;
  localparam int MNT_CLEAN_INV = 3;
  localparam int MNT_SCOPE_SETWAY = 0;
  localparam int MNT_SCOPE_ALL = 1;
  localparam int MNT_SCOPE_RANGE = 2;

  // Result kind of a maintenance lookup that acts on the line it found
  // (RES_MNT of the slice definitions, which main does not carry yet)
  localparam int MNT_RESULT = 7;

  // Running operation, as the test started it
  bit mnt_active;
  int mnt_op;
  int mnt_scope;
  int mnt_slice;
  int mnt_set;
  int mnt_way;
  longint mnt_first;
  longint mnt_last;
  longint mnt_start_cyc;

  // Lines the running operation must reach, keyed by slice and line
  bit mnt_pending[longint];

  // Write responses per slice and line, with their cycles, and the writes
  // owed when each slice's last line operation retired
  longint mnt_ack_cyc[longint][$];
  int mnt_need[longint];
  longint mnt_last_retire;

  // Statistics of the running operation
  longint mnt_lines_cleaned;
  longint mnt_lines_invalidated;
  longint mnt_lookups;
  int mnt_in_flight;
  int mnt_peak;
  longint mnt_ops_done;

  // Probe decisions as the slice monitor reports them
  localparam int PROBE_NOTHING = 0;
  localparam int PROBE_INVALIDATED = 1;
  localparam int PROBE_RETRY = 2;
  longint scrub_lookups;
  longint scrub_waits;

  // Owned ways of every probe between its admission and its decision, per slice
  int probe_busy[int][$];
  int probe_set[int][$];
  longint probe_line[int][$];
  int probe_op[int][$];
  bit probe_line_active[int][$];
  bit probe_line_waits[int][$];
  longint probes_seen;
  longint probes_acted;

  // Scrub steps: admission cycles and sets per slice, visits per way. A
  // step is a probe where the engine probes, and a tracker lookup where it
  // does not, so the two are kept apart.
  longint scrub_adm_cyc[int][$];
  int scrub_adm_set[int][$];
  longint scrub_trk_cyc[int][$];
  int scrub_trk_set[int][$];
  int scrub_visits[longint];
  longint scrub_first[longint];
  int scrub_trk_visits[longint];
  longint scrub_trk_first[longint];

  function longint way_key(int slice, int set, int way);
    return (longint'(slice) << 32) | (longint'(set) << 8) | way;
  endfunction

  function void scrub_step(int slice, longint cyc, int set);
    scrub_adm_cyc[slice].push_back(cyc);
    scrub_adm_set[slice].push_back(set);
  endfunction

  function void scrub_visit(int slice, int set, int way, longint cyc);
    longint k;
    k = way_key(slice, set, way);
    if (!scrub_visits.exists(k)) begin
      scrub_visits[k] = 0;
      scrub_first[k] = cyc;
    end
    scrub_visits[k]++;
  endfunction

  function void scrub_trk_visit(int slice, int set, int way, longint cyc);
    longint k;
    k = way_key(slice, set, way);
    if (!scrub_trk_visits.exists(k)) begin
      scrub_trk_visits[k] = 0;
      scrub_trk_first[k] = cyc;
    end
    scrub_trk_visits[k]++;
  endfunction

  // Steps of a slice: probes when there are any, tracker lookups otherwise
  function void scrub_steps(int slice, ref longint cycles[$], ref int sets[$]);
    if (scrub_adm_cyc.exists(slice) && scrub_adm_cyc[slice].size() != 0) begin
      cycles = scrub_adm_cyc[slice];
      sets = scrub_adm_set[slice];
    end else if (scrub_trk_cyc.exists(slice)) begin
      cycles = scrub_trk_cyc[slice];
      sets = scrub_trk_set[slice];
    end
  endfunction

  // Visits of one way and the first of them, counted the same way
  function int scrub_visit_count(int slice, int set, int way, output longint first);
    longint k;
    k = way_key(slice, set, way);
    first = longint'(1) << 40;
    if (scrub_adm_cyc.exists(slice) && scrub_adm_cyc[slice].size() != 0) begin
      if (!scrub_visits.exists(k)) return 0;
      first = scrub_first[k];
      return scrub_visits[k];
    end
    if (!scrub_trk_visits.exists(k)) return 0;
    first = scrub_trk_first[k];
    return scrub_trk_visits[k];
  endfunction

  function longint slice_key(int slice, longint line);
    return (longint'(slice) << 40) | line;
  endfunction

  // Range line operations carry their own opcode; every opcode that is no
  // core, set/way, scrub or device operation is taken as one while an
  // operation runs
  function bit is_mnt_line(int op);
    if (op <= int'(OP_EVICT) || is_set_way(op) || op == int'(OP_STASH_WR) ||
        op == int'(OP_DEV_RD) || op == int'(OP_DEV_WR) || op == int'(OP_ATOMIC))
      return 0;
    return mnt_active;
  endfunction

  function bit is_mnt(int op);
    return op == int'(OP_SW_CLEAN) || op == int'(OP_SW_INV) || op == int'(OP_SW_CLEAN_INV) ||
        is_mnt_line(op);
  endfunction

  function int sw_kind(int op);
    if (op == int'(OP_SW_CLEAN)) return MNT_CLEAN;
    if (op == int'(OP_SW_INV)) return MNT_INV;
    if (op == int'(OP_SW_CLEAN_INV)) return MNT_CLEAN_INV;
    return 0;
  endfunction

  function bit in_range(longint line);
    return line >= mnt_first && line <= mnt_last;
  endfunction

  // Start of an operation that the block accepted
  function void mnt_begin(int op, int scope, int slice, int set, int way, longint first,
                          longint last, longint cyc);
    if (mnt_active) fail("maintenance start accepted while an operation runs");
    mnt_active = 1;
    mnt_op = op;
    mnt_scope = scope;
    mnt_slice = slice;
    mnt_set = set;
    mnt_way = way;
    mnt_first = first;
    mnt_last = last;
    mnt_start_cyc = cyc;
    mnt_pending.delete();
    mnt_need.delete();
    mnt_last_retire = -1;
    mnt_lines_cleaned = 0;
    mnt_lines_invalidated = 0;
    mnt_lookups = 0;
    mnt_peak = 0;
    mnt_in_flight = 0;

    // Every line resident or on its way in, inside the scope
    foreach (slices[s]) begin
      for (int index = 0; index < num_sets * num_ways; index++) begin
        longint line;
        if (slices[s].dir_state[index] == int'(ST_INVALID)) continue;
        line = slices[s].dir_line[index];
        case (scope)
          MNT_SCOPE_SETWAY:
          if (s != slice || index != set * num_ways + way) continue;
          MNT_SCOPE_RANGE: if (!in_range(line)) continue;
          default: ;
        endcase
        mnt_pending[slice_key(s, line)] = 1;
      end
    end
    note($sformatf(
         "%0d: maintenance op %0d scope %0d starts, %0d lines in scope",
         cyc,
         op,
         scope,
         mnt_pending.size()
         ));
  endfunction

  // A line left the cache by another way than the operation
  function void mnt_line_gone(int slice, longint line);
    if (mnt_active) mnt_pending.delete(slice_key(slice, line));
  endfunction

  // A double-bit tag error rewrote a way invalid without a message, so the
  // line and any dirty data in the array are gone. Tests that place one
  // call this once the error is logged.
  function void tag_lost(int slice, int set, int way);
    kl_sb_slice s;
    int index;
    longint line;
    s = slices[slice];
    index = set * num_ways + way;
    if (s.dir_state[index] == int'(ST_INVALID)) return;
    line = s.dir_line[index];
    if (!unknown.exists(line)) latest[line] = memory_of(line);
    refused.delete(line);
    note($sformatf("slice %0d set %0d way %0d: line %h lost to a tag error", slice, set, way, line));
    s.dir_state[index] = int'(ST_INVALID);
    s.dir_dirty[index] = 0;
    s.dir_excl[index] = 0;
    s.dir_cv[index] = 0;
    s.where.delete(line);
    array_data.delete(line);
    mnt_line_gone(slice, line);
  endfunction

  // Set/way and scrub lookups must not act on a way that a tracker owns
  function void check_owned_way(kl_sb_slice s, kl_sb_trk t, int way);
    int owned;
    owned = t.busy_ways & ~busy_maybe(s, t) & s.owned_ways(t.set);
    if (owned[way])
      fail($sformatf(
           "%s op %0d acts on set %0d way %0d, which a tracker owns",
           where_text(
               s.id, t.index
           ),
           t.op,
           t.set,
           way
           ));
  endfunction

  // Result of a set/way, scrub or range line lookup that found its line
  function void mnt_hit(kl_sb_slice s, kl_sb_trk t, int way, longint cyc);
    int index;
    int kind;
    index = t.set * num_ways + way;
    mnt_lookups++;
    if (t.op == int'(OP_SCRUB)) begin
      scrub_lookups++;
      if (!t.reentry) scrub_trk_visit(s.id, t.set, way, cyc);
      return;
    end
    kind = is_set_way(t.op) ? sw_kind(t.op) : mnt_op;
    if (!mnt_active) begin
      fail($sformatf(
           "%s maintenance op %0d looked up with no operation running", where_text(s.id, t.index),
           t.op));
      return;
    end
    if (kind != mnt_op)
      fail($sformatf(
           "%s set/way op %0d during an operation of type %0d",
           where_text(
               s.id, t.index
           ),
           t.op,
           mnt_op
           ));
    if (s.dir_state[index] == int'(ST_INVALID)) return;

    // A set walk of a range acts only on lines inside it
    if (mnt_scope == MNT_SCOPE_RANGE && !in_range(s.dir_line[index])) return;
    if (mnt_scope == MNT_SCOPE_SETWAY && (s.id != mnt_slice || index != mnt_set * num_ways + mnt_way))
      fail($sformatf(
           "%s set/way op reaches set %0d way %0d, started for slice %0d set %0d way %0d",
           where_text(
               s.id, t.index
           ),
           t.set,
           way,
           mnt_slice,
           mnt_set,
           mnt_way
           ));

    t.mnt_op = kind;
    t.line = s.dir_line[index];
    t.snp_line = t.line;
    mnt_pending.delete(slice_key(s.id, t.line));

    // Holders to snoop: E or M holders for a clean, every holder otherwise
    if (kind == MNT_CLEAN) begin
      if (s.dir_excl[index] && s.dir_cv[index] != 0) begin
        t.snp_op   = int'(SNP_SHARED);
        t.snp_todo = s.dir_cv[index];
      end
    end else begin
      t.snp_op   = int'(SNP_INV);
      t.snp_todo = s.dir_cv[index];
    end

    // Dirty data goes through the eviction buffer, like a victim
    if (kind != MNT_INV) begin
      t.vic_valid = 1;
      t.vic_line = t.line;
      t.vic_cv = s.dir_cv[index];
      t.vic_dirty = s.dir_dirty[index];
      t.vic_exclusive = s.dir_excl[index];
      t.snp_victim = 1;
      if (t.vic_dirty) begin
        evb_data[t.line] = array_of(t.line);
        s.evb_owed[t.line] = s.evb_owed.exists(t.line) ? s.evb_owed[t.line] + 1 : 1;
      end else if (t.vic_exclusive && t.vic_cv != 0)
        s.evb_maybe[t.line] = s.evb_maybe.exists(t.line) ? s.evb_maybe[t.line] + 1 : 1;
    end
    note($sformatf(
         "%0d: %s maintenance %0d of line %h, vector %h dirty %0d exclusive %0d",
         cyc,
         where_text(
             s.id, t.index
         ),
         kind,
         t.line,
         s.dir_cv[index],
         s.dir_dirty[index],
         s.dir_excl[index]
         ));
  endfunction

  // Value memory will hold once every write of the line has landed
  function bit [511:0] settled_memory(kl_sb_slice s, longint line);
    if (evb_busy(s, line, now, 0) && evb_data.exists(line)) return evb_data[line];
    return memory_of(line);
  endfunction

  // Directory after the line operation, once every holder has answered
  function void mnt_retire(kl_sb_slice s, kl_sb_trk t, longint cyc);
    int index;
    if (!is_mnt(t.op)) return;
    mnt_in_flight--;
    if (mnt_in_flight < 0) mnt_in_flight = 0;

    if (t.mnt_op != 0 && t.way >= 0) begin
      index = t.set * num_ways + t.way;
      if (t.mnt_op == MNT_CLEAN) begin
        s.dir_dirty[index] = 0;
        s.dir_excl[index] = 0;
        s.dir_cv[index] &= ~(t.snp_todo & ~t.snp_shared);
        if (t.snp_dirty) array_data[t.line] = t.snp_value;
        mnt_lines_cleaned++;
      end else begin
        // Invalidate drops dirty data, so the line reads as memory will hold it
        leave_refused(s, t.line, 0);
        if (t.mnt_op == MNT_INV && !unknown.exists(t.line)) begin
          latest[t.line] = settled_memory(s, t.line);
          if (s.dir_dirty[index] || t.snp_dirty) note($sformatf("dirty line %h discarded", t.line));
        end
        s.dir_state[index] = int'(ST_INVALID);
        s.dir_dirty[index] = 0;
        s.dir_excl[index] = 0;
        s.dir_cv[index] = 0;
        s.where.delete(t.line);
        array_data.delete(t.line);
        mnt_lines_invalidated++;
      end
    end

    mnt_snapshot(s, cyc);
  endfunction

  // Writes of this slice owed or in flight now must be answered before
  // done; each slice keeps the set of its own last line operation
  function void mnt_snapshot(kl_sb_slice s, longint cyc);
    longint stale[$];
    mnt_last_retire = cyc;
    foreach (mnt_need[k]) if (int'(k >> 40) == s.id) stale.push_back(k);
    foreach (stale[i]) mnt_need.delete(stale[i]);
    foreach (s.evb_owed[line])
    if (s.evb_owed[line] - writes_not_owed(s, line) > 0)
      mnt_need[slice_key(s.id, line)] = mnt_acks(s.id, line, cyc + 1) + s.evb_owed[line] -
          writes_not_owed(s, line);
    foreach (s.wr_line[id]) begin
      longint k;
      k = slice_key(s.id, s.wr_line[id]);
      if (!mnt_need.exists(k)) mnt_need[k] = mnt_acks(s.id, s.wr_line[id], cyc + 1);
      mnt_need[k]++;
    end
  endfunction

  // Device writes to memory whose tracker is still active, and dirty
  // victims chosen in the last few cycles. The model owes their write from
  // the lookup, but the ports do not show when the slice moves the data
  // into an eviction-buffer entry, so they are not required before done.
  function int writes_not_owed(kl_sb_slice s, longint line);
    int count;
    count = 0;
    foreach (s.trk[t])
    if (s.trk[t].state != KL_TS_IDLE && s.trk[t].vic_valid && s.trk[t].vic_line == line &&
        s.trk[t].vic_dirty && now - s.trk[t].adm_cyc <= 3 + KL_EVB_FREE_LAG)
      count++;
    foreach (s.trk[t])
    if (s.trk[t].state != KL_TS_IDLE &&
        (s.trk[t].op == int'(OP_DEV_WR) || s.trk[t].op == int'(OP_STASH_WR)) &&
        s.trk[t].line == line && s.trk[t].dev != null && s.trk[t].dev.applied &&
        !s.where.exists(line))
      count++;
    return count;
  endfunction

  // Write responses of a line taken before a cycle
  function int mnt_acks(int slice, longint line, longint cutoff);
    int count;
    longint k;
    count = 0;
    k = slice_key(slice, line);
    if (!mnt_ack_cyc.exists(k)) return 0;
    for (int i = 0; i < mnt_ack_cyc[k].size(); i++) if (mnt_ack_cyc[k][i] < cutoff) count++;
    return count;
  endfunction

  function void mnt_write_resp(int slice, longint line, longint cyc);
    mnt_ack_cyc[slice_key(slice, line)].push_back(cyc);
  endfunction

  function void mnt_admit(int op);
    if (!is_mnt(op)) return;
    mnt_in_flight++;
    if (mnt_in_flight > mnt_peak) mnt_peak = mnt_in_flight;
  endfunction

  // Done seen at the port in this cycle
  function void mnt_done(longint cyc);
    int active;
    if (!mnt_active) begin
      fail($sformatf("maintenance done at cycle %0d with no operation running", cyc));
      return;
    end

    // Every line operation has retired
    active = 0;
    foreach (slices[s])
    foreach (slices[s].trk[t])
    if (slices[s].trk[t].state != KL_TS_IDLE && is_mnt(slices[s].trk[t].op)) active++;
    if (active != 0)
      fail($sformatf("maintenance done at cycle %0d with %0d line operations active", cyc, active));

    // Every line in scope was reached
    foreach (mnt_pending[k])
    fail($sformatf(
         "maintenance done at cycle %0d, slice %0d line %h in scope was never reached",
         cyc,
         int'(k >> 40),
         k & ((longint'(1) << 40) - 1)
         ));

    // Memory has answered every write in use at the last retirement
    if (mnt_op != MNT_INV) begin
      foreach (mnt_need[k]) begin
        int got;
        got = mnt_acks(int'(k >> 40), k & ((longint'(1) << 40) - 1), cyc);
        if (got < mnt_need[k])
          fail($sformatf(
               "maintenance done at cycle %0d before memory answered the write of slice %0d line %h (%0d of %0d responses)",
               cyc,
               int'(k >> 40),
               k & ((longint'(1) << 40) - 1),
               got,
               mnt_need[k]
               ));
      end
    end
    note($sformatf(
         "%0d: maintenance done, %0d cleaned, %0d invalidated, peak %0d line operations",
         cyc,
         mnt_lines_cleaned,
         mnt_lines_invalidated,
         mnt_peak
         ));
    mnt_ops_done++;
    mnt_active = 0;
  endfunction

  // A probe is a maintenance lookup without a tracker. It enters P1 here
  function void mnt_probe_admit(int slice, longint cyc, int op, longint line);
    int set;
    tick(cyc);
    set = kl_line_set(line, num_slices, num_sets);
    probe_busy[slice].push_back(slices[slice].owned_ways(set));
    probe_set[slice].push_back(set);
    probe_line[slice].push_back(line);
    probe_op[slice].push_back(op);
    probe_line_active[slice].push_back(line_active(slices[slice], line, 0));
    probe_line_waits[slice].push_back(line_active(slices[slice], line, 1) ||
                                      evb_busy(slices[slice], line, cyc, 1));
    probes_seen++;
    if (op == int'(OP_SCRUB)) scrub_step(slice, cyc, set);
  endfunction

  // Whether a tracker owned a way at the probe's admission or owns it now
  function bit way_owned(kl_sb_slice s, int set, int way, int busy);
    int owned;
    owned = s.owned_ways(set);
    return busy[way] || owned[way] || s.dir_state[set*num_ways+way] == int'(ST_PENDING);
  endfunction

  // Whether a tracker works on a line, or also on it as its victim
  function bit line_active(kl_sb_slice s, longint line, bit victims);
    foreach (s.trk[t])
    if (s.trk[t].state != KL_TS_IDLE &&
        (s.trk[t].line == line ||
         (victims && s.trk[t].vic_valid && s.trk[t].vic_line == line && !s.trk[t].vic_gone)))
      return 1;
    return 0;
  endfunction

  // What a probe must do with the line in one way
  // A tracked set/way lookup has no line at P1, so it does not look for
  // trackers of the line, only for the owner of the way
  function int probe_expected(kl_sb_slice s, int set, int way, int busy, output string why,
                              input bit by_line = 1, input int self = -1);
    int index;
    int owned;
    bit held;
    bit dirty;
    index = set * num_ways + way;
    owned = s.owned_ways(set);
    why = "";
    if (s.dir_state[index] == int'(ST_INVALID)) begin
      why = "the way is invalid";
      return PROBE_NOTHING;
    end
    if (mnt_scope == MNT_SCOPE_RANGE && !in_range(s.dir_line[index])) begin
      why = "the line is outside the range";
      return PROBE_NOTHING;
    end
    if (busy[way] || owned[way] || s.dir_state[index] == int'(ST_PENDING)) begin
      why = "a tracker owns the way";
      return PROBE_RETRY;
    end
    foreach (s.trk[t])
    if (by_line && t != self && s.trk[t].state != KL_TS_IDLE &&
        (s.trk[t].line == s.dir_line[index] ||
         (s.trk[t].vic_valid && s.trk[t].vic_line == s.dir_line[index] && !s.trk[t].vic_gone))) begin
      why = $sformatf("a tracker is active for the line (tracker %0d op %0d line %h%s)", t,
                      s.trk[t].op, s.trk[t].line, s.trk[t].line == s.dir_line[index] ? "" :
                      " victim");
      return PROBE_RETRY;
    end
    held = s.dir_cv[index] != 0;
    dirty = s.dir_dirty[index];
    case (mnt_op)
      MNT_CLEAN: begin
        why = "a clean needs a snoop or a write";
        if (dirty || (s.dir_excl[index] && held)) return PROBE_RETRY;
        why = "a clean finds nothing to do";
        return PROBE_NOTHING;
      end
      MNT_INV: begin
        why = "an invalidate needs a snoop";
        if (held) return PROBE_RETRY;
        why = "an invalidate needs only a tag write";
        return PROBE_INVALIDATED;
      end
      default: begin
        why = "a clean-and-invalidate needs a snoop or a write";
        if (held || dirty) return PROBE_RETRY;
        why = "a clean-and-invalidate needs only a tag write";
        return PROBE_INVALIDATED;
      end
    endcase
  endfunction

  // The probe's decision, three cycles after its admission
  function void mnt_probe_result(int slice, longint cyc, int way, int act);
    kl_sb_slice s;
    int set;
    int busy;
    int op;
    longint line;
    int expect_act;
    int index;
    bit active_at_admit;
    bit active_now;
    bit may_wait;
    string why;
    tick(cyc);
    s = slices[slice];
    if (probe_set[slice].size() == 0) begin
      fail($sformatf("slice %0d reports a probe decision with no probe admitted", slice));
      return;
    end
    set = probe_set[slice].pop_front();
    busy = probe_busy[slice].pop_front();
    line = probe_line[slice].pop_front();
    op = probe_op[slice].pop_front();
    active_at_admit = probe_line_active[slice].pop_front();
    may_wait = probe_line_waits[slice].pop_front();

    // Scrub changes no line state; its corrections are checked by the tests
    if (op == int'(OP_SCRUB)) begin
      scrub_lookups++;
      scrub_visit(slice, set, way, cyc);
      return;
    end
    if (!mnt_active) begin
      fail($sformatf("slice %0d probe of set %0d with no operation running", slice, set));
      return;
    end

    // A probe by address looks for its own line
    if (!is_set_way(op)) begin
      // An absent line that a tracker requests is chained behind it. It
      // may also wait for a tracker that evicts it or for its write in the
      // eviction buffer. A tracker that starts or retires while the probe
      // is in the pipeline may count either way.
      if (!s.where.exists(line)) begin
        active_now = line_active(s, line, 0);
        may_wait = may_wait || line_active(s, line, 1) || evb_busy(s, line, cyc, 1);
        if (act == PROBE_RETRY ? !may_wait :
            (act != PROBE_NOTHING || (active_at_admit && active_now)))
          fail($sformatf(
               "slice %0d probe of absent line %h decided %0d, a tracker for the line %s active",
               slice,
               line,
               act,
               (active_at_admit && active_now) ? "is" : (may_wait ? "may be" : "is not")
               ));
        return;
      end
      if (way != s.where[line] % num_ways)
        fail($sformatf(
             "slice %0d probe of line %h reports way %0d, the model holds it in way %0d",
             slice,
             line,
             way,
             s.where[line] % num_ways
             ));
      way = s.where[line] % num_ways;
    end
    index = set * num_ways + way;

    // A set/way probe waits only for the owner of the way. A request chained
    // on the line owns no way until it re-enters, so it does not hold the
    // probe back.
    expect_act = probe_expected(s, set, way, busy, why, !is_set_way(op));
    note($sformatf(
         "%0d: slice %0d probe op %0d set %0d way %0d line %h decided %0d, model %0d (%s)",
         cyc,
         slice,
         op,
         set,
         way,
         s.dir_line[index],
         act,
         expect_act,
         why
         ));

    // An invalidate may also leave a dirty unheld line to a tracker, and a
    // way whose fill failed is invalid but still owned until its tracker
    // retires, so the probe may wait for it, and a walk may wait for the
    // owner of a way before it compares the range
    if (act != expect_act && !(mnt_op == MNT_INV && s.dir_dirty[index] &&
                               expect_act == PROBE_INVALIDATED && act == PROBE_RETRY) &&
        !(s.dir_state[index] == int'(ST_INVALID) && act == PROBE_RETRY &&
          (busy[way] || ((s.owned_ways(set) >> way) & 1) != 0)) &&
        !(act == PROBE_RETRY && expect_act == PROBE_NOTHING && mnt_scope == MNT_SCOPE_RANGE &&
          way_owned(s, set, way, busy)))
      fail($sformatf(
           "slice %0d probe of set %0d way %0d (line %h) decided %0d, expected %0d because %s",
           slice,
           set,
           way,
           s.dir_line[index],
           act,
           expect_act,
           why
           ));
    if (s.dir_state[index] == int'(ST_INVALID) || act == PROBE_RETRY) return;

    // A probe that acts on a line in scope is a line operation finished here
    if (mnt_scope != MNT_SCOPE_RANGE || in_range(s.dir_line[index])) begin
      mnt_pending.delete(slice_key(slice, s.dir_line[index]));
      mnt_snapshot(s, cyc);
    end
    if (act != PROBE_INVALIDATED) return;

    // The probe wrote the tag invalid
    probes_acted++;
    line = s.dir_line[index];
    leave_refused(s, line, 0);
    if (mnt_op == MNT_INV && !unknown.exists(line)) latest[line] = settled_memory(s, line);
    s.dir_state[index] = int'(ST_INVALID);
    s.dir_dirty[index] = 0;
    s.dir_excl[index] = 0;
    s.dir_cv[index] = 0;
    s.where.delete(line);
    array_data.delete(line);
    mnt_lines_invalidated++;
  endfunction

  // A tracked maintenance lookup that finds nothing to do in its way
  function void mnt_nothing(kl_sb_slice s, kl_sb_trk t, int way);
    int index;
    int expect_act;
    string why;
    if (t.op == int'(OP_SCRUB) || !mnt_active || way < 0 || way >= num_ways) return;
    index = t.set * num_ways + way;
    if (s.dir_state[index] == int'(ST_INVALID)) return;
    // A re-entry heads its chain, so trackers of its line do not count
    expect_act = probe_expected(s, t.set, way, t.busy_ways, why, !is_set_way(t.op) && !t.reentry,
                                t.index);
    if (expect_act != PROBE_NOTHING && !(expect_act == PROBE_RETRY && why == "a tracker owns the way"))
      fail($sformatf(
           "%s op %0d found nothing to do in set %0d way %0d (line %h), but %s",
           where_text(
               s.id, t.index
           ),
           t.op,
           t.set,
           way,
           s.dir_line[index],
           why
           ));
    else if (mnt_scope != MNT_SCOPE_RANGE || in_range(s.dir_line[index]))
      mnt_pending.delete(slice_key(s.id, s.dir_line[index]));
  endfunction

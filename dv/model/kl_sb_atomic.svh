// Far atomics in the scoreboard

  function kl_at_outcome_e at_hit_outcome(kl_sb_slice s, kl_sb_trk t, int index);
    if (s.dir_cv[index] == 0) return KL_AT_HIT_NONE;
    if (s.dir_cv[index][t.core]) return KL_AT_HIT_OWN;
    if (s.dir_excl[index]) return KL_AT_HIT_OWNER;
    return KL_AT_HIT_SHARED;
  endfunction

  function void at_event(kl_sb_trk t, kl_at_error_e error, bit cas_match);
    kl_sb_at_event e;
    e = new();
    e.func = t.at_op.func;
    e.size = t.at_op.size;
    e.offset = t.at_op.offset;
    e.outcome = t.at_outcome;
    e.error = error;
    e.cas_match = cas_match;
    if (at_events.size() < 4096) at_events.push_back(e);
  endfunction

  // AT_GO goes to the requester once, from allocation on, chained or not
  function void at_go(int core, longint cyc, int rid, int slice, int trk);
    kl_sb_trk t;
    if (slice >= num_slices || trk >= TRK_NUM) begin
      fail($sformatf("core %0d got AT_GO from slice %0d tracker %0d outside the build", core, slice,
                     trk));
      return;
    end
    t = slices[slice].trk[trk];
    if (t.state == KL_TS_IDLE || t.op != int'(OP_ATOMIC) || t.core != core || t.rid != rid) begin
      fail($sformatf(
           "core %0d rid %0d got AT_GO from %s, which serves op %0d of core %0d rid %0d",
           core,
           rid,
           where_text(
               slice, trk
           ),
           t.op,
           t.core,
           t.rid
           ));
      return;
    end
    if (t.at_go) begin
      fail($sformatf("%s sent a second AT_GO to core %0d", where_text(slice, trk), core));
      return;
    end
    t.at_go = 1;
    at_gos++;
  endfunction

  // AT_DATA as the block takes it. A beat the test injected must find no
  // tracker that expects it, and the block drops it without a trace. Beat 1
  // is never expected, even by the tracker that asked the core.
  function void core_at_data(int core, longint cyc, int slice, int trk, kl_at_op_t op,
                             bit injected, int beat = 0);
    kl_sb_trk t;
    bit expected;
    tick(cyc);
    expected = 0;
    t = null;
    if (slice < num_slices && trk < TRK_NUM) begin
      t = slices[slice].trk[trk];
      expected = t.state != KL_TS_IDLE && t.op == int'(OP_ATOMIC) && t.core == core && t.at_go &&
          !t.at_in && beat == 0;
    end
    if (!expected) begin
      if (injected) begin
        kl_sb_at_event e;
        e = new();
        e.func = op.func;
        e.size = op.size;
        e.offset = op.offset;
        if (beat != 0) e.error = KL_AT_DATA_BEAT1;
        else if (t == null) e.error = KL_AT_STRAY_DATA;
        else if (t.state == KL_TS_IDLE) e.error = KL_AT_IDLE_DATA;
        else if (t.op == int'(OP_ATOMIC) && t.core == core && t.at_in) e.error = KL_AT_DATA_TWICE;
        else e.error = KL_AT_STRAY_DATA;
        if (at_events.size() < 4096) at_events.push_back(e);
        at_stray++;
        note($sformatf("%0d: stray AT_DATA from core %0d for slice %0d tracker %0d", cyc, core,
                       slice, trk));
      end else
        fail($sformatf(
             "core %0d sends AT_DATA to slice %0d tracker %0d, which does not expect it",
             core,
             slice,
             trk
             ));
      return;
    end
    if (injected) begin
      fail($sformatf("test injects AT_DATA into %s, which expects it from core %0d",
                     where_text(slice, trk), core));
      return;
    end
    t.at_in = 1;
    t.at_op = op;
    note($sformatf("%0d: %s takes AT_DATA %s", cyc, where_text(slice, trk), kl_at_text(op)));
  endfunction

  // An uncorrectable word in a clean line: the way is dropped without a
  // write-back and the atomic is looked up again as a miss
  function void at_refetch(kl_sb_slice s, kl_sb_trk t, longint cyc);
    int index;
    bit [7:0] bad;
    bit dirty;
    if (t.kind != int'(RES_HIT) || t.way < 0 || t.way >= num_ways) begin
      fail($sformatf("%s re-enters after result %0d, not after a hit", where_text(s.id, t.index),
                     t.kind));
    end else begin
      index = t.set * num_ways + t.way;
      bad = bad_words(t.line);
      dirty = s.dir_dirty[index] || t.snp_dirty;
      if (bad == 0 || dirty)
        fail($sformatf(
             "%s fetches line %h again, but its uncorrectable words are %h and its dirty bit %0d",
             where_text(
                 s.id, t.index
             ),
             t.line,
             bad,
             dirty
             ));
      if (!t.snoops_done())
        fail($sformatf("%s fetches line %h again before every snoop was answered",
                       where_text(s.id, t.index), t.line));
      if (!t.at_in)
        fail($sformatf("%s fetches line %h again before its AT_DATA arrived",
                       where_text(s.id, t.index), t.line));
      s.dir_state[index] = int'(ST_INVALID);
      s.dir_dirty[index] = 0;
      s.dir_excl[index] = 0;
      s.dir_cv[index] = 0;
      s.where.delete(t.line);
      array_data.delete(t.line);
      poisoned.delete(t.line);
      stash.clear_poison(t.line);
      mnt_line_gone(s.id, t.line);
    end
    at_refetches++;
    t.at_refetches++;
    note($sformatf("%0d: %s fetches line %h again", cyc, where_text(s.id, t.index), t.line));

    // Start the lookup afresh, keeping the operand
    t.state = KL_TS_WAIT;
    t.wait_kind = -1;
    t.woken = 1;
    t.kind = -1;
    t.way = -1;
    t.owns_way = 0;
    t.snp_op = 0;
    t.snp_todo = 0;
    t.snp_sent = 0;
    t.snp_answered = 0;
    t.snp_data_due = 0;
    t.snp_data_early = 0;
    t.snp_shared = 0;
    t.snp_dirty = 0;
    t.answer = KL_ANS_NONE;
  endfunction

  // The same for a partial stash write
  function void stash_refetch(kl_sb_slice s, kl_sb_trk t, longint cyc);
    int index;
    if (!t.dev.refetch_due) begin
      fail($sformatf("%s re-enters for %s without an uncorrectable word in a clean line",
                     where_text(s.id, t.index), t.dev.describe()));
    end else if (t.way >= 0 && t.way < num_ways) begin
      index = t.set * num_ways + t.way;
      s.dir_state[index] = int'(ST_INVALID);
      s.dir_dirty[index] = 0;
      s.dir_excl[index] = 0;
      s.dir_cv[index] = 0;
      s.where.delete(t.line);
      array_data.delete(t.line);
      poisoned.delete(t.line);
      stash.clear_poison(t.line);
      mnt_line_gone(s.id, t.line);
    end
    t.dev.refetch_due = 0;
    t.dev.refetches++;
    stash_refetches++;
    note($sformatf("%0d: %s fetches line %h again", cyc, where_text(s.id, t.index), t.line));
    t.state = KL_TS_WAIT;
    t.wait_kind = -1;
    t.woken = 1;
    t.kind = -1;
    t.way = -1;
    t.owns_way = 0;
    t.snp_op = 0;
    t.snp_todo = 0;
    t.snp_sent = 0;
    t.snp_answered = 0;
    t.snp_data_due = 0;
    t.snp_data_early = 0;
    t.snp_shared = 0;
    t.snp_dirty = 0;
  endfunction

  // Perform the operation on the model's line once the block shows that it
  // is done, by its DATA_AT or its retirement, whichever comes first
  function void at_perform(kl_sb_slice s, kl_sb_trk t, longint cyc);
    int index;
    int word;
    bit [7:0] bad;
    bit dirty;
    bit [511:0] value;
    kl_at_result_t result;
    kl_at_error_e error;
    if (t.at_done) return;
    t.at_done = 1;
    t.at_err = 0;
    t.at_old = '0;
    t.at_known = 1;
    t.at_wrote = 0;
    error = (t.at_refetches != 0) ? KL_AT_REFETCH : KL_AT_OK;

    // A failed fill answers with the error flag and leaves the way invalid,
    // and so does a re-run that finds an uncorrectable word again
    if (t.kind == int'(RES_MISS) && (t.rd_error || (t.at_refetches != 0 && stuck.exists(t.line)))) begin
      t.at_err = 1;
      atomic_errors++;
      if (t.way >= 0) begin
        index = t.set * num_ways + t.way;
        s.dir_state[index] = int'(ST_INVALID);
        s.dir_cv[index] = 0;
        s.where.delete(t.line);
        mnt_line_gone(s.id, t.line);
      end
      at_event(t, t.rd_error ? KL_AT_FILL_ERROR : KL_AT_REFETCH_UE, 0);
      return;
    end
    if (!t.at_in) begin
      fail($sformatf("%s answers atomic line %h before its AT_DATA arrived",
                     where_text(s.id, t.index), t.line));
      t.at_known = 0;
      return;
    end
    if (t.way < 0 || t.way >= num_ways) begin
      t.at_known = 0;
      return;
    end

    // Directory after the lookup work: valid, no core, dirty data of a
    // holder already in the array
    index = t.set * num_ways + t.way;
    if (t.kind == int'(RES_MISS)) begin
      array_data[t.line] = memory_of(t.line);
      poisoned.delete(t.line);
      stash.clear_poison(t.line);
    end
    s.dir_state[index] = int'(ST_VALID);
    s.dir_cv[index] = 0;
    s.dir_excl[index] = 0;

    // Snoop data of a miss belongs to its victim, not to this line
    if (t.kind == int'(RES_HIT) && t.snp_dirty) s.dir_dirty[index] = 1;
    dirty = s.dir_dirty[index];

    // Undefined func or misaligned offset: nothing read or written
    if (!kl_at_legal(t.at_op.func, t.at_op.size, t.at_op.offset)) begin
      t.at_err = 1;
      atomic_errors++;
      at_event(t, (t.at_op.func > int'(AT_FUNC_LAST)) ? KL_AT_BAD_FUNC : KL_AT_MISALIGNED, 0);
      check_line(t.line);
      return;
    end

    // Uncorrectable words: the target word of a dirty line stops the
    // operation, other words of a dirty line stay poisoned
    word = t.at_op.offset / 8;
    bad  = bad_words(t.line);
    if (bad != 0 && !dirty)
      fail($sformatf(
           "%s performs an atomic on clean line %h with uncorrectable words %h instead of fetching it again",
           where_text(
               s.id, t.index
           ),
           t.line,
           bad
           ));
    if (bad[word]) begin
      t.at_err = 1;
      atomic_errors++;
      at_event(t, KL_AT_TARGET_UE, 0);
      check_line(t.line);
      return;
    end
    if (bad != 0) error = KL_AT_OTHER_UE;

    value = value_of(t.line);
    t.at_known = !unknown.exists(t.line);
    result = kl_at_apply(value, t.at_op.func, t.at_op.size, t.at_op.offset, t.at_op.operand,
                         t.at_op.compare);
    t.at_old = result.old_value;
    atomics_performed++;
    if (result.writes) begin
      value = kl_at_merge(value, t.at_op.size, t.at_op.offset, result.new_value);
      if (t.at_known) latest[t.line] = value;
      array_data[t.line] = value;
      s.dir_dirty[index] = 1;
      t.at_wrote = 1;
      atomics_written++;
    end
    note($sformatf(
         "%0d: %s performs %s on line %h: old %h new %h%s",
         cyc,
         where_text(
             s.id, t.index
         ),
         kl_at_text(
             t.at_op
         ),
         t.line,
         result.old_value,
         result.new_value,
         result.writes ? "" : ", nothing written"
         ));
    at_event(t, error, t.at_op.func == int'(AT_CAS) && result.writes);
    check_line(t.line);
  endfunction

  // Compare a DATA_AT with the model's answer
  function void at_check_answer(string what, longint line, bit expect_err, bit [63:0] expect_old,
                                bit known, bit err, bit [511:0] data);
    data_at_checked++;
    if (err != expect_err) begin
      fail($sformatf("%s for line %h has error flag %0d, expected %0d", what, line, err, expect_err
           ));
      return;
    end
    if (err) begin
      if (data != '0) fail($sformatf("%s for line %h has the error flag and data %h", what, line, data));
      return;
    end
    if (data[511:64] != '0)
      fail($sformatf("%s for line %h has bits set above the old value: %h", what, line,
                     data[511:64]));
    if (known && data[63:0] != expect_old)
      fail($sformatf("%s for line %h returns old value %h, expected %h", what, line, data[63:0],
                     expect_old));
  endfunction

  // DATA_AT as the core takes it, from an active tracker or one that has
  // already retired
  function void core_data_at(int core, longint cyc, bit err, int rid, int slice, int trk,
                             bit [511:0] data);
    kl_sb_trk t;
    string what;
    tick(cyc);
    what = $sformatf("DATA_AT to core %0d from %s", core, where_text(slice, trk));
    if (slice < num_slices && trk < TRK_NUM) begin
      t = slices[slice].trk[trk];
      if (t.state == KL_TS_WORK && t.op == int'(OP_ATOMIC) && t.core == core && t.rid == rid &&
          !t.answer_sent && t.kind >= 0) begin
        if (!t.snp_victim && !t.snoops_done())
          fail($sformatf("%s before every snoop was answered", what));
        if (t.rd_expected && !t.rd_done) fail($sformatf("%s before its memory read returned", what));
        at_perform(slices[slice], t, cyc);
        t.answer_sent = 1;
        grants_checked++;
        at_check_answer(what, t.line, t.at_err, t.at_old, t.at_known, err, data);
        return;
      end
    end
    foreach (at_due[i]) begin
      if (at_due[i].core == core && at_due[i].rid == rid && at_due[i].slice == slice &&
          at_due[i].trk == trk) begin
        at_check_answer(what, at_due[i].line, at_due[i].err, at_due[i].old_value, at_due[i].known,
                        err, data);
        at_due.delete(i);
        return;
      end
    end
    fail($sformatf("core %0d rid %0d got DATA_AT from %s, which owes it none", core, rid,
                   where_text(slice, trk)));
  endfunction

  // An atomic retires only after its AT_DATA, its snoops and its fill
  function void at_retire(kl_sb_slice s, kl_sb_trk t, longint cyc);
    kl_sb_at_due due;
    if (!t.at_in || !t.snoops_done() || (t.rd_expected && !t.rd_done))
      fail($sformatf(
           "%s (atomic line %h) retires with work left: AT_DATA %0d, snoops %h sent %h answered %h data due %h, memory read %0d done %0d",
           where_text(
               s.id, t.index
           ),
           t.line,
           t.at_in,
           t.snp_todo,
           t.snp_sent,
           t.snp_answered,
           t.snp_data_due,
           t.rd_expected,
           t.rd_done
           ));
    at_perform(s, t, cyc);
    if (t.answer_sent) return;

    // DATA_AT was handed to data out and is still on its way
    due = new();
    due.core = t.core;
    due.rid = t.rid;
    due.slice = s.id;
    due.trk = t.index;
    due.line = t.line;
    due.err = t.at_err;
    due.old_value = t.at_old;
    due.known = t.at_known;
    at_due.push_back(due);
  endfunction

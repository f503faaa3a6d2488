// Far atomics meeting other work on their line

// Steps shared by the tests below
class kl_test_at_meet_base extends kl_test_at_base;
  // Result kinds and ways of one tracker from its admission to its retirement
  function void results_of(kl_cex_event admit, ref kl_cex_event results[$]);
    longint retired;
    results.delete();
    if (admit == null) return;
    retired = log.retire_cyc(admit);
    foreach (log.events[i]) begin
      kl_cex_event e;
      e = log.events[i];
      if (e.kind == CEX_RESULT && e.trk == admit.trk && e.cyc > admit.cyc &&
          (retired < 0 || e.cyc <= retired))
        results.push_back(e);
    end
  endfunction

  function string kinds_text(kl_cex_event results[$]);
    string text;
    text = "";
    foreach (results[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", results[i].res)};
    return text;
  endfunction

  // First admission of a device line operation of a line from a cycle on
  function kl_cex_event device_admit(longint line, int op, longint after);
    foreach (log.events[i])
      if (log.events[i].kind == CEX_ADMIT && log.events[i].cyc >= after &&
          log.events[i].line == line && log.events[i].op == op)
        return log.events[i];
    return null;
  endfunction

  // Cycle in which a core's DATA_AT of a line arrives, waiting for it
  task wait_data_at(int core, longint line, int limit, output longint arrived);
    bit [63:0] old_value;
    bit err;
    longint start_cyc;
    start_cyc = env.cyc;
    arrived = -1;
    while (!env.cores[core].last_atomic(line, old_value, err) && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("core %0d got no DATA_AT for line %h within %0d cycles", core, line, limit));
        return;
      end
      env.wait_cycles(1);
    end
    arrived = env.cyc;
  endtask

  function bit [63:0] word_of(bit [LINE_BITS-1:0] value, int offset);
    return value[offset*8+:64];
  endfunction
endclass

// A back-invalidation of the line of an atomic, from both sides: the miss
// of a one-way class chooses the line as victim a few cycles before or after
// the atomic, while the holder, another core or the requester itself, holds
// the line in M and answers the snoop late
class kl_test_at_backinv extends kl_test_at_meet_base;
  int cls = 3;
  int set = 18;
  int hold = 40;
  int evict_first[int];
  int atomic_first[int];
  int chained[int];
  int own_snoops;

  virtual task run(kl_env env);
    longint lines[$];
    int holders[2] = '{2, 0};
    int index;
    super.run(env);
    must_cover('{"snoop meets own ATOMIC", "SNP_INV in M", "result CHAIN", "result NO_WAY"});
    env.sb.set_env_limits(256, 128, 16);
    set_way_mask(cls, 'b10);
    own_snoops = 0;
    index = 0;
    foreach (holders[h]) begin
      evict_first[holders[h]] = 0;
      atomic_first[holders[h]] = 0;
      chained[holders[h]] = 0;
      for (int distance = -3; distance <= 6 && !env.hung; distance++) begin
        one_trial(holders[h], distance, index, lines);
        index++;
      end
    end
    set_way_mask(cls, (1 << env.num_ways) - 1);

    foreach (holders[h]) begin
      note($sformatf("holder core %0d: %0d trials with the eviction first (%0d of them chained), %0d with the atomic first",
                     holders[h], evict_first[holders[h]], chained[holders[h]],
                     atomic_first[holders[h]]));
      if (evict_first[holders[h]] == 0 || atomic_first[holders[h]] == 0)
        fail($sformatf("holder core %0d: the sweep did not reach both orders", holders[h]));
      if (chained[holders[h]] == 0)
        fail($sformatf("holder core %0d: no atomic was chained behind the evicting tracker",
                       holders[h]));
    end
    note($sformatf("%0d back-invalidations met the requester's own ATOMIC", own_snoops));
    if (own_snoops == 0) fail("no back-invalidation reached the requester while its ATOMIC was out");
    wait_trackers_idle();
    flush_and_compare(lines);
  endtask

  task one_trial(int holder, int distance, int index, ref longint lines[$]);
    longint line;
    longint other;
    longint started;
    longint own_before;
    int offset;
    bit [63:0] operand;
    bit [63:0] old_value;
    bit err;
    bit [LINE_BITS-1:0] value;
    kl_cex_event at_admit;
    kl_cex_event rd_admit;
    kl_cex_event at_results[$];
    kl_cex_event rd_results[$];
    line = env.amap.make_line(0, set, 'h680 + 2 * index);
    other = env.amap.make_line(0, set, 'h681 + 2 * index);
    lines.push_back(line);
    lines.push_back(other);
    offset = 8 * (index % 8);
    operand = 64'h100 + index;

    // The holder takes the line in M in the class's only way
    make_modified(holder, line, cls, value);
    wait_trackers_idle();
    env.cores[holder].cfg.snoop_hold[line] = hold;
    own_before = env.cores[0].covered.exists("snoop meets own ATOMIC") ?
        env.cores[0].covered["snoop meets own ATOMIC"] : 0;
    note($sformatf("core %0d holds line %h in M, core 1 misses on line %h %0d cycles before core 0's atomic",
                   holder, line, other, distance));

    // The miss and the atomic, a few cycles apart either way
    started = env.cyc;
    if (distance < 0) begin
      env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand, 0, cls);
      env.wait_cycles(-distance);
      env.cores[1].issue(REQ_RD_SHARED, other, cls);
    end else begin
      env.cores[1].issue(REQ_RD_SHARED, other, cls);
      env.wait_cycles(distance);
      env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand, 0, cls);
    end
    env.wait_cycles(1);
    wait_core_idle(0);
    wait_core_idle(1);
    wait_core_idle(holder);
    wait_trackers_idle();
    env.cores[holder].cfg.snoop_hold.delete(line);
    if (env.hung) return;

    // Either order leaves the holder's data under the operation
    if (!env.cores[0].last_atomic(line, old_value, err)) fail($sformatf("no DATA_AT for line %h", line));
    else if (err) fail($sformatf("DATA_AT for line %h has the error flag", line));
    else if (old_value != word_of(value, offset))
      fail($sformatf("atomic on line %h returned %h, the holder stored %h", line, old_value,
                     word_of(value, offset)));
    expect_state(holder, line, LINE_I);

    at_admit = log.admit_of(0, line, OP_ATOMIC, started);
    rd_admit = log.admit_of(1, other, OP_RD_SHARED, started);
    if (at_admit == null || rd_admit == null) begin
      fail("the atomic or the read was not admitted");
      return;
    end
    results_of(at_admit, at_results);
    results_of(rd_admit, rd_results);
    note($sformatf("atomic admitted at %0d with results %s, read at %0d with results %s",
                   at_admit.cyc, kinds_text(at_results), rd_admit.cyc, kinds_text(rd_results)));
    if (at_results.size() == 0 || rd_results.size() == 0) begin
      fail("a lookup result is missing");
      return;
    end

    if (at_admit.cyc < rd_admit.cyc) begin
      // The atomic owns the way, so the miss has no candidate until it
      // retires and then evicts the line with the atomic's result
      atomic_first[holder]++;
      if (at_results[0].res != KIND_HIT) fail("the first atomic did not hit its line");
      if (rd_results[0].res != KIND_NO_WAY)
        fail($sformatf("the read found a way while the atomic owned it (result %0d)",
                       rd_results[0].res));
      if (rd_results[$].res != KIND_MISS || !rd_results[$].vic_valid || rd_results[$].vic_line != line)
        fail("the read did not end by evicting the atomic's line");
      if (word_of(env.store.read(line), offset) != word_of(value, offset) + operand)
        fail($sformatf("memory word at %0d of line %h is %h, expected %h", offset, line,
                       word_of(env.store.read(line), offset), word_of(value, offset) + operand));
    end else begin
      // The atomic waits for the evicting tracker and fills from memory
      evict_first[holder]++;
      if (rd_results[0].res != KIND_MISS || !rd_results[0].vic_valid || rd_results[0].vic_line != line)
        fail("the read did not choose the atomic's line as its victim");
      if (at_results[0].res == KIND_CHAIN) chained[holder]++;
      else if (at_results[0].res != KIND_EVB_WAIT)
        fail($sformatf("the atomic's first result is %0d behind the eviction of its line",
                       at_results[0].res));
      if (at_results[$].res != KIND_MISS) fail("the atomic did not miss after the eviction");
      if (holder == 0 && env.cores[0].covered.exists("snoop meets own ATOMIC") &&
          env.cores[0].covered["snoop meets own ATOMIC"] > own_before)
        own_snoops++;
    end
    request(1, REQ_EVICT, other);
  endtask
endclass

// Range maintenance and an atomic of one line, each order, for clean,
// invalidate and clean-and-invalidate
class kl_test_at_flush extends kl_test_at_meet_base;
  int hold = 80;

  virtual task run(kl_env env);
    longint lines[$];
    int ops[3];
    super.run(env);
    must_cover('{"SNP_SHARED in M", "SNP_INV in M"});
    env.sb.set_env_limits(256, 160, 16);
    ops = '{kl_mnt_seq::OP_CLEAN, kl_mnt_seq::OP_INV, kl_mnt_seq::OP_CLEAN_INV};
    foreach (ops[i]) begin
      atomic_first(ops[i], i, lines);
      operation_first(ops[i], i, lines);
    end
    wait_trackers_idle();
    flush_and_compare(lines);
  endtask

  // The atomic holds a clean line and waits for its AT_DATA while a range
  // operation over the line starts
  task atomic_first(int op, int index, ref longint lines[$]);
    longint line;
    longint started;
    longint answered;
    longint retired;
    bit [63:0] new_value;
    bit [LINE_BITS-1:0] memory_copy;
    bit [LINE_BITS-1:0] after;
    kl_cex_event admit;
    bit ok;
    line = env.amap.make_line(0, 20 + index, 'hB40 + index);
    lines.push_back(line);
    new_value = 64'hA5A5_0000_0000_0000 | index;
    request(1, REQ_RD_SHARED, line);
    request(1, REQ_EVICT, line);
    wait_trackers_idle();
    memory_copy = env.store.read(line);
    env.cores[0].cfg.at_hold_line[line] = hold;
    note($sformatf("core 0 swaps into line %h with AT_DATA held %0d cycles, then range op %0d over it",
                   line, hold, op));

    started = env.cyc;
    env.cores[0].issue_atomic(line, AT_SWAP, 3, 8, new_value);
    wait_admit(0, line, OP_ATOMIC, started, admit);
    if (admit == null) return;
    env.wait_cycles(4);
    seq.start(op, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line, ok);
    if (!ok) return;
    wait_data_at(0, line, hold + 500, answered);
    seq.wait_done();
    wait_core_idle(0);
    wait_trackers_idle();
    env.cores[0].cfg.at_hold_line.delete(line);
    retired = log.retire_cyc(admit);
    note($sformatf("DATA_AT at %0d, atomic retired at %0d, operation done at %0d", answered,
                   retired, seq.done_cyc));
    if (seq.done_cyc <= retired) fail("the operation finished before the atomic's tracker retired");

    // The operation acted on the line as the atomic left it
    after = memory_copy;
    after[8*8+:64] = new_value;
    case (op)
      kl_mnt_seq::OP_CLEAN: begin
        expect_memory(line, after, "clean after the atomic");
        request(2, REQ_RD_SHARED, line);
        if (env.probes[0].last_kind != KIND_HIT) fail("the cleaned line did not stay resident");
      end
      kl_mnt_seq::OP_INV: begin
        expect_memory(line, memory_copy, "invalidate after the atomic");
        request(2, REQ_RD_SHARED, line);
        if (env.probes[0].last_kind != KIND_MISS) fail("the invalidated line is still resident");
        if (env.cores[2].get_data(line) != memory_copy)
          fail("a read after the invalidate does not return memory's older copy");
      end
      default: begin
        expect_memory(line, after, "clean and invalidate after the atomic");
        request(2, REQ_RD_SHARED, line);
        if (env.probes[0].last_kind != KIND_MISS) fail("the flushed line is still resident");
      end
    endcase
    if (op != kl_mnt_seq::OP_INV && word_of(env.cores[2].get_data(line), 8) != new_value)
      fail("a read after the operation does not show the atomic's value");
    request(2, REQ_EVICT, line);
  endtask

  // The operation snoops a core that holds the line in M and answers late,
  // and the atomic arrives meanwhile
  task operation_first(int op, int index, ref longint lines[$]);
    longint line;
    longint started;
    longint snoops;
    bit [63:0] operand;
    bit [63:0] old_value;
    bit [63:0] want;
    bit err;
    bit [LINE_BITS-1:0] value;
    kl_cex_event admit;
    kl_cex_event results[$];
    bit ok;
    line = env.amap.make_line(0, 30 + index, 'hB80 + index);
    lines.push_back(line);
    operand = 64'h33 + index;
    make_modified(2, line, 0, value);
    wait_trackers_idle();
    env.cores[2].cfg.snoop_hold[line] = hold;
    note($sformatf("range op %0d snoops core 2, which holds line %h in M and answers late, then core 0 adds to it",
                   op, line));

    started = env.cyc;
    snoops = env.cores[2].snoops_seen;
    seq.start(op, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line, ok);
    if (!ok) return;
    while (env.cores[2].snoops_seen == snoops && !env.hung && env.cyc - started < 2000) env.wait_cycles(1);
    if (env.cores[2].snoops_seen == snoops) begin
      fail("the operation never snooped the holder");
      return;
    end
    env.cores[0].issue_atomic(line, AT_ADD, 3, 16, operand);
    env.wait_cycles(1);
    wait_core_idle(0, hold + 2000);
    seq.wait_done();
    wait_trackers_idle();
    env.cores[2].cfg.snoop_hold.delete(line);

    // The atomic waited for the line operation and acted on what it left
    admit = log.admit_of(0, line, OP_ATOMIC, started);
    results_of(admit, results);
    note($sformatf("atomic results %s", kinds_text(results)));
    if (results.size() == 0) begin
      fail("the atomic was not looked up");
      return;
    end
    if (results[0].res != KIND_CHAIN)
      fail($sformatf("the atomic's first result is %0d, not chained behind the line operation",
                     results[0].res));
    want = (op == kl_mnt_seq::OP_INV) ? word_of(kl_mem_init(line), 16) : word_of(value, 16);
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail("the atomic did not complete without error");
    else if (old_value != want)
      fail($sformatf("the atomic returned %h, expected %h", old_value, want));
    if (op == kl_mnt_seq::OP_CLEAN && results[$].res != KIND_HIT)
      fail("the atomic did not hit the cleaned line");
    if (op != kl_mnt_seq::OP_CLEAN && results[$].res != KIND_MISS)
      fail("the atomic did not miss the invalidated line");
    expect_memory(line, (op == kl_mnt_seq::OP_INV) ? kl_mem_init(line) : value,
                  "memory after the line operation");
    expect_state(2, line, LINE_I);
  endtask
endclass

// Patrol scrub that reaches the way of an atomic while the atomic waits for
// its AT_DATA. The line has a single-bit error that the atomic's read
// corrects, so scrub must find nothing to correct.
class kl_test_at_scrub extends kl_test_at_meet_base;
  virtual task run(kl_env env);
    int set;
    int way;
    int word;
    int bits[$];
    int hold;
    int met;
    int count;
    longint line;
    longint started;
    longint retired;
    longint steps[$];
    int sets[$];
    bit [63:0] operand;
    bit [63:0] old_value;
    bit err;
    kl_cex_event admit;
    super.run(env);
    set = 10;
    line = env.amap.make_line(0, set, 'hC40);
    operand = 64'h0000_0100_0000_0001;

    // A clean line with a single-bit error in one word
    pick_bits(1, word, bits);
    injector.arm(set, -1, word, bits);
    request(1, REQ_RD_SHARED, line);
    way = fill_way(line);
    request(1, REQ_EVICT, line);
    wait_trackers_idle();
    if (!injector.fired || injector.fired_way != way) begin
      fail($sformatf("the fill of line %h never reached the array in way %0d", line, way));
      return;
    end
    clear_error_log(0);

    // Hold the AT_DATA past the first scrub visit of the way
    hold = 6 * (way * env.num_sets + set) + 300;
    env.sb.set_env_limits(256, hold + 64, 16);
    env.cores[0].cfg.at_hold_line[line] = hold;
    note($sformatf("line %h in way %0d has a single-bit error in word %0d, core 0 adds to it with AT_DATA held %0d cycles",
                   line, way, word, hold));
    started = env.cyc;
    env.cores[0].issue_atomic(line, AT_ADD, 3, 8 * word, operand);
    wait_admit(0, line, OP_ATOMIC, started, admit);
    if (admit == null) return;
    seq.scrub(1, 0);
    wait_core_idle(0, hold + 1000);
    retired = log.retire_cyc(admit);

    // A whole pass more, so that scrub reads the line after the atomic
    env.wait_cycles(6 * env.num_sets * env.num_ways + 100);
    seq.scrub(0);
    env.wait_cycles(20);
    wait_trackers_idle();
    env.cores[0].cfg.at_hold_line.delete(line);

    met = 0;
    env.sb.scrub_steps(0, steps, sets);
    foreach (steps[i]) if (steps[i] > admit.cyc && (retired < 0 || steps[i] < retired) && sets[i] == set) met++;
    note($sformatf("%0d scrub lookups of set %0d while the atomic owned way %0d", met, set, way));
    if (met == 0) fail("scrub never reached the set while the atomic owned its way");

    // The atomic read the corrected word and wrote the line back whole
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail("the atomic did not complete without error");
    else if (old_value != word_of(kl_mem_init(line), 8 * word))
      fail($sformatf("the atomic returned %h, memory holds %h", old_value,
                     word_of(kl_mem_init(line), 8 * word)));
    read_error_count(ERR_DATA_CE, count);
    note($sformatf("%0d corrected data errors logged", count));
    if (count != 1)
      fail($sformatf("%0d corrected data errors logged, expected 1 by the atomic's read", count));
    request(2, REQ_RD_SHARED, line);
    if (word_of(env.cores[2].get_data(line), 8 * word) != word_of(kl_mem_init(line), 8 * word) + operand)
      fail("a read after the atomic and the scrub does not show the atomic's sum");
    request(2, REQ_EVICT, line);
    flush_and_compare('{line});
  endtask
endclass

// A way mask that shrinks and a quota that is reached while atomics wait:
// atomics to lines outside the new mask keep hitting in their ways, and
// atomics that miss take ways inside it
class kl_test_at_mask_keep extends kl_test_at_meet_base;
  int cls = 4;
  int set = 24;
  int hold = 100;

  virtual task run(kl_env env);
    longint lines[$];
    longint fresh[$];
    int ways[longint];
    longint started;
    int held;
    super.run(env);
    must_cover('{"result NO_WAY"});
    env.sb.set_env_limits(256, 192, 16);

    // One line of the class in every way of the set
    for (int w = 0; w < env.num_ways; w++) begin
      longint line;
      line = env.amap.make_line(0, set, 'hE80 + w);
      lines.push_back(line);
      request(1, REQ_RD_SHARED, line, cls);
      ways[line] = fill_way(line);
      request(1, REQ_EVICT, line);
    end
    wait_trackers_idle();
    note($sformatf("class %0d holds every way of set %0d", cls, set));

    // Four atomics against a quota of two, the AT_DATA held
    set_quota(cls, 2);
    foreach (env.cores[c]) env.cores[c].cfg.at_hold = hold;
    started = env.cyc;
    for (int i = 0; i < 4; i++)
      env.cores[i % env.num_cores].issue_atomic(lines[2+i], AT_ADD, 3, 8 * i, 64'h10 + i, 0, cls);
    env.wait_cycles(40);
    held = env.active_trackers();
    note($sformatf("%0d trackers active against a quota of 2", held));
    if (held != 2) fail($sformatf("%0d trackers active against a quota of 2", held));

    // Shrink the mask to ways 0 and 1 while two atomics wait for admission
    set_way_mask(cls, 'b0011);
    set_quota(cls, QUOTA_RESET);
    for (int i = 0; i < 3; i++) begin
      longint line;
      line = env.amap.make_line(0, set, 'hEC0 + i);
      fresh.push_back(line);
      env.cores[i % env.num_cores].issue_atomic(line, AT_SWAP, 3, 0, 64'h5000 + i, 0, cls);
    end
    foreach (env.cores[c]) wait_core_idle(c, 4000);
    wait_trackers_idle();
    foreach (env.cores[c]) env.cores[c].cfg.at_hold = 0;

    // Every atomic on an old line hit its way, the new lines went inside the mask
    for (int i = 0; i < 4; i++) check_hit(i % env.num_cores, lines[2+i], ways[lines[2+i]], started);
    foreach (fresh[i]) begin
      kl_cex_event admit;
      kl_cex_event results[$];
      admit = log.admit_of(i % env.num_cores, fresh[i], OP_ATOMIC, started);
      results_of(admit, results);
      note($sformatf("atomic on new line %h: results %s", fresh[i], kinds_text(results)));
      if (results.size() == 0 || results[$].res != KIND_MISS)
        fail($sformatf("the atomic on new line %h did not miss", fresh[i]));
      else if (results[$].way > 1)
        fail($sformatf("new line %h filled way %0d, outside the shrunk mask", fresh[i], results[$].way));
    end

    // Lines left outside the mask still hit
    for (int w = 6; w < env.num_ways; w++) begin
      started = env.cyc;
      env.cores[0].issue_atomic(lines[w], AT_EOR, 2, 4, 32'hFF, 0, cls);
      env.wait_cycles(1);
      wait_core_idle(0);
      check_hit(0, lines[w], ways[lines[w]], started);
    end
    set_way_mask(cls, (1 << env.num_ways) - 1);
    wait_trackers_idle();
    foreach (fresh[i]) lines.push_back(fresh[i]);
    flush_and_compare(lines);
  endtask

  task check_hit(int core, longint line, int way, longint after);
    kl_cex_event admit;
    kl_cex_event results[$];
    admit = log.admit_of(core, line, OP_ATOMIC, after);
    results_of(admit, results);
    if (results.size() == 0) fail($sformatf("the atomic on line %h was not looked up", line));
    else if (results[$].res != KIND_HIT || results[$].way != way)
      fail($sformatf("the atomic on line %h ended with result %0d in way %0d, expected a hit in way %0d",
                     line, results[$].res, results[$].way, way));
  endtask
endclass

// Stash writes and device reads meeting an atomic of the same line, each
// order
class kl_test_at_stash_order extends kl_test_stash_base;
  kl_cex_log log;
  kl_mnt_seq mnt;
  int hold = 80;

  virtual task run(kl_env env);
    longint lines[$];
    super.run(env);
    log = new(env, 0);
    mnt = new(env, name);
    fork
      log.run();
      mnt.monitor();
    join_none
    mnt.setup();
    must_cover('{"AT_GO", "DATA_AT"});
    env.sb.set_env_limits(512, 160, 16);
    set_stash_class(1);
    for (int i = 0; i < 4; i++) atomic_first(i, lines);
    for (int i = 0; i < 2; i++) write_first(i, lines);
    read_after(lines);

    // Clean every line and compare memory
    env.drain();
    mnt.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_ALL);
    foreach (lines[i])
      if (env.store.read(lines[i]) != env.sb.value_of(lines[i]))
        fail($sformatf("memory holds line %h apart from the model after the clean", lines[i]));
    stash_summary();
  endtask

  function kl_cex_event admit_of(int op, longint line, longint after, int core = -1);
    foreach (log.events[i])
      if (log.events[i].kind == CEX_ADMIT && log.events[i].cyc >= after && log.events[i].line == line &&
          log.events[i].op == op && (core < 0 || log.events[i].core == core))
        return log.events[i];
    return null;
  endfunction

  task wait_admitted(int op, longint line, longint after, output kl_cex_event admit);
    admit = null;
    while (admit == null && !env.hung && env.cyc - after < 2000) begin
      env.wait_cycles(1);
      admit = admit_of(op, line, after);
    end
    if (admit == null) fail($sformatf("no admission of op %0d for line %h", op, line));
  endtask

  task wait_idle(int core);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!env.cores[core].idle() && !env.hung && env.cyc - start_cyc < 5000) env.wait_cycles(1);
    if (!env.cores[core].idle()) fail($sformatf("core %0d still busy", core));
  endtask

  task settle();
    longint start_cyc;
    start_cyc = env.cyc;
    while (!env.quiet() && !env.hung && env.cyc - start_cyc < 20000) env.wait_cycles(1);
    env.wait_cycles(4);
  endtask

  // Strobes over the 8 bytes at an offset, or off them, with random others
  function bit [63:0] strobes(int offset, bit over);
    bit [63:0] strb;
    strb = {$urandom(), $urandom()};
    strb[offset+:8] = over ? 8'hFF : 8'h00;
    return strb;
  endfunction

  // The atomic owns a clean line and waits for its AT_DATA when the device
  // write arrives. The write is merged over the atomic's result.
  task atomic_first(int index, ref longint lines[$]);
    longint line;
    longint started;
    longint answered;
    longint retired;
    longint b_cyc;
    int offset;
    bit [63:0] operand;
    bit [63:0] old_value;
    bit err;
    bit [63:0] strb;
    bit [511:0] dev_data;
    bit [511:0] want;
    bit [511:0] value;
    int resp[2];
    kl_dev_burst b;
    kl_cex_event admit;
    kl_cex_event write_admit;
    kl_cex_event result;
    line = env.amap.make_line(0, 40 + index, 'hD40 + index);
    lines.push_back(line);
    offset = 8 * (2 * index + 1);
    operand = 64'h0101_0000 + index;
    request(1, REQ_RD_SHARED, line);
    request(1, REQ_EVICT, line);
    settle();
    dev_data = random_line();
    strb = (index == 3) ? '1 : strobes(offset, index % 2);
    env.cores[0].cfg.at_hold_line[line] = hold;
    note($sformatf("core 0 adds to line %h with AT_DATA held, then a %s device write, strobes %h",
                   line, (index % 2) ? "hinted" : "plain", strb));

    started = env.cyc;
    env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand);
    wait_admitted(OP_ATOMIC, line, started, admit);
    if (admit == null) return;
    env.wait_cycles(4);
    b = line_write(index, line, dev_data, strb, index % 2);
    env.dev.send(b);
    answered = -1;
    b_cyc = -1;
    while ((answered < 0 || b_cyc < 0) && !env.hung && env.cyc - started < 5000) begin
      if (answered < 0 && env.cores[0].last_atomic(line, old_value, err)) answered = env.cyc;
      if (b_cyc < 0 && b.done) b_cyc = env.cyc;
      env.wait_cycles(1);
    end
    wait_idle(0);
    settle();
    env.cores[0].cfg.at_hold_line.delete(line);
    retired = log.retire_cyc(admit);
    note($sformatf("DATA_AT at %0d, atomic retired at %0d, BRESP at %0d", answered, retired, b_cyc));
    if (answered < 0 || b_cyc < 0) begin
      fail("the atomic or the write was not answered");
      return;
    end
    if (retired < 0 || b_cyc <= retired) fail("the device write was answered before the atomic retired");
    if (b.bresp != AXI_OKAY) fail($sformatf("BRESP %0d", b.bresp));
    write_admit = admit_of((index % 2) ? OP_STASH_WR : OP_DEV_WR, line, started);
    result = log.result_of(write_admit);
    if (result == null || result.res != KIND_CHAIN)
      fail("the device write was not chained behind the atomic");

    // The atomic acted on memory's copy, the write landed over its result
    if (err || old_value != kl_mem_init(line)[offset*8+:64])
      fail($sformatf("the atomic returned %h err %0d, memory holds %h", old_value, err,
                     kl_mem_init(line)[offset*8+:64]));
    want = kl_mem_init(line);
    want[offset*8+:64] = want[offset*8+:64] + operand;
    want = merge(want, dev_data, strb);
    read_line(8 + index, line, value, resp);
    if (resp[0] != AXI_OKAY || resp[1] != AXI_OKAY || value != want)
      fail($sformatf("line %h is not the device's bytes over the atomic's result", line));
  endtask

  // A device write holds the line first: a partial hinted write that
  // misses and waits for its memory read, or a write whose line a core
  // holds in M and whose snoop is answered late. The atomic then acts on
  // the device's bytes.
  task write_first(int index, ref longint lines[$]);
    longint line;
    longint started;
    int offset;
    bit [63:0] operand;
    bit [63:0] old_value;
    bit err;
    bit [63:0] strb;
    bit [511:0] dev_data;
    bit [511:0] base;
    bit [511:0] want;
    bit [511:0] value;
    int resp[2];
    kl_dev_burst b;
    kl_cex_event write_admit;
    kl_cex_event admit;
    kl_cex_event result;
    line = env.amap.make_line(0, 50 + index, 'hDC0 + index);
    lines.push_back(line);
    offset = 24;
    operand = 64'h7;
    dev_data = random_line();
    strb = strobes(offset, 1);
    strb[offset+:8] = 8'h0F;
    strb[0] = 1'b0;
    if (index == 0) begin
      base = kl_mem_init(line);
      env.mems[0].cfg.rd_latency = 300;
      note($sformatf("hinted partial write of line %h waits 300 cycles for memory, core 0 adds to it",
                     line));
    end else begin
      make_line_modified(2, line, base);
      env.cores[2].cfg.snoop_hold[line] = hold;
      note($sformatf("device write of line %h snoops core 2, which holds it in M and answers late, core 0 adds to it",
                     line));
    end

    started = env.cyc;
    b = line_write(4 + index, line, dev_data, strb, 1);
    env.dev.send(b);
    wait_admitted(OP_STASH_WR, line, started, write_admit);
    if (write_admit == null) return;
    env.wait_cycles(2);
    env.cores[0].cfg.at_delay_pct = 0;
    env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand);
    wait_burst(b);
    wait_idle(0);
    settle();
    env.mems[0].cfg.rd_latency = 128;
    env.cores[2].cfg.snoop_hold.delete(line);

    admit = admit_of(OP_ATOMIC, line, started, 0);
    result = log.result_of(admit);
    if (result == null || result.res != KIND_CHAIN)
      fail("the atomic was not chained behind the device write");
    want = merge(base, dev_data, strb);
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail("the atomic did not complete without error");
    else if (old_value != want[offset*8+:64])
      fail($sformatf("the atomic returned %h, the device wrote %h", old_value, want[offset*8+:64]));
    want[offset*8+:64] = want[offset*8+:64] + operand;
    read_line(12 + index, line, value, resp);
    if (resp[0] != AXI_OKAY || resp[1] != AXI_OKAY || value != want)
      fail($sformatf("line %h is not the atomic's result over the device's bytes", line));
  endtask

  // A device read that arrives while an atomic owns the line returns the
  // atomic's result
  task read_after(ref longint lines[$]);
    longint line;
    longint started;
    bit [511:0] value;
    bit [511:0] want;
    int resp[2];
    kl_cex_event admit;
    line = env.amap.make_line(0, 60, 'hE10);
    lines.push_back(line);
    request(1, REQ_RD_SHARED, line);
    request(1, REQ_EVICT, line);
    settle();
    env.cores[0].cfg.at_hold_line[line] = hold;
    note($sformatf("core 0 swaps into line %h with AT_DATA held, then the device reads it", line));
    started = env.cyc;
    env.cores[0].issue_atomic(line, AT_SWAP, 2, 36, 32'hFEED_F00D);
    wait_admitted(OP_ATOMIC, line, started, admit);
    if (admit == null) return;
    env.wait_cycles(4);
    read_line(15, line, value, resp);
    wait_idle(0);
    settle();
    env.cores[0].cfg.at_hold_line.delete(line);
    want = kl_mem_init(line);
    want[36*8+:32] = 32'hFEED_F00D;
    if (resp[0] != AXI_OKAY || resp[1] != AXI_OKAY || value != want)
      fail($sformatf("device read of line %h does not return the atomic's value", line));
  endtask

  // A line held M by a core, with the core's data returned
  task make_line_modified(int core, longint line, output bit [511:0] value);
    request(core, REQ_RD_UNIQUE, line);
    env.cores[core].store(line);
    value = env.cores[core].get_data(line);
  endtask
endclass

// A core that holds the line in E or M stores into it after its ATOMIC has
// left and before the atomic's own SNP_INV arrives. The snoop returns the
// stored line, and the atomic acts on it.
class kl_test_at_own_store extends kl_test_at_meet_base;
  virtual task run(kl_env env);
    int stored;
    bit in_window;
    super.run(env);
    must_cover('{"snoop meets own ATOMIC", "SNP_INV in M"});
    prompt_cores();
    stored = 0;
    for (int i = 0; i < 16 && !env.hung; i++) begin
      one_case(i, in_window);
      stored += in_window;
    end
    note($sformatf("%0d of 16 cases stored between the ATOMIC and its snoop", stored));
    if (stored == 0) fail("no store fell between the ATOMIC and its own snoop");
  endtask

  // Tell whether the store fell in the window
  task one_case(int index, output bit hit_window);
    longint line;
    longint sent;
    int offset;
    bit [63:0] operand;
    bit [63:0] old_value;
    bit err;
    bit [LINE_BITS-1:0] value;
    line = env.amap.make_line(0, 32 + index % 16, 'hF80 + index);
    offset = 8 * (index % 8);
    operand = 64'h1_0000 + index;
    request(0, REQ_RD_UNIQUE, line);
    if (index % 2) env.cores[0].store(line);
    wait_trackers_idle();
    note($sformatf("core 0 holds line %h in %s and stores after its ATOMIC leaves", line,
                   env.cores[0].get_state(line).name()));

    // Store in the cycle the ATOMIC leaves, while the copy is still held
    sent = env.cores[0].reqs_sent;
    env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand);
    while (env.cores[0].reqs_sent == sent && !env.hung) env.wait_cycles(1);
    hit_window = env.cores[0].get_state(line) == LINE_E || env.cores[0].get_state(line) == LINE_M;
    if (hit_window) env.cores[0].store(line);
    value = env.cores[0].get_data(line);
    wait_core_idle(0);
    wait_trackers_idle();
    if (!hit_window) return;

    // The atomic saw the store, and the line holds both
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail($sformatf("the atomic on line %h did not complete without error", line));
    else if (old_value != word_of(value, offset))
      fail($sformatf("the atomic on line %h returned %h, the core's copy held %h", line, old_value,
                     word_of(value, offset)));
    expect_state(0, line, LINE_I);
    value[offset*8+:64] = word_of(value, offset) + operand;
    request(1, REQ_RD_SHARED, line);
    if (env.cores[1].get_data(line) != value)
      fail($sformatf("line %h does not hold the store with the atomic's sum", line));
    request(1, REQ_EVICT, line);
  endtask
endclass

function automatic kl_test_base kl_make_at_meet_test(string name);
  case (name)
    "at_backinv": begin
      kl_test_at_backinv t = new();
      return t;
    end
    "at_flush": begin
      kl_test_at_flush t = new();
      return t;
    end
    "at_scrub": begin
      kl_test_at_scrub t = new();
      return t;
    end
    "at_mask_keep": begin
      kl_test_at_mask_keep t = new();
      return t;
    end
    "at_own_store": begin
      kl_test_at_own_store t = new();
      return t;
    end
    "at_stash_order": begin
      kl_test_at_stash_order t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

// Far atomics crossing core requests of their line

// Steps shared by the tests below
class kl_test_at_cross_base extends kl_test_at_meet_base;
  function longint covered_count(int core, string point);
    return env.cores[core].covered.exists(point) ? env.cores[core].covered[point] : 0;
  endfunction

  // A read that must find the line resident with no core recorded: it hits,
  // snoops nobody and gets DATA_E with the atomic's result
  task read_unheld(int core, longint line, int offset, bit [63:0] want, string what);
    longint snoops[int];
    kl_line_state_e got;
    foreach (env.cores[c]) snoops[c] = env.cores[c].snoops_seen;
    request(core, REQ_RD_SHARED, line);
    if (env.probes[0].last_kind != KIND_HIT)
      fail($sformatf("%s: line %h is no longer resident (result %0d)", what, line,
                     env.probes[0].last_kind));
    got = env.cores[core].get_state(line);
    if (got != LINE_E)
      fail($sformatf("%s: core %0d got line %h in %s, expected E with no holder left", what, core,
                     line, got.name()));
    foreach (env.cores[c])
      if (env.cores[c].snoops_seen != snoops[c])
        fail($sformatf("%s: core %0d was snooped, so it was still recorded", what, c));
    if (word_of(env.cores[core].get_data(line), offset) != want)
      fail($sformatf("%s: word at %0d of line %h is %h, expected %h", what, offset, line,
                     word_of(env.cores[core].get_data(line), offset), want));
    request(core, REQ_EVICT, line);
  endtask

  // Last lookup result of a tracker, or null
  function kl_cex_event final_result(kl_cex_event admit);
    kl_cex_event results[$];
    results_of(admit, results);
    return (results.size() == 0) ? null : results[$];
  endfunction
endclass

// An UPGRADE from a core in S against another core's ATOMIC of the line, a
// few cycles apart either way. Core 1 is the only holder, so the atomic's
// SNP_INV reaches it while its upgrade is in flight when the atomic is first.
class kl_test_at_upgrade extends kl_test_at_cross_base;
  int upgrade_first;
  int atomic_first;
  int converted;
  int chained_atomics;
  int chained_upgrades;

  virtual task run(kl_env env);
    longint lines[$];
    int holds[2] = '{0, 30};
    int index;
    super.run(env);
    must_cover('{"COMP", "DATA_E for UPGRADE", "snoop meets own UPGRADE", "SNP_INV in E"});
    env.sb.set_env_limits(256, 128, 16);
    upgrade_first = 0;
    atomic_first = 0;
    converted = 0;
    chained_atomics = 0;
    chained_upgrades = 0;
    index = 0;
    foreach (holds[h]) begin
      for (int distance = -24; distance <= 6 && !env.hung; distance++) begin
        one_trial(distance, holds[h], index, lines);
        index++;
      end
    end

    note($sformatf("%0d trials with the upgrade first (%0d atomics chained), %0d with the atomic first (%0d upgrades chained), %0d upgrades turned into RD_UNIQUE before they left",
                   upgrade_first, chained_atomics, atomic_first, chained_upgrades, converted));
    if (upgrade_first == 0) fail("no upgrade was admitted ahead of the atomic");
    if (atomic_first == 0) fail("no upgrade crossed the atomic's snoop");
    if (chained_atomics == 0) fail("no atomic was chained behind the upgrade");
    if (chained_upgrades == 0) fail("no upgrade was chained behind the atomic");
    wait_trackers_idle();
    flush_and_compare(lines);
  endtask

  task one_trial(int distance, int hold, int index, ref longint lines[$]);
    longint line;
    longint started;
    longint comps;
    longint upgrade_snoops;
    longint snoops;
    longint inv_in_e;
    longint data_e;
    int offset;
    bit [63:0] operand;
    bit [63:0] old_value;
    bit [63:0] sum;
    bit err;
    bit [LINE_BITS-1:0] value;
    bit [LINE_BITS-1:0] want_line;
    kl_cex_event at_admit;
    kl_cex_event up_admit;
    kl_cex_event at_results[$];
    kl_cex_event up_results[$];
    line = env.amap.make_line(0, 8 + index % 32, 'h900 + index);
    lines.push_back(line);
    offset = 8 * (index % 8);
    operand = 64'h200 + index;

    // Core 1 keeps the line in S alone: core 2 shares it and evicts
    request(1, REQ_RD_SHARED, line);
    request(2, REQ_RD_SHARED, line);
    request(2, REQ_EVICT, line);
    expect_state(1, line, LINE_S);
    wait_trackers_idle();
    value = env.cores[1].get_data(line);
    sum = word_of(value, offset) + operand;
    if (hold > 0) env.cores[1].cfg.snoop_hold[line] = hold;
    comps = env.cores[1].comps;
    upgrade_snoops = env.cores[1].upgrade_snoops;
    snoops = env.cores[1].snoops_seen;
    inv_in_e = covered_count(1, "SNP_INV in E");
    data_e = covered_count(1, "DATA_E for UPGRADE");
    note($sformatf("core 1 upgrades line %h, core 0 adds to it %0d cycles later, snoop answers held %0d",
                   line, distance, hold));

    // The upgrade and the atomic, a few cycles apart either way
    started = env.cyc;
    if (distance < 0) begin
      env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand);
      env.wait_cycles(-distance);
      env.cores[1].issue(REQ_UPGRADE, line);
    end else begin
      env.cores[1].issue(REQ_UPGRADE, line);
      env.wait_cycles(distance);
      env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand);
    end
    env.wait_cycles(1);
    wait_core_idle(0);
    wait_core_idle(1);
    wait_trackers_idle();
    env.cores[1].cfg.snoop_hold.delete(line);
    if (env.hung) return;

    // The line was clean, so either order operates on the value core 1 read
    if (!env.cores[0].last_atomic(line, old_value, err)) fail($sformatf("no DATA_AT for line %h", line));
    else if (err) fail($sformatf("DATA_AT for line %h has the error flag", line));
    else if (old_value != word_of(value, offset))
      fail($sformatf("atomic on line %h returned %h, expected %h", line, old_value,
                     word_of(value, offset)));

    at_admit = log.admit_of(0, line, OP_ATOMIC, started);
    up_admit = log.admit_of(1, line, OP_UPGRADE, started);
    if (at_admit == null) begin
      fail("the atomic was not admitted");
      return;
    end

    // The snoop reached core 1 before its upgrade left, so it went as a read
    if (up_admit == null) begin
      if (log.admit_of(1, line, OP_RD_UNIQUE, started) == null)
        fail("core 1's request was not admitted");
      converted++;
      note("the snoop came before the upgrade left, and core 1 sent RD_UNIQUE");
      expect_state(1, line, LINE_E);
      if (word_of(env.cores[1].get_data(line), offset) != sum)
        fail("the read after the atomic does not hold its result");
      request(1, REQ_EVICT, line);
      return;
    end

    results_of(at_admit, at_results);
    results_of(up_admit, up_results);
    note($sformatf("atomic admitted at %0d with results %s, upgrade at %0d with results %s",
                   at_admit.cyc, kinds_text(at_results), up_admit.cyc, kinds_text(up_results)));
    if (at_results.size() == 0 || up_results.size() == 0) begin
      fail("a lookup result is missing");
      return;
    end

    if (up_admit.cyc < at_admit.cyc) begin
      // COMP for the upgrade, then the atomic invalidates the new E holder
      upgrade_first++;
      if (env.cores[1].comps != comps + 1)
        fail("the upgrade admitted ahead of the atomic was not answered with COMP");
      if (covered_count(1, "DATA_E for UPGRADE") != data_e)
        fail("the upgrade admitted ahead of the atomic was answered with data");
      if (env.cores[1].snoops_seen != snoops + 1 || covered_count(1, "SNP_INV in E") != inv_in_e + 1)
        fail("the atomic did not snoop core 1 exactly once, in E");
      expect_state(1, line, LINE_I);
      if (at_results[0].res == KIND_CHAIN) chained_atomics++;
      else if (log.active_at(up_admit, at_admit.cyc))
        fail($sformatf("the atomic was not chained behind the upgrade in flight (result %0d)",
                       at_results[0].res));
      if (at_results[$].res != KIND_HIT) fail("the atomic did not end with a hit");
      if (at_results[$].cyc <= log.retire_cyc(up_admit))
        fail("the atomic was looked up again before the upgrade's tracker retired");
      read_unheld(3, line, offset, sum, "read after the upgrade and the atomic");
    end else begin
      // The upgrade crossed the snoop and is served as RD_UNIQUE afterwards
      atomic_first++;
      if (env.cores[1].upgrade_snoops == upgrade_snoops)
        fail("the atomic's snoop did not meet core 1's upgrade in flight");
      if (env.cores[1].comps != comps)
        fail("the upgrade got COMP although the atomic had invalidated its core");
      if (covered_count(1, "DATA_E for UPGRADE") != data_e + 1)
        fail("the upgrade after the atomic was not answered with DATA_E");
      if (up_results[0].res == KIND_CHAIN) chained_upgrades++;
      else if (log.active_at(at_admit, up_admit.cyc))
        fail($sformatf("the upgrade was not chained behind the atomic (result %0d)",
                       up_results[0].res));
      if (up_results[$].res != KIND_HIT) fail("the upgrade did not end with a hit");
      if (up_results[$].cyc <= log.retire_cyc(at_admit))
        fail("the upgrade was served before the atomic's tracker retired");
      expect_state(1, line, LINE_E);
      want_line = value;
      want_line[offset*8+:64] = sum;
      if (env.cores[1].get_data(line) != want_line)
        fail($sformatf("the upgrade's data differs from the atomic's result in bits%s",
                       diff_text(env.cores[1].get_data(line) ^ want_line)));
      request(1, REQ_EVICT, line);
    end
  endtask
endclass

// An EVICT of a clean copy against an ATOMIC of the line, a few cycles apart
// either way, with core 1 alone in E or sharing the line in S with core 2.
// Core 0 then evicts its own copy just ahead of its own atomic.
class kl_test_at_evict extends kl_test_at_cross_base;
  int evict_first[int];
  int atomic_first[int];
  int chained[int];
  int dropped;
  int own_trials;

  virtual task run(kl_env env);
    longint lines[$];
    int index;
    super.run(env);
    must_cover('{"SNP_INV in I", "SNP_INV in S"});
    env.sb.set_env_limits(256, 128, 16);
    dropped = 0;
    own_trials = 0;
    index = 0;
    for (int shared = 0; shared < 2; shared++) begin
      evict_first[shared] = 0;
      atomic_first[shared] = 0;
      chained[shared] = 0;
      for (int distance = -24; distance <= 6 && !env.hung; distance++) begin
        other_trial(shared, distance, index, lines);
        index++;
      end
    end
    for (int distance = 0; distance < 4 && !env.hung; distance++) begin
      own_trial(distance, index, lines);
      index++;
    end

    for (int shared = 0; shared < 2; shared++) begin
      note($sformatf("core 1 in %s: %0d trials with the EVICT first, %0d with the atomic first (%0d EVICTs chained)",
                     shared ? "S" : "E", evict_first[shared], atomic_first[shared],
                     chained[shared]));
      if (evict_first[shared] == 0 || atomic_first[shared] == 0)
        fail($sformatf("core 1 in %s: the sweep did not reach both orders", shared ? "S" : "E"));
      if (chained[shared] == 0)
        fail($sformatf("core 1 in %s: no EVICT was chained behind the atomic", shared ? "S" : "E"));
    end
    note($sformatf("%0d EVICTs dropped by the core because the snoop came first, %0d own EVICTs ahead of an atomic",
                   dropped, own_trials));
    if (own_trials == 0) fail("no own EVICT ahead of an atomic was checked");
    wait_trackers_idle();
    flush_and_compare(lines);
  endtask

  // Core 1 evicts while core 0's atomic is on the line
  task other_trial(int shared, int distance, int index, ref longint lines[$]);
    longint line;
    longint started;
    longint snoops;
    longint other_snoops;
    longint inv_in_i;
    int offset;
    bit [63:0] operand;
    bit [63:0] old_value;
    bit err;
    bit [LINE_BITS-1:0] value;
    kl_cex_event at_admit;
    kl_cex_event ev_admit;
    kl_cex_event ev_results[$];
    kl_cex_event at_last;
    line = env.amap.make_line(0, 8 + index % 32, 'hA00 + index);
    lines.push_back(line);
    offset = 8 * (index % 8);
    operand = 64'h300 + index;

    // Core 1 holds the line in E, or in S beside core 2
    request(1, REQ_RD_SHARED, line);
    if (shared) request(2, REQ_RD_SHARED, line);
    expect_state(1, line, shared ? LINE_S : LINE_E);
    wait_trackers_idle();
    value = env.cores[1].get_data(line);
    snoops = env.cores[1].snoops_seen;
    other_snoops = env.cores[2].snoops_seen;
    inv_in_i = covered_count(1, "SNP_INV in I");
    note($sformatf("core 1 evicts line %h from %s, core 0 adds to it %0d cycles later", line,
                   shared ? "S" : "E", distance));

    // The EVICT and the atomic, a few cycles apart either way
    started = env.cyc;
    if (distance < 0) begin
      env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand);
      env.wait_cycles(-distance);
      env.cores[1].issue(REQ_EVICT, line);
    end else begin
      env.cores[1].issue(REQ_EVICT, line);
      env.wait_cycles(distance);
      env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand);
    end
    env.wait_cycles(1);
    wait_core_idle(0);
    wait_core_idle(1);
    wait_trackers_idle();
    if (env.hung) return;

    // Every order acts on the clean value and leaves no holder
    if (!env.cores[0].last_atomic(line, old_value, err)) fail($sformatf("no DATA_AT for line %h", line));
    else if (err) fail($sformatf("DATA_AT for line %h has the error flag", line));
    else if (old_value != word_of(value, offset))
      fail($sformatf("atomic on line %h returned %h, expected %h", line, old_value,
                     word_of(value, offset)));
    expect_state(1, line, LINE_I);
    if (shared) begin
      expect_state(2, line, LINE_I);
      if (env.cores[2].snoops_seen != other_snoops + 1)
        fail("the atomic did not snoop the other S holder exactly once");
    end

    at_admit = log.admit_of(0, line, OP_ATOMIC, started);
    ev_admit = log.admit_of(1, line, OP_EVICT, started);
    if (at_admit == null) begin
      fail("the atomic was not admitted");
      return;
    end
    at_last = final_result(at_admit);
    if (at_last == null || at_last.res != KIND_HIT) fail("the atomic did not end with a hit");

    if (ev_admit == null) begin
      // The snoop took the line before the EVICT left, so the core dropped it
      dropped++;
      if (env.cores[1].snoops_seen != snoops + 1) fail("core 1 was not snooped for the atomic");
      note("the snoop came before the EVICT left");
    end else if (ev_admit.cyc < at_admit.cyc) begin
      // The EVICT removes core 1, which then gets no snoop
      evict_first[shared]++;
      note($sformatf("EVICT admitted at %0d, atomic at %0d", ev_admit.cyc, at_admit.cyc));
      if (env.cores[1].snoops_seen != snoops)
        fail("core 1 was snooped although its EVICT was looked up first");
    end else begin
      // The EVICT crossed the snoop, which core 1 answered as I
      atomic_first[shared]++;
      results_of(ev_admit, ev_results);
      note($sformatf("atomic admitted at %0d, EVICT at %0d with results %s", at_admit.cyc,
                     ev_admit.cyc, kinds_text(ev_results)));
      if (env.cores[1].snoops_seen != snoops + 1 || covered_count(1, "SNP_INV in I") != inv_in_i + 1)
        fail("core 1 did not answer exactly one snoop from I after its EVICT left");
      if (ev_results.size() == 0) fail("the EVICT has no lookup result");
      else if (ev_results[0].res == KIND_CHAIN) chained[shared]++;
      else if (log.active_at(at_admit, ev_admit.cyc))
        fail($sformatf("the EVICT was not chained behind the atomic (result %0d)",
                       ev_results[0].res));
    end

    // No core recorded, the atomic's result resident
    read_unheld(3, line, offset, word_of(value, offset) + operand, "read after the EVICT and the atomic");
  endtask

  // Core 0 evicts its own E copy and sends its atomic right after. Its
  // requests to one slice keep their order, and it may send no EVICT while
  // its ATOMIC is out, so only this order exists.
  task own_trial(int distance, int index, ref longint lines[$]);
    longint line;
    longint started;
    longint snoops;
    int offset;
    bit [63:0] operand;
    bit [63:0] old_value;
    bit err;
    bit [LINE_BITS-1:0] value;
    kl_cex_event at_admit;
    kl_cex_event ev_admit;
    line = env.amap.make_line(0, 8 + index % 32, 'hA00 + index);
    lines.push_back(line);
    offset = 8 * (index % 8);
    operand = 64'h300 + index;
    request(0, REQ_RD_SHARED, line);
    expect_state(0, line, LINE_E);
    wait_trackers_idle();
    value = env.cores[0].get_data(line);
    snoops = env.cores[0].snoops_seen;
    note($sformatf("core 0 evicts line %h and adds to it %0d cycles later", line, distance));

    started = env.cyc;
    env.cores[0].issue(REQ_EVICT, line);
    env.wait_cycles(distance);
    env.cores[0].issue_atomic(line, AT_ADD, 3, offset, operand);
    env.wait_cycles(1);
    wait_core_idle(0);
    wait_trackers_idle();
    if (env.hung) return;

    if (!env.cores[0].last_atomic(line, old_value, err)) fail($sformatf("no DATA_AT for line %h", line));
    else if (err) fail($sformatf("DATA_AT for line %h has the error flag", line));
    else if (old_value != word_of(value, offset))
      fail($sformatf("atomic on line %h returned %h, expected %h", line, old_value,
                     word_of(value, offset)));
    at_admit = log.admit_of(0, line, OP_ATOMIC, started);
    ev_admit = log.admit_of(0, line, OP_EVICT, started);
    if (at_admit == null || ev_admit == null) begin
      fail("the EVICT or the atomic was not admitted");
      return;
    end
    own_trials++;
    if (ev_admit.cyc >= at_admit.cyc) fail("core 0's atomic was looked up before its own EVICT");
    if (env.cores[0].snoops_seen != snoops)
      fail("core 0 was snooped for its atomic after its EVICT removed it");
    read_unheld(3, line, offset, word_of(value, offset) + operand, "read after the own EVICT and atomic");
  endtask
endclass

// Test selection for the crossing tests
function automatic kl_test_base kl_make_at_cross_test(string name);
  case (name)
    "at_upgrade": begin
      kl_test_at_upgrade t = new();
      return t;
    end
    "at_evict": begin
      kl_test_at_evict t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

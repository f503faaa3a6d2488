// Protocol-model counterexample tests

// Event kinds of the probe log
localparam int CEX_ADMIT = 0;
localparam int CEX_REENTRY = 1;
localparam int CEX_RESULT = 2;
localparam int CEX_RETIRE = 3;
localparam int CEX_BRESP = 4;
localparam int CEX_RELEASE = 5;

class kl_cex_event;
  longint cyc;
  int kind;
  int trk;
  int op;
  longint line;
  int core;
  int res;
  int way;
  bit vic_valid;
  longint vic_line;
endclass

// Probe and write-response events of one slice with their cycles
class kl_cex_log;
  kl_env env;
  int slice;
  kl_cex_event events[$];
  bit [63:0] released;

  function new(kl_env env, int slice);
    this.env   = env;
    this.slice = slice;
    released   = '0;
  endfunction

  // Sample one time unit after the environment, when its cycle count is current
  task run();
    forever begin
      @(posedge env.sys.clk);
      #(SAMPLE_DELAY + 1);
      if (!env.in_reset) sample (env.cyc);
    end
  endtask

  function kl_cex_event add(longint cyc, int kind, int trk);
    kl_cex_event e;
    e = new();
    e.cyc = cyc;
    e.kind = kind;
    e.trk = trk;
    e.line = -1;
    e.core = -1;
    e.op = -1;
    e.res = -1;
    e.way = -1;
    events.push_back(e);
    return e;
  endfunction

  function void sample (longint cyc);
    kl_cex_event e;
    if (env.probes[slice].vif.res_valid === 1'b1) begin
      e = add(cyc, CEX_RESULT, env.probes[slice].vif.res_trk);
      e.res = env.probes[slice].vif.res_kind;
      e.way = env.probes[slice].vif.res_way;
      e.vic_valid = env.probes[slice].vif.res_vic_valid;
      e.vic_line = env.probes[slice].vif.res_vic_line;
    end
    if (env.probes[slice].vif.adm_valid === 1'b1) begin
      e = add(
          cyc,
          env.probes[slice].vif.adm_reent ? CEX_REENTRY : CEX_ADMIT,
          env.probes[slice].vif.adm_trk
      );
      e.op = env.probes[slice].vif.adm_op;
      e.line = env.probes[slice].vif.adm_line;
      e.core = env.probes[slice].vif.adm_core;
    end
    if (env.probes[slice].vif.retire_valid === 1'b1)
      void'(add(cyc, CEX_RETIRE, env.probes[slice].vif.retire_trk));
    for (int t = 0; t < 64; t++)
    if (env.probes[slice].vif.vic_gone[t] === 1'b1 && !released[t]) void'(add(cyc, CEX_RELEASE, t));
    released = env.probes[slice].vif.vic_gone;
    if (env.mems[slice].vif.bvalid === 1'b1 && env.mems[slice].vif.bready === 1'b1)
      void'(add(cyc, CEX_BRESP, env.mems[slice].vif.bid));
  endfunction

  // First new lookup of a core's request at or after a cycle
  function kl_cex_event admit_of(int core, longint line, int op, longint after);
    foreach (events[i])
    if (events[i].kind == CEX_ADMIT && events[i].cyc >= after && events[i].core == core &&
        events[i].line == line && events[i].op == op)
      return events[i];
    return null;
  endfunction

  // First event of a kind for a tracker after a cycle
  function kl_cex_event next_of(int kind, int trk, longint after);
    foreach (events[i])
    if (events[i].kind == kind && events[i].cyc > after && (kind == CEX_BRESP ||
                                                            events[i].trk == trk))
      return events[i];
    return null;
  endfunction

  function kl_cex_event result_of(kl_cex_event admit);
    if (admit == null) return null;
    return next_of(CEX_RESULT, admit.trk, admit.cyc);
  endfunction

  // Cycle in which the tracker of a lookup retired, or -1
  function longint retire_cyc(kl_cex_event admit);
    kl_cex_event e;
    if (admit == null) return -1;
    e = next_of(CEX_RETIRE, admit.trk, admit.cyc);
    return (e == null) ? -1 : e.cyc;
  endfunction

  // A tracker that retires in the P1 cycle of a lookup still counts as active
  function bit active_at(kl_cex_event admit, longint cyc);
    longint retired;
    retired = retire_cyc(admit);
    return admit.cyc < cyc && (retired < 0 || retired >= cyc);
  endfunction

  // Youngest tracker that requested a line and was active at a lookup's P1
  function kl_cex_event youngest_requester(longint line, longint cyc);
    kl_cex_event found;
    found = null;
    foreach (events[i])
    if (events[i].kind == CEX_ADMIT && events[i].line == line && active_at(events[i], cyc))
      found = events[i];
    return found;
  endfunction

  // First allocation after a cycle whose victim is the line
  function kl_cex_event victim_result(longint line, longint after);
    foreach (events[i])
    if (events[i].kind == CEX_RESULT && events[i].cyc > after && events[i].res == KIND_MISS &&
        events[i].vic_valid && events[i].vic_line == line)
      return events[i];
    return null;
  endfunction

  // Lookup of the tracker that produced a result
  function kl_cex_event lookup_of(kl_cex_event result);
    kl_cex_event found;
    found = null;
    foreach (events[i])
    if ((events[i].kind == CEX_ADMIT || events[i].kind == CEX_REENTRY) &&
        events[i].trk == result.trk && events[i].cyc < result.cyc)
      found = events[i];
    return found;
  endfunction

  // Tracker admission that a lookup or re-entry belongs to
  function kl_cex_event first_admit_of(kl_cex_event lookup);
    kl_cex_event found;
    found = null;
    foreach (events[i])
    if (events[i].kind == CEX_ADMIT && events[i].trk == lookup.trk && events[i].cyc <= lookup.cyc)
      found = events[i];
    return found;
  endfunction
endclass

// Common steps of the protocol-model tests
class kl_cex_test extends kl_test_base;
  kl_cex_log log;
  int set_cursor;
  longint tag_cursor;
  bit stuck;
  int trials;
  int reached;

  // Memory latencies that keep each trial short
  int rd_latency = 24;
  int wr_latency = 48;

  virtual task run(kl_env env);
    super.run(env);
    log = new(env, 0);
    fork
      log.run();
    join_none
    set_cursor = 1;
    tag_cursor = 'h400;
    stuck = 0;
    trials = 0;
    reached = 0;
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = rd_latency;
      env.mems[s].cfg.wr_latency = wr_latency;
    end
  endtask

  // Every trial starts on a set that no earlier trial used, while sets last
  function int fresh_set();
    int set;
    set = set_cursor;
    set_cursor++;
    if (set_cursor >= env.num_sets) set_cursor = 1;
    return set;
  endfunction

  function longint fresh_line(int set);
    tag_cursor++;
    return env.amap.make_line(0, set, tag_cursor);
  endfunction

  // Wait until every core, burst and tracker is idle
  task settle(string what, int limit = 5000);
    longint start_cyc;
    int calm;
    start_cyc = env.cyc;
    calm = 0;
    while (calm < 4 && !env.hung) begin
      env.wait_cycles(1);
      if (env.quiet()) calm++;
      else calm = 0;
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf(
             "%s: work still outstanding after %0d cycles (%0d trackers active)",
             what,
             limit,
             env.active_trackers()
             ));
        stuck = 1;
        return;
      end
    end
    if (env.hung) stuck = 1;
  endtask

  // Give back every copy of the lines so that no later trial snoops them
  task release_lines(longint lines[$]);
    kl_line_state_e state;
    foreach (lines[i]) begin
      for (int c = 0; c < env.num_cores; c++) begin
        state = env.cores[c].get_state(lines[i]);
        case (state)
          LINE_M: env.cores[c].issue(REQ_WRITEBACK, lines[i]);
          LINE_E, LINE_S: env.cores[c].issue(REQ_EVICT, lines[i]);
          default: ;
        endcase
      end
    end
    settle("release of the trial's lines");
  endtask

  // Issue two requests a signed number of cycles apart
  task issue_pair(int core_a, int op_a, longint line_a, int cls_a, int core_b, int op_b,
                  longint line_b, int cls_b, int gap);
    if (gap < 0) begin
      env.cores[core_b].issue(op_b, line_b, cls_b);
      env.wait_cycles(-gap);
      env.cores[core_a].issue(op_a, line_a, cls_a);
    end else begin
      env.cores[core_a].issue(op_a, line_a, cls_a);
      if (gap > 0) env.wait_cycles(gap);
      env.cores[core_b].issue(op_b, line_b, cls_b);
    end
  endtask

  // One trial of a window test: the distance seen and whether the case was met
  virtual task window_trial(int variant, int offset, output int distance, output bit met);
    distance = 0;
    met = 0;
  endtask

  // Sweep a distance cycle by cycle, steering each trial's issue offset by the
  // distance the previous trial measured, and require every needed distance
  task sweep(string label, int variant, int low, int high, int need_low, int need_high,
             int first_offset);
    int lead;
    bit have_lead;
    int offset;
    int distance;
    bit met;
    bit seen[int];
    have_lead = 0;
    for (int target = low; target <= high && !stuck; target++) begin
      offset = have_lead ? lead - target : first_offset;
      for (int attempt = 0; attempt < 4 && !stuck; attempt++) begin
        if (offset < 0) offset = 0;
        window_trial(variant, offset, distance, met);
        if (stuck) break;
        trials++;
        lead = distance + offset;
        have_lead = 1;
        if (met) seen[distance] = 1;
        if (met && distance >= need_low && distance <= need_high) reached++;
        note($sformatf(
             "%s: offset %0d gave distance %0d (target %0d)%s",
             label,
             offset,
             distance,
             target,
             met ? ", case met" : ""
             ));
        if (distance == target) break;
        offset = lead - target;
      end
    end
    if (stuck) return;
    for (int d = need_low; d <= need_high; d++)
      if (!seen.exists(d)) fail($sformatf("%s: distance %0d was never reached", label, d));
  endtask

  // Count the reads each core completes from here on
  longint reads_mark[int];

  function void mark_reads();
    foreach (env.cores[c]) reads_mark[c] = env.cores[c].reads_done;
  endfunction

  function void expect_reads(int core, int count, string what);
    longint done;
    done = env.cores[core].reads_done - reads_mark[core];
    if (done != count)
      fail($sformatf("%s: core %0d completed %0d reads, expected %0d", what, core, done, count));
  endfunction

  // Short text of a probe event for failure messages
  function string text_of(kl_cex_event e);
    if (e == null) return "none";
    return $sformatf("tracker %0d at cycle %0d", e.trk, e.cyc);
  endfunction
endclass

// A read chained behind an EVICT that finishes at its own lookup
class kl_test_chain_after_evict extends kl_cex_test;
  virtual task run(kl_env env);
    int met_direct;
    int met_held;
    super.run(env);
    must_cover('{"result CHAIN", "re-entry", "EVICT"});
    met_direct = 0;
    met_held   = 0;
    for (int variant = 0; variant < 2 && !stuck; variant++)
      for (int gap = -1; gap <= 4 && !stuck; gap++) begin
        bit met;
        trial(variant, gap, met);
        if (met && variant == 0) met_direct++;
        if (met && variant == 1) met_held++;
      end
    note($sformatf(
         "read of core 1 chained behind the EVICT in %0d direct and %0d held trials",
         met_direct,
         met_held
         ));
    if (!stuck && met_direct + met_held == 0)
      fail("no read of core 1 was ever chained behind the EVICT");
  endtask

  // Variant 1 first chains the EVICT behind a read of core 2, so it finishes
  // at its re-entry
  task trial(int variant, int gap, output bit met);
    int set;
    longint line;
    longint start_cyc;
    kl_cex_event evict;
    kl_cex_event own_read;
    kl_cex_event other_read;
    kl_cex_event other_result;
    kl_cex_event pred;
    set  = fresh_set();
    line = fresh_line(set);
    met  = 0;
    note($sformatf(
         "%s trial: core 0 evicts and rereads line %h, core 1 reads it %0d cycles after the EVICT",
         variant ? "held" : "direct",
         line,
         gap
         ));

    // Core 0 holds the line
    request(0, REQ_RD_SHARED, line);
    settle("first read");
    start_cyc = env.cyc;
    mark_reads();
    if (variant == 1) begin
      env.cores[2].issue(REQ_RD_SHARED, line);
      env.wait_cycles(3);
    end

    // EVICT and read from core 0, read from core 1
    if (gap < 0) begin
      env.cores[1].issue(REQ_RD_SHARED, line);
      env.wait_cycles(-gap);
    end
    env.cores[0].issue(REQ_EVICT, line);
    env.cores[0].issue(REQ_RD_SHARED, line);
    if (gap > 0) env.wait_cycles(gap);
    if (gap >= 0) env.cores[1].issue(REQ_RD_SHARED, line);
    settle("EVICT race");
    if (stuck) begin
      fail($sformatf("EVICT race on line %h hung (variant %0d, gap %0d)", line, variant, gap));
      return;
    end

    // Check the chain that core 1's read joined
    evict = log.admit_of(0, line, OP_EVICT, start_cyc);
    own_read = log.admit_of(0, line, OP_RD_SHARED, start_cyc);
    other_read = log.admit_of(1, line, OP_RD_SHARED, start_cyc);
    other_result = log.result_of(other_read);
    if (other_read == null) fail($sformatf("read of core 1 for line %h never looked up", line));
    else if (evict != null) begin
      pred = log.youngest_requester(line, other_read.cyc);
      met = other_result != null && other_result.res == KIND_CHAIN && pred != null &&
          pred.trk == evict.trk && pred.cyc == evict.cyc;
      note({
           "EVICT ",
           text_of(evict),
           ", read of core 0 ",
           text_of(own_read),
           ", read of core 1 ",
           text_of(other_read),
           $sformatf(" with result %0d", other_result == null ? -1 : other_result.res)
           });
    end

    // Every read completes once
    expect_reads(0, 1, "EVICT race");
    expect_reads(1, 1, "EVICT race");
    if (variant == 1) expect_reads(2, 1, "EVICT race");
    release_lines({line});
  endtask
endclass

// One fill heads the chain of its own line and the chain of its victim line
class kl_test_two_chains extends kl_cex_test;
  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"result CHAIN", "re-entry", "victim valid", "SNP_INV in E"});
    set_way_mask(1, 'b1);
    for (int gap = 1; gap <= 4 && !stuck; gap++)
      for (int order = 0; order < 2 && !stuck; order++) begin
        trials++;
        trial(gap, order);
      end
    note($sformatf("both chains formed behind one fill in %0d of %0d trials", reached, trials));
    if (!stuck && reached == 0) fail("no fill ever headed two chains");
  endtask

  task trial(int gap, int order);
    int set;
    longint line_x;
    longint line_y;
    longint start_cyc;
    kl_cex_event fill;
    kl_cex_event fill_result;
    kl_cex_event read_x;
    kl_cex_event read_y;
    kl_cex_event result_x;
    kl_cex_event result_y;
    set = fresh_set();
    line_x = fresh_line(set);
    line_y = fresh_line(set);
    note($sformatf(
         "miss to %h evicts %h, reads of both follow after %0d cycles (order %0d)",
         line_y,
         line_x,
         gap,
         order
         ));

    // Line X sits in the one way of class 1, held by core 3
    request(3, REQ_RD_SHARED, line_x, 1);
    settle("placing line X");
    start_cyc = env.cyc;
    mark_reads();

    // Miss to Y, then reads of X and Y from other cores
    env.cores[0].issue(REQ_RD_SHARED, line_y, 1);
    env.wait_cycles(gap);
    if (order == 0) begin
      env.cores[1].issue(REQ_RD_SHARED, line_x, 1);
      env.cores[2].issue(REQ_RD_SHARED, line_y, 1);
    end else begin
      env.cores[2].issue(REQ_RD_SHARED, line_y, 1);
      env.wait_cycles(1);
      env.cores[1].issue(REQ_RD_SHARED, line_x, 1);
    end
    settle("two-chain race");
    if (stuck) begin
      fail($sformatf("two-chain race on lines %h and %h hung (gap %0d)", line_x, line_y, gap));
      return;
    end

    // Check that both reads chained behind the fill
    fill = log.admit_of(0, line_y, OP_RD_SHARED, start_cyc);
    fill_result = log.result_of(fill);
    read_x = log.admit_of(1, line_x, OP_RD_SHARED, start_cyc);
    read_y = log.admit_of(2, line_y, OP_RD_SHARED, start_cyc);
    result_x = log.result_of(read_x);
    result_y = log.result_of(read_y);
    if (fill_result == null || result_x == null || result_y == null) begin
      fail("a lookup of the two-chain race has no result");
      return;
    end
    if (fill_result.res != KIND_MISS || !fill_result.vic_valid || fill_result.vic_line != line_x)
      note("the miss to Y did not take line X as its victim");
    else if (result_x.res == KIND_CHAIN && result_y.res == KIND_CHAIN && log.active_at(
            fill, read_x.cyc
        ) && log.active_at(
            fill, read_y.cyc
        ))
      reached++;

    // Every read completes once
    for (int c = 0; c < 3; c++) expect_reads(c, 1, "two-chain race");
    release_lines({line_x, line_y});
  endtask
endclass

// A chained read whose line becomes another tracker's victim while it waits
class kl_test_victim_while_waiting extends kl_cex_test;
  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"result CHAIN", "result NO_WAY", "re-entry", "SNP_INV in M"});
    rd_latency = 40;
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = rd_latency;
    set_way_mask(1, 'b1);
    set_way_mask(2, 'b11);
    env.cores[1].cfg.store_on_grant = 1;
    for (int order = 0; order < 2 && !stuck; order++)
      for (int gap = 1; gap <= 3 && !stuck; gap++) begin
        trials++;
        trial(order, gap);
      end
    note($sformatf(
         "line taken as a victim while its read waited in %0d of %0d trials", reached, trials));
    if (!stuck && reached == 0) fail("no waiting read ever saw its line taken as a victim");
  endtask

  // Order 0 admits the miss to Y before the read of X, order 1 after it
  task trial(int order, int gap);
    int set;
    longint line_x;
    longint line_y;
    longint start_cyc;
    longint evict_retired;
    kl_cex_event owner;
    kl_cex_event waiter;
    kl_cex_event waiter_result;
    kl_cex_event waiter_reentry;
    kl_cex_event taker;
    kl_cex_event taker_lookup;
    kl_cex_event freed;
    longint held_until;
    set = fresh_set();
    line_x = fresh_line(set);
    line_y = fresh_line(set);
    note($sformatf(
         "core 1 fills %h in M, core 0 reads it, core 2 misses to %h (order %0d, gap %0d)",
         line_x,
         line_y,
         order,
         gap
         ));

    // Core 1 misses to X in the one way of class 1 and stores on the grant
    start_cyc = env.cyc;
    mark_reads();
    env.cores[1].issue(REQ_RD_UNIQUE, line_x, 1);
    env.wait_cycles(gap);

    // Core 2 misses to Y in class 1, core 0 reads X in class 2
    if (order == 0) issue_pair(2, REQ_RD_SHARED, line_y, 1, 0, REQ_RD_SHARED, line_x, 2, gap);
    else issue_pair(0, REQ_RD_SHARED, line_x, 2, 2, REQ_RD_SHARED, line_y, 1, gap);
    settle("victim-while-waiting race");
    if (stuck) begin
      fail($sformatf("victim-while-waiting race on lines %h and %h hung", line_x, line_y));
      return;
    end

    // Find the allocation that took X while core 0's read waited
    owner = log.admit_of(1, line_x, OP_RD_UNIQUE, start_cyc);
    waiter = log.admit_of(0, line_x, OP_RD_SHARED, start_cyc);
    waiter_result = log.result_of(waiter);
    taker = log.victim_result(line_x, start_cyc);
    if (waiter_result == null) begin
      fail("read of core 0 has no result");
      return;
    end
    if (waiter_result.res == KIND_CHAIN && taker != null && taker.cyc > waiter_result.cyc) begin
      waiter_reentry = log.next_of(CEX_REENTRY, waiter.trk, waiter_result.cyc);
      if (waiter_reentry == null) fail("read of core 0 never re-entered");
      else if (waiter_reentry.cyc > taker.cyc) begin
        reached++;

        // The waiting read is held until the evicting tracker has released
        // the victim line or retired
        taker_lookup  = log.first_admit_of(log.lookup_of(taker));
        evict_retired = log.retire_cyc(taker_lookup);
        freed = log.next_of(CEX_RELEASE, taker.trk, taker.cyc);
        held_until = evict_retired;
        if (freed != null && (evict_retired < 0 || freed.cyc <= evict_retired))
          held_until = freed.cyc;
        note($sformatf(
             "X taken as victim at cycle %0d, evicting tracker %0d released it at %0d and retired at %0d, read re-entered at %0d",
             taker.cyc,
             taker.trk,
             (freed == null) ? -1 : freed.cyc,
             evict_retired,
             waiter_reentry.cyc
             ));
        if (held_until < 0 || waiter_reentry.cyc <= held_until)
          fail($sformatf(
               "read of line %h re-entered at cycle %0d while tracker %0d evicting it held the line until %0d",
               line_x,
               waiter_reentry.cyc,
               taker.trk,
               held_until
               ));
      end
    end

    // Every read completes once
    for (int c = 0; c < 3; c++) expect_reads(c, 1, "victim-while-waiting race");
    release_lines({line_x, line_y});
  endtask
endclass

// A core's EVICT and reread of a line that a miss of another core evicts
class kl_test_evict_then_read extends kl_cex_test;
  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"result CHAIN", "re-entry", "victim valid", "EVICT"});
    set_way_mask(1, 'b1);
    for (int gap = -1; gap <= 4 && !stuck; gap++) begin
      trials++;
      trial(gap);
    end
    note($sformatf("read chained behind its own chained EVICT in %0d of %0d trials", reached, trials
         ));
    if (!stuck && reached == 0) fail("no reread ever chained behind an EVICT waiting on a victim");
  endtask

  task trial(int gap);
    int set;
    longint line_x;
    longint line_y;
    longint start_cyc;
    kl_cex_event fill;
    kl_cex_event fill_result;
    kl_cex_event evict;
    kl_cex_event evict_result;
    kl_cex_event reread;
    kl_cex_event reread_result;
    kl_cex_event pred;
    set = fresh_set();
    line_x = fresh_line(set);
    line_y = fresh_line(set);
    note($sformatf(
         "core 1 misses to %h evicting %h, core 0 evicts and rereads it %0d cycles later",
         line_y,
         line_x,
         gap
         ));

    // Core 0 holds X in the one way of class 1
    request(0, REQ_RD_SHARED, line_x, 1);
    settle("placing line X");
    start_cyc = env.cyc;
    mark_reads();

    // Miss of core 1, EVICT and reread of core 0
    if (gap < 0) begin
      env.cores[0].issue(REQ_EVICT, line_x, 1);
      env.cores[0].issue(REQ_RD_SHARED, line_x, 1);
      env.wait_cycles(-gap);
      env.cores[1].issue(REQ_RD_SHARED, line_y, 1);
    end else begin
      env.cores[1].issue(REQ_RD_SHARED, line_y, 1);
      if (gap > 0) env.wait_cycles(gap);
      env.cores[0].issue(REQ_EVICT, line_x, 1);
      env.cores[0].issue(REQ_RD_SHARED, line_x, 1);
    end
    settle("EVICT and reread race");
    if (stuck) begin
      fail($sformatf("EVICT and reread of line %h hung (gap %0d)", line_x, gap));
      return;
    end

    // Check the chain of the reread
    fill = log.admit_of(1, line_y, OP_RD_SHARED, start_cyc);
    fill_result = log.result_of(fill);
    evict = log.admit_of(0, line_x, OP_EVICT, start_cyc);
    evict_result = log.result_of(evict);
    reread = log.admit_of(0, line_x, OP_RD_SHARED, start_cyc);
    reread_result = log.result_of(reread);
    note($sformatf(
         "miss result %0d, EVICT result %0d, reread result %0d",
         fill_result == null ? -1 : fill_result.res,
         evict_result == null ? -1 : evict_result.res,
         reread_result == null ? -1 : reread_result.res
         ));
    if (evict == null) note("the snoop reached core 0 first and its EVICT was dropped");
    else if (fill_result != null && reread_result != null && evict_result != null &&
             fill_result.res == KIND_MISS && fill_result.vic_valid &&
             fill_result.vic_line == line_x && evict_result.res == KIND_CHAIN &&
             reread_result.res == KIND_CHAIN && log.active_at(
            fill, evict.cyc
        )) begin
      pred = log.youngest_requester(line_x, reread.cyc);
      if (pred != null && pred.trk == evict.trk && pred.cyc == evict.cyc) reached++;
    end

    // Both reads complete once
    expect_reads(0, 1, "EVICT and reread race");
    expect_reads(1, 1, "EVICT and reread race");
    release_lines({line_x, line_y});
  endtask
endclass

// A read admitted a few cycles before the retirement it chains behind
class kl_test_chain_window extends kl_cex_test;
  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"result CHAIN", "re-entry"});
    sweep("hit ahead", 0, 0, 4, 1, 3, 8);
    sweep("fill ahead", 1, 0, 4, 1, 3, 30);
    note($sformatf("%0d of %0d trials chained inside the window", reached, trials));
  endtask

  // Variant 0 chains behind a hit, variant 1 behind a fill
  virtual task window_trial(int variant, int offset, output int distance, output bit met);
    int set;
    longint line;
    longint start_cyc;
    kl_cex_event first;
    kl_cex_event second;
    kl_cex_event second_result;
    longint first_retired;
    set = fresh_set();
    line = fresh_line(set);
    distance = 0;
    met = 0;

    // Place a clean line with no holder for the hit variant
    if (variant == 0) begin
      request(3, REQ_RD_SHARED, line);
      request(3, REQ_EVICT, line);
      settle("placing the line");
    end

    // Core 1 reads the line offset cycles after core 0
    start_cyc = env.cyc;
    mark_reads();
    issue_pair(0, REQ_RD_SHARED, line, 0, 1, REQ_RD_SHARED, line, 0, offset);
    settle("chain window race");
    if (stuck) begin
      fail($sformatf("read of line %h chained %0d cycles behind core 0 hung", line, offset));
      return;
    end

    // Distance from core 1's P1 to the retirement of core 0's tracker
    first = log.admit_of(0, line, OP_RD_SHARED, start_cyc);
    second = log.admit_of(1, line, OP_RD_SHARED, start_cyc);
    second_result = log.result_of(second);
    first_retired = log.retire_cyc(first);
    if (first == null || second == null || second_result == null || first_retired < 0) begin
      fail($sformatf("chain window trial on line %h left no complete probe record", line));
      return;
    end
    distance = int'(first_retired - second.cyc);
    met = second_result.res == KIND_CHAIN && second.cyc > first.cyc;
    expect_reads(0, 1, "chain window race");
    expect_reads(1, 1, "chain window race");
    release_lines({line});
  endtask
endclass

// A read whose line's eviction-buffer write is answered a few cycles later
class kl_test_evb_window extends kl_cex_test;
  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"result EVB_WAIT", "WB_GO", "re-entry"});
    rd_latency = 8;
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = rd_latency;
    set_way_mask(1, 'b1);
    sweep("write response", 0, 0, 4, 1, 3, 50);
    note($sformatf("%0d of %0d trials waited on the eviction buffer", reached, trials));
  endtask

  virtual task window_trial(int variant, int offset, output int distance, output bit met);
    int set;
    longint line_x;
    longint line_y;
    longint start_cyc;
    bit [LINE_BITS-1:0] stored;
    kl_cex_event read;
    kl_cex_event read_result;
    kl_cex_event response;
    set = fresh_set();
    line_x = fresh_line(set);
    line_y = fresh_line(set);
    distance = 0;
    met = 0;

    // Line X dirty in the array, in the one way of class 1
    request(0, REQ_RD_UNIQUE, line_x, 1);
    env.cores[0].store(line_x);
    stored = env.cores[0].get_data(line_x);
    request(0, REQ_WRITEBACK, line_x, 1);
    settle("placing dirty line X");

    // Miss to Y writes X to memory, core 2 reads X offset cycles later
    start_cyc = env.cyc;
    mark_reads();
    issue_pair(1, REQ_RD_SHARED, line_y, 1, 2, REQ_RD_SHARED, line_x, 0, offset);
    settle("eviction-buffer window race");
    if (stuck) begin
      fail($sformatf("read of line %h waiting on its write to memory hung", line_x));
      return;
    end

    // Distance from the read's P1 to the write response
    read = log.admit_of(2, line_x, OP_RD_SHARED, start_cyc);
    read_result = log.result_of(read);
    response = log.next_of(CEX_BRESP, -1, start_cyc);
    if (read == null || read_result == null || response == null) begin
      fail($sformatf("eviction-buffer trial on line %h left no complete record", line_x));
      return;
    end
    distance = int'(response.cyc - read.cyc);
    met = read_result.res == KIND_EVB_WAIT;
    expect_reads(2, 1, "eviction-buffer window race");
    if (env.cores[2].get_state(line_x) != LINE_I && env.cores[2].get_data(line_x) != stored)
      fail($sformatf("core 2 read line %h without the stored value", line_x));
    release_lines({line_x, line_y});
  endtask
endclass

// A miss with no candidate way whose owner retires inside its lookup
class kl_test_noway_window extends kl_cex_test;
  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"result NO_WAY", "re-entry"});
    set_way_mask(1, 'b1);
    sweep("one owner", 0, 0, 4, 1, 3, 30);
    sweep("two owners", 1, 0, 4, 1, 3, 70);
    note($sformatf("%0d of %0d trials found no way inside the window", reached, trials));
  endtask

  // Variant 1 has a second miss take the way after the first, and times the
  // third miss against the second owner
  virtual task window_trial(int variant, int offset, output int distance, output bit met);
    int set;
    longint line_a;
    longint line_b;
    longint line_c;
    longint start_cyc;
    longint owner_retired;
    kl_cex_event owner;
    kl_cex_event late;
    kl_cex_event late_result;
    set = fresh_set();
    line_a = fresh_line(set);
    line_b = fresh_line(set);
    line_c = fresh_line(set);
    distance = 0;
    met = 0;

    // Misses of class 1 in its one way
    start_cyc = env.cyc;
    mark_reads();
    env.cores[0].issue(REQ_RD_SHARED, line_a, 1);
    if (variant == 1) begin
      env.wait_cycles(2);
      env.cores[1].issue(REQ_RD_SHARED, line_b, 1);
      if (offset > 2) env.wait_cycles(offset - 2);
    end else if (offset > 0) env.wait_cycles(offset);
    env.cores[2].issue(REQ_RD_SHARED, line_c, 1);
    settle("no-way window race");
    if (stuck) begin
      fail(
          $sformatf(
          "miss to %h with no candidate way hung (variant %0d, offset %0d)", line_c, variant, offset
          ));
      return;
    end

    // Distance from the late miss's first P1 to its owner's retirement
    if (variant == 1) owner = log.admit_of(1, line_b, OP_RD_SHARED, start_cyc);
    else owner = log.admit_of(0, line_a, OP_RD_SHARED, start_cyc);
    late = log.admit_of(2, line_c, OP_RD_SHARED, start_cyc);
    late_result = log.result_of(late);
    owner_retired = log.retire_cyc(owner);
    if (owner == null || late == null || late_result == null || owner_retired < 0) begin
      fail($sformatf("no-way trial on line %h left no complete record", line_c));
      return;
    end
    distance = int'(owner_retired - late.cyc);
    met = late_result.res == KIND_NO_WAY;
    expect_reads(0, 1, "no-way window race");
    expect_reads(1, variant, "no-way window race");
    expect_reads(2, 1, "no-way window race");
    release_lines({line_a, line_b, line_c});
  endtask
endclass

// A fill that finishes and retires just after a miss to its set is admitted
class kl_test_finish_window extends kl_cex_test;
  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"result NO_WAY", "victim valid", "SNP_INV in M"});
    set_way_mask(1, 'b1);
    env.cores[0].cfg.store_on_grant = 1;
    sweep("finish write", 0, -1, 4, 0, 3, 30);
    note($sformatf("%0d of %0d trials raced the finish write", reached, trials));
  endtask

  // Core 0 fills Y in M, core 1 misses in the same one-way class
  virtual task window_trial(int variant, int offset, output int distance, output bit met);
    int set;
    longint line_y;
    longint line_z;
    longint start_cyc;
    longint fill_retired;
    kl_cex_event fill;
    kl_cex_event miss;
    kl_cex_event miss_result;
    set = fresh_set();
    line_y = fresh_line(set);
    line_z = fresh_line(set);
    distance = 0;
    met = 0;

    start_cyc = env.cyc;
    mark_reads();
    issue_pair(0, REQ_RD_UNIQUE, line_y, 1, 1, REQ_RD_SHARED, line_z, 1, offset);
    settle("finish window race");
    if (stuck) begin
      fail($sformatf("miss to %h racing the finish of %h hung", line_z, line_y));
      return;
    end

    // Distance from the miss's acceptance (one cycle before P1) to the fill's retirement
    fill = log.admit_of(0, line_y, OP_RD_UNIQUE, start_cyc);
    miss = log.admit_of(1, line_z, OP_RD_SHARED, start_cyc);
    miss_result = log.result_of(miss);
    fill_retired = log.retire_cyc(fill);
    if (fill == null || miss == null || miss_result == null || fill_retired < 0) begin
      fail($sformatf("finish window trial on line %h left no complete record", line_z));
      return;
    end
    distance = int'(fill_retired - (miss.cyc - 1));
    met = miss.cyc > fill.cyc && (miss_result.res == KIND_NO_WAY ||
                                  (miss_result.res == KIND_MISS && miss_result.vic_valid &&
                                   miss_result.vic_line == line_y));

    // The miss in the one way must have invalidated core 0's copy
    expect_reads(0, 1, "finish window race");
    expect_reads(1, 1, "finish window race");
    if (env.cores[0].get_state(line_y) != LINE_I)
      fail($sformatf("core 0 still holds line %h after it was evicted", line_y));
    release_lines({line_y, line_z});
  endtask
endclass

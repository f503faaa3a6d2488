// Bandwidth regulator tests

// A request's first lookup at a slice, and its retirement
class kl_mbw_admit;
  longint cyc;
  int slice;
  int trk;
  int op;
  longint line;
  int cls;
  int core;
  longint retired;
  int res_kind;
  bit vic_valid;
  longint vic_line;
endclass

// A grant of the memory-grant arbiter with the wait of its ask
class kl_mbw_grant;
  longint cyc;
  int slice;
  int trk;
  int cls;
  bit rd;
  bit wr;
  int op;
  longint line;
  longint ask_cyc;
  int ahead;
  int holders;
endclass

// An address handshake at a memory port
class kl_mbw_burst;
  longint cyc;
  int slice;
  int id;
  longint line;
  bit write;
endclass

// A core request from its flit to its answer
class kl_mbw_done;
  int core;
  int op;
  longint line;
  int cls;
  longint sent;
  longint done;
endclass

// Grants, asks and memory handshakes of every slice, with the grant order
// rule checked at each grant
class kl_mbw_watch;
  kl_env env;
  int errors;

  // Check that an ask waits behind at most Q - 1 grants of its class, with
  // Q the most trackers the class held meanwhile. Tests whose class gets
  // new trackers during a wait leave it to the round-robin check alone.
  bit check_order;

  // Request of each tracker, by slice * TRK_NUM + tracker
  int trk_cls[int];
  kl_mbw_admit trk_admit[int];

  // Cycle of the lookup result after which a tracker may ask, -1 once it
  // is granted or looked up again
  longint ask_cyc[int];
  int ahead[int];
  int holders[int];

  // Trackers of the class granted while each ask waits: a round-robin
  // pointer passes every other tracker at most once
  bit [TRK_NUM-1:0] passed[int];

  // Trackers in use, trackers after their result, and cycles with at
  // least one of them, by slice * 16 + class
  int active[int];
  int waiting[int];
  longint wait_cycles[int];

  kl_mbw_admit admits[$];
  kl_mbw_grant grants[$];
  kl_mbw_burst bursts[$];
  kl_mbw_done done[$];
  kl_core_req watched[int];

  function new(kl_env env);
    this.env = env;
    errors = 0;
    check_order = 1;
    clear();
  endfunction

  function void clear();
    trk_cls.delete();
    trk_admit.delete();
    ask_cyc.delete();
    ahead.delete();
    holders.delete();
    passed.delete();
    active.delete();
    waiting.delete();
    wait_cycles.delete();
    admits.delete();
    grants.delete();
    bursts.delete();
    done.delete();
    watched.delete();
  endfunction

  function void fail(string msg);
    errors++;
    env.errors++;
    $error("[MBWT] cycle %0d: %s", env.cyc, msg);
  endfunction

  // Sample one time unit after the environment; a reset clears everything
  task run();
    bit cleared;
    cleared = 0;
    forever begin
      @(posedge env.sys.clk);
      #(SAMPLE_DELAY + 1);
      if (env.in_reset) begin
        if (!cleared) clear();
        cleared = 1;
        continue;
      end
      cleared = 0;
      sample (env.cyc);
    end
  endtask

  function int count_of(int key);
    return active.exists(key) ? active[key] : 0;
  endfunction

  function void sample (longint cyc);
    for (int s = 0; s < env.num_slices; s++) sample_slice(s, cyc);
    watch_cores(cyc);
    foreach (waiting[k]) begin
      if (!wait_cycles.exists(k)) wait_cycles[k] = 0;
      if (waiting[k] > 0) wait_cycles[k]++;
    end
  endfunction

  function void start_wait(int key, longint cyc);
    int group;
    ask_cyc[key] = cyc;
    ahead[key]   = 0;
    holders[key] = 0;
    passed[key]  = '0;
    if (!trk_cls.exists(key)) return;
    group = (key / TRK_NUM) * 16 + trk_cls[key];
    holders[key] = count_of(group);
    if (!waiting.exists(group)) waiting[group] = 0;
    waiting[group]++;
  endfunction

  function void end_wait(int key);
    if (!ask_cyc.exists(key) || ask_cyc[key] < 0) return;
    ask_cyc[key] = -1;
    if (trk_cls.exists(key)) waiting[(key/TRK_NUM)*16+trk_cls[key]]--;
  endfunction

  function void sample_slice(int s, longint cyc);
    virtual kl_probe_if probe;
    virtual kl_mem_if mem;
    int key;
    probe = env.probes[s].vif;
    mem   = env.mems[s].vif;

    // Lookup result: the tracker may ask from here on
    if (probe.res_valid === 1'b1) begin
      key = s * TRK_NUM + probe.res_trk;
      end_wait(key);
      start_wait(key, cyc);
      if (trk_admit.exists(key)) begin
        trk_admit[key].res_kind  = probe.res_kind;
        trk_admit[key].vic_valid = probe.res_vic_valid;
        trk_admit[key].vic_line  = probe.res_vic_line;
      end
    end

    if (probe.mbw_gnt_valid === 1'b1) take_grant(s, cyc);

    // Retirement before admission, so that a freed tracker can be reused
    if (probe.retire_valid === 1'b1) begin
      key = s * TRK_NUM + probe.retire_trk;
      end_wait(key);
      if (trk_cls.exists(key)) begin
        active[s*16+trk_cls[key]]--;
        trk_admit[key].retired = cyc;
        trk_cls.delete(key);
        trk_admit.delete(key);
      end
      ask_cyc.delete(key);
    end

    if (probe.adm_valid === 1'b1) begin
      key = s * TRK_NUM + probe.adm_trk;
      end_wait(key);
      ask_cyc[key] = -1;
      if (probe.adm_reent !== 1'b1) take_admit(s, key, cyc);
    end

    // Memory handshakes
    if (mem.arvalid === 1'b1 && mem.arready === 1'b1) add_burst(cyc, s, mem.arid, mem.araddr, 0);
    if (mem.awvalid === 1'b1 && mem.awready === 1'b1) add_burst(cyc, s, mem.awid, mem.awaddr, 1);
  endfunction

  function void take_admit(int s, int key, longint cyc);
    kl_mbw_admit a;
    int group;
    virtual kl_probe_if probe;
    probe = env.probes[s].vif;
    a = new();
    a.cyc = cyc;
    a.slice = s;
    a.trk = probe.adm_trk;
    a.op = probe.adm_op;
    a.line = probe.adm_line;
    a.cls = probe.adm_cls;
    a.core = probe.adm_core;
    a.retired = -1;
    a.res_kind = -1;
    a.vic_valid = 0;
    a.vic_line = -1;
    admits.push_back(a);
    trk_cls[key] = a.cls;
    trk_admit[key] = a;
    group = s * 16 + a.cls;
    if (!active.exists(group)) active[group] = 0;
    active[group]++;

    // The class holds one more tracker while its asks wait
    foreach (ask_cyc[k])
    if (ask_cyc[k] >= 0 && k / TRK_NUM == s && trk_cls.exists(
            k
        ) && trk_cls[k] == a.cls && holders[k] < active[group])
      holders[k] = active[group];
  endfunction

  function void take_grant(int s, longint cyc);
    kl_mbw_grant g;
    int key;
    virtual kl_probe_if probe;
    probe = env.probes[s].vif;
    g = new();
    g.cyc = cyc;
    g.slice = s;
    g.trk = probe.mbw_gnt_trk;
    g.cls = probe.mbw_gnt_cls;
    g.rd = probe.mbw_gnt_rd;
    g.wr = probe.mbw_gnt_wr;
    g.op = -1;
    g.line = -1;
    g.ask_cyc = -1;
    g.ahead = 0;
    g.holders = 0;
    key = s * TRK_NUM + g.trk;
    if (!trk_cls.exists(key))
      fail($sformatf("slice %0d grants tracker %0d, which holds no request", s, g.trk));
    else begin
      g.op   = trk_admit[key].op;
      g.line = trk_admit[key].line;
      if (trk_cls[key] != g.cls)
        fail($sformatf(
             "slice %0d grants tracker %0d in class %0d, its request is of class %0d",
             s,
             g.trk,
             g.cls,
             trk_cls[key]
             ));
    end
    if (!g.rd && !g.wr)
      fail($sformatf("slice %0d grants tracker %0d with no line charged", s, g.trk));

    // One grant per ask, and the ask came after a lookup result
    if (!ask_cyc.exists(key) || ask_cyc[key] < 0)
      fail($sformatf(
           "slice %0d grants tracker %0d with no lookup result since its admission or last grant",
           s,
           g.trk
           ));
    else begin
      g.ask_cyc = ask_cyc[key];
      g.ahead   = ahead[key];
      g.holders = holders[key];
      if (check_order && g.ahead > g.holders - 1)
        fail($sformatf(
             "slice %0d tracker %0d of class %0d waited behind %0d grants of its class, the class held at most %0d trackers",
             s,
             g.trk,
             g.cls,
             g.ahead,
             g.holders
             ));
      end_wait(key);
    end

    // Every other ask of the class waits behind this grant, once per tracker
    foreach (ask_cyc[k])
    if (k != key && ask_cyc[k] >= 0 && k / TRK_NUM == s && trk_cls.exists(
            k
        ) && trk_cls[k] == g.cls) begin
      ahead[k]++;
      if (passed[k][g.trk])
        fail($sformatf(
             "slice %0d granted tracker %0d of class %0d twice while tracker %0d waited",
             s,
             g.trk,
             g.cls,
             k % TRK_NUM
             ));
      passed[k][g.trk] = 1'b1;
    end
    grants.push_back(g);
    if (env.verbose)
      $display(
          "[MBWT] %0d: slice %0d grant trk %0d cls %0d rd %0d wr %0d, asked at %0d behind %0d",
          cyc,
          s,
          g.trk,
          g.cls,
          g.rd,
          g.wr,
          g.ask_cyc,
          g.ahead
      );
  endfunction

  function void add_burst(longint cyc, int s, int id, longint addr, bit write);
    kl_mbw_burst b;
    b = new();
    b.cyc = cyc;
    b.slice = s;
    b.id = id;
    b.line = addr >> 6;
    b.write = write;
    bursts.push_back(b);
  endfunction

  // Time every core request from its flit to its release
  function void watch_cores(longint cyc);
    int gone[$];
    foreach (watched[k]) begin
      int core;
      int rid;
      core = k / 32;
      rid  = k % 32;
      if (!env.cores[core].by_rid.exists(rid) || env.cores[core].by_rid[rid] != watched[k]) begin
        kl_mbw_done d;
        d = new();
        d.core = core;
        d.op = watched[k].op;
        d.line = watched[k].line;
        d.cls = watched[k].cls;
        d.sent = watched[k].sent_cyc;
        d.done = cyc;
        done.push_back(d);
        gone.push_back(k);
      end
    end
    foreach (gone[i]) watched.delete(gone[i]);
    for (int c = 0; c < env.num_cores; c++)
    foreach (env.cores[c].by_rid[rid])
    if (env.cores[c].by_rid[rid].sent && !watched.exists(c * 32 + rid))
      watched[c*32+rid] = env.cores[c].by_rid[rid];
  endfunction

  // Queries

  function kl_mbw_admit find_admit(int slice, int op, longint line, longint after);
    foreach (admits[i])
    if (admits[i].cyc >= after && admits[i].slice == slice && admits[i].op == op &&
        admits[i].line == line)
      return admits[i];
    return null;
  endfunction

  function kl_mbw_grant grant_of(int slice, int trk, longint after);
    foreach (grants[i])
    if (grants[i].cyc >= after && grants[i].slice == slice && grants[i].trk == trk)
      return grants[i];
    return null;
  endfunction

  function int grants_of_tracker(int slice, int trk, longint from, longint upto);
    int n;
    n = 0;
    foreach (grants[i])
    if (grants[i].slice == slice && grants[i].trk == trk && grants[i].cyc >= from &&
        grants[i].cyc < upto)
      n++;
    return n;
  endfunction

  // Grants and charged lines of a class at a slice in from <= cycle < upto
  function int grants_in(int slice, int cls, longint from, longint upto);
    int n;
    n = 0;
    foreach (grants[i])
    if (grants[i].slice == slice && grants[i].cls == cls && grants[i].cyc >= from &&
        grants[i].cyc < upto)
      n++;
    return n;
  endfunction

  function longint lines_in(int slice, int cls, longint from, longint upto);
    longint n;
    n = 0;
    foreach (grants[i])
    if (grants[i].slice == slice && grants[i].cls == cls && grants[i].cyc >= from &&
        grants[i].cyc < upto)
      n += grants[i].rd + grants[i].wr;
    return n;
  endfunction

  function int waiting_of(int slice, int cls);
    return waiting.exists(slice * 16 + cls) ? waiting[slice*16+cls] : 0;
  endfunction

  function longint wait_cycles_of(int slice, int cls);
    return wait_cycles.exists(slice * 16 + cls) ? wait_cycles[slice*16+cls] : 0;
  endfunction

  function kl_mbw_burst first_burst(int slice, longint line, bit write, longint after);
    foreach (bursts[i])
    if (bursts[i].slice == slice && bursts[i].line == line && bursts[i].write == write &&
        bursts[i].cyc >= after)
      return bursts[i];
    return null;
  endfunction

  function int bursts_of(int slice, longint line, bit write);
    int n;
    n = 0;
    foreach (bursts[i])
    if (bursts[i].slice == slice && bursts[i].line == line && bursts[i].write == write) n++;
    return n;
  endfunction

  function kl_mbw_done done_of(int core, longint line, int op, longint after);
    foreach (done[i])
    if (done[i].core == core && done[i].line == line && done[i].op == op && done[i].sent >= after)
      return done[i];
    return null;
  endfunction
endclass

// Steps shared by the regulator tests
class kl_test_mbw_directed_base extends kl_test_mnt_base;
  kl_mbw_watch watch;
  longint next_page;
  int stash_class;

  // Settings as written, to give EN alone back
  int rate_of[16];
  int burst_of[16];

  // Burst tracking of the device tests
  kl_dev_burst tracked[$];
  longint tracked_done[int];

  virtual task run(kl_env env);
    super.run(env);
    watch = new(env);
    fork
      watch.run();
    join_none
    env.mbw_checker_on = 1;
    next_page = 'h40000;
    stash_class = 0;
    foreach (rate_of[c]) begin
      rate_of[c]  = 255;
      burst_of[c] = 63;
    end
  endtask

  // Let everything finish; the environment then compares the counters with the model
  virtual task wind_up();
    if (env.hung) return;
    env.drain();
    wait_trackers_idle();
    if (env.hung) return;
    note($sformatf("%0d grants seen at the probes", watch.grants.size()));
  endtask

  task regulate(int cls, int rate, int burst);
    mbw_set(cls, 1, rate, burst);
    rate_of[cls]  = rate;
    burst_of[cls] = burst;
  endtask

  // Clear EN, keeping RATE and BURST
  task unregulate(int cls);
    mbw_set(cls, 0, rate_of[cls], burst_of[cls]);
  endtask

  // First line of a 4 KB page that nothing has touched
  function longint fresh_page();
    next_page++;
    return next_page << 6;
  endfunction

  // A line of a slice and set that nothing has touched
  function longint fresh_line(int slice, int set);
    next_page++;
    return env.amap.make_line(slice, set, next_page);
  endfunction

  // Grant wait that one ask of a regulated class adds to the own-work bound
  function longint mbw_term(int quota, int rate);
    return longint'(quota + 1) * (2 * ((256 + rate) / (rate + 1)) + 16);
  endfunction

  // Most lines a slice may charge a class over n cycles with fixed settings
  function longint window_bound(int rate, int burst, longint n);
    return burst + 3 + (n * (rate + 1)) / 256;
  endfunction

  // Charged lines of a window, against the bound
  function longint check_window(int slice, int cls, longint from, longint upto, string what);
    longint lines;
    longint bound;
    lines = watch.lines_in(slice, cls, from, upto);
    bound = window_bound(rate_of[cls], burst_of[cls], upto - from);
    note($sformatf(
         "%s: slice %0d charged class %0d %0d lines in %0d cycles, bound %0d",
         what,
         slice,
         cls,
         lines,
         upto - from,
         bound
         ));
    if (lines > bound)
      fail($sformatf(
           "%s: slice %0d charged class %0d %0d lines in %0d cycles, above the bound %0d",
           what,
           slice,
           cls,
           lines,
           upto - from,
           bound
           ));
    return lines;
  endfunction

  // Every read and atomic of a class sent from a cycle on answered in time
  function int check_latency(int cls, longint since, longint bound, string what);
    int checked;
    longint worst;
    checked = 0;
    worst   = 0;
    foreach (watch.done[i]) begin
      kl_mbw_done d;
      d = watch.done[i];
      if (d.cls != cls || d.sent < since) continue;
      if (d.op != REQ_RD_SHARED && d.op != REQ_RD_UNIQUE && d.op != REQ_UPGRADE &&
          d.op != REQ_ATOMIC)
        continue;
      checked++;
      if (d.done - d.sent > worst) worst = d.done - d.sent;
      if (d.done - d.sent > bound)
        fail($sformatf(
             "%s: core %0d's request for line %h of class %0d took %0d cycles, bound %0d",
             what,
             d.core,
             d.line,
             cls,
             d.done - d.sent,
             bound
             ));
    end
    note($sformatf(
         "%s: %0d requests of class %0d answered, longest %0d cycles, bound %0d",
         what,
         checked,
         cls,
         worst,
         bound
         ));
    return checked;
  endfunction

  task wait_idle(int limit);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!env.quiet() && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("traffic still busy after %0d cycles", limit));
        return;
      end
      env.wait_cycles(1);
    end
    env.wait_cycles(4);
  endtask

  task wait_grants(int slice, int cls, int count, int limit);
    longint start_cyc;
    start_cyc = env.cyc;
    while (watch.grants_in(
        slice, cls, 0, env.cyc + 1
    ) < count && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf(
             "slice %0d granted class %0d fewer than %0d times in %0d cycles",
             slice,
             cls,
             count,
             limit
             ));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_waiting(int slice, int cls, int count, int limit);
    longint start_cyc;
    start_cyc = env.cyc;
    while (watch.waiting_of(
        slice, cls
    ) < count && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("slice %0d never had %0d asks of class %0d waiting", slice, count, cls));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_admit_of(int slice, int op, longint line, longint after, output kl_mbw_admit admit,
                     input int limit = 3000);
    admit = watch.find_admit(slice, op, line, after);
    while (admit == null && !env.hung) begin
      if (env.cyc - after > limit) begin
        fail($sformatf("no lookup of op %0d line %h at slice %0d", op, line, slice));
        return;
      end
      env.wait_cycles(1);
      admit = watch.find_admit(slice, op, line, after);
    end
  endtask

  task wait_grant_of(kl_mbw_admit admit, int limit, output kl_mbw_grant grant);
    longint start_cyc;
    start_cyc = env.cyc;
    grant = watch.grant_of(admit.slice, admit.trk, admit.cyc);
    while (grant == null && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf(
             "tracker %0d of slice %0d (line %h) not granted within %0d cycles",
             admit.trk,
             admit.slice,
             admit.line,
             limit
             ));
        return;
      end
      env.wait_cycles(1);
      grant = watch.grant_of(admit.slice, admit.trk, admit.cyc);
    end
  endtask

  // Device port steps

  task set_stash_class(int cls);
    bit err;
    env.apb.write(REG_STASH_CLASS, cls, err);
    if (err) fail($sformatf("stash class %0d refused", cls));
    else begin
      stash_class = cls;
      env.sb.stash.set_stash_class(cls, env.cyc);
    end
  endtask

  // A burst of whole lines from a line-aligned address
  function kl_dev_burst dev_burst(bit write, int id, longint line, int lines, bit hint,
                                  bit full = 1);
    kl_dev_burst b;
    b = new();
    b.write = write;
    b.id = id;
    b.addr = line << 6;
    b.len = 2 * lines - 1;
    b.kind = AXI_INCR;
    b.size = 5;
    b.hint = hint;
    b.gap = 0;
    b.full_strobes = full;
    if (write) b.fill_payload();

    // A line whose strobes are all clear never reaches a slice
    if (write) foreach (b.wstrb[beat]) b.wstrb[beat][0] = 1'b1;
    return b;
  endfunction

  task send_tracked(kl_dev_burst b);
    env.dev.send(b);
    tracked.push_back(b);
  endtask

  // Record the cycle in which each tracked burst is answered
  task track_answers();
    forever begin
      env.wait_cycles(1);
      foreach (tracked[i])
      if (tracked[i].done && !tracked_done.exists(i)) tracked_done[i] = env.cyc;
    end
  endtask

  task wait_burst(kl_dev_burst b, int limit);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!b.done && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("device %s not answered after %0d cycles", b.describe(), limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_device_idle(int limit);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!env.dev.idle() && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("device still busy after %0d cycles", limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Every line of a device write without the hint entered the eviction
  // buffer after its grant, so memory saw its write after the grant
  function int check_writes_after_grants(int cls);
    int checked;
    checked = 0;
    foreach (watch.grants[i]) begin
      kl_mbw_grant g;
      kl_mbw_burst first;
      g = watch.grants[i];
      if (g.op != OP_DEV_WR) continue;
      checked++;
      if (g.cls != cls)
        fail($sformatf("device write of line %h charged to class %0d", g.line, g.cls));
      if (g.rd || !g.wr)
        fail($sformatf(
             "device write of line %h charged rd %0d wr %0d, expected one write line",
             g.line,
             g.rd,
             g.wr
             ));
      first = watch.first_burst(g.slice, g.line, 1, 0);
      if (first == null)
        fail($sformatf("device write of line %h granted at %0d never reached memory", g.line, g.cyc
             ));
      else if (first.cyc <= g.cyc)
        fail($sformatf(
             "device write of line %h reached memory at %0d, its grant came at %0d",
             g.line,
             first.cyc,
             g.cyc
             ));
    end
    return checked;
  endfunction

  function bit [63:0] word_of(bit [LINE_BITS-1:0] value, int word);
    return value[word*64+:64];
  endfunction
endclass

// Design review row 18, device side: a stream of device writes without the
// hint and a device read of the same stash class at RATE 0
class kl_test_mbw_dev_stream extends kl_test_mbw_directed_base;
  localparam int STASH_CLS = 3;
  localparam int QUOTA = 12;
  localparam int IDS = 10;
  localparam int LINES = 4;

  virtual task run(kl_env env);
    kl_dev_burst writes[$];
    kl_dev_burst read;
    longint read_line;
    longint sent;
    kl_mbw_admit admit;
    kl_mbw_grant grant;
    longint rd;
    longint wr;
    longint held;
    int checked;
    super.run(env);
    env.dev.enabled = 1;
    set_stash_class(STASH_CLS);
    set_quota(STASH_CLS, QUOTA);
    regulate(STASH_CLS, 0, 0);

    // Whole-line writes without the hint, lines not resident
    note($sformatf(
         "%0d IDs write %0d lines each without the hint, stash class %0d at RATE 0",
         IDS,
         LINES,
         STASH_CLS
         ));
    for (int id = 0; id < IDS; id++) begin
      kl_dev_burst b;
      b = dev_burst(1, id, fresh_page(), LINES, 0);
      env.dev.send(b);
      writes.push_back(b);
    end
    wait_grants(0, STASH_CLS, 3, 5000);
    wait_waiting(0, STASH_CLS, 4, 3000);

    // The read misses and asks behind the held writes
    read_line = fresh_page() + 5;
    read = dev_burst(0, 20, read_line, 1, 0);
    sent = env.cyc;
    note($sformatf(
         "device read of line %h with %0d write asks waiting",
         read_line,
         watch.waiting_of(
             0, STASH_CLS
         )
         ));
    env.dev.send(read);
    wait_admit_of(0, OP_DEV_RD, read_line, sent, admit);
    if (admit == null) return;
    if (admit.cls != STASH_CLS)
      fail($sformatf(
           "device read took a tracker of class %0d, the stash class is %0d", admit.cls, STASH_CLS
           ));
    wait_grant_of(admit, mbw_term(QUOTA, 0) + 200, grant);
    if (grant == null) return;
    note($sformatf(
         "read asked at %0d, granted at %0d behind %0d grants, %0d trackers of the class",
         grant.ask_cyc,
         grant.cyc,
         grant.ahead,
         grant.holders
         ));
    if (!grant.rd || grant.wr)
      fail($sformatf("device read charged rd %0d wr %0d", grant.rd, grant.wr));
    if (grant.ahead > QUOTA - 1)
      fail($sformatf(
           "the read waited behind %0d grants of its class, the quota is %0d", grant.ahead, QUOTA));
    if (grant.holders < 4)
      fail($sformatf(
           "the read met only %0d trackers of the stash class, the stream was not held",
           grant.holders
           ));
    if (grant.cyc - grant.ask_cyc > mbw_term(QUOTA, 0))
      fail($sformatf(
           "the read waited %0d cycles for its grant, bound %0d",
           grant.cyc - grant.ask_cyc,
           mbw_term(
               QUOTA, 0
           )
           ));
    wait_burst(read, 2000);

    // Report whether writes were still held when the read was answered
    if (watch.waiting_of(0, STASH_CLS) == 0)
      note("no write ask left waiting when the read was answered");
    void'(check_window(0, STASH_CLS, grant.ask_cyc, env.cyc, "stream and read"));

    // Release the class so that the rest of the stream drains
    unregulate(STASH_CLS);
    foreach (writes[i]) wait_burst(writes[i], 5000);
    wait_trackers_idle();
    checked = check_writes_after_grants(STASH_CLS);
    if (checked != IDS * LINES)
      fail($sformatf("%0d device write lines granted, expected %0d", checked, IDS * LINES));
    mbw_read(0, STASH_CLS, rd, wr, held);
    note($sformatf("stash class counters: rd %0d wr %0d held %0d", rd, wr, held));
    if (rd != 1) fail($sformatf("SREG_MBW_RD of the stash class is %0d, expected 1", rd));
    if (wr != IDS * LINES)
      fail($sformatf("SREG_MBW_WR of the stash class is %0d, expected %0d", wr, IDS * LINES));
    if (held == 0) fail("SREG_MBW_HELD of the stash class stayed 0 with asks held");
  endtask
endclass

// Design review row 18, victim side: class 0 fills evict class 1's dirty
// lines while a read of class 1 waits at RATE 0
class kl_test_mbw_victim_class extends kl_test_mbw_directed_base;
  localparam int DIRTY = 16;
  localparam int HELD = 4;

  virtual task run(kl_env env);
    longint dirty[$];
    longint fills[$];
    bit [LINE_BITS-1:0] value;
    longint rd0[2];
    longint wr0[2];
    longint held0[2];
    longint rd1[2];
    longint wr1[2];
    longint held1[2];
    longint line;
    longint sent;
    longint read_line;
    kl_mbw_admit admit;
    kl_mbw_grant grant;
    kl_mbw_grant previous;
    longint gap;
    longint allowed;
    int class1;
    int class0;
    super.run(env);

    // Class 1 owns a dirty line in way 0 of each set, and class 0 may use way 0 only
    set_way_mask(1, 'b1);
    set_way_mask(0, 'b1);
    for (int i = 0; i < DIRTY; i++) dirty.push_back(fresh_line(0, 8 + i));
    foreach (dirty[i]) env.cores[1].issue(REQ_RD_UNIQUE, dirty[i], 1);
    wait_core_idle(1, 5000);
    foreach (dirty[i]) begin
      env.cores[1].store(dirty[i]);
      env.cores[1].issue(REQ_WRITEBACK, dirty[i], 1);
    end
    wait_core_idle(1, 5000);
    wait_trackers_idle();
    note($sformatf("class 1 holds %0d dirty lines in way 0 of sets 8 to %0d", DIRTY, 8 + DIRTY - 1
         ));

    regulate(1, 0, 0);
    mbw_read(0, 0, rd0[0], wr0[0], held0[0]);
    mbw_read(0, 1, rd1[0], wr1[0], held1[0]);

    // Class 1 spends its balance, then class 0 streams fills over its lines
    sent = env.cyc;
    for (int i = 0; i < HELD; i++) env.cores[2].issue(REQ_RD_SHARED, fresh_line(0, 32 + i), 1);
    wait_grants(0, 1, 2, 1000);
    for (int i = 0; i < DIRTY; i++) begin
      line = fresh_line(0, 8 + i);
      fills.push_back(line);
      env.cores[0].issue(REQ_RD_SHARED, line, 0);
    end

    // The regulated read of class 1, sent while class 0's evictions run
    env.wait_cycles(20);
    read_line = fresh_line(0, 40);
    note($sformatf(
         "class 1 read of line %h, %0d asks of class 1 waiting", read_line, watch.waiting_of(0, 1)
         ));
    sent = env.cyc;
    env.cores[3].issue(REQ_RD_SHARED, read_line, 1);
    wait_admit_of(0, OP_RD_SHARED, read_line, sent, admit);
    if (admit == null) return;
    wait_grant_of(admit, mbw_term(QUOTA_RESET, 0) + 200, grant);
    if (grant == null) return;
    note($sformatf(
         "class 1 read asked at %0d, granted at %0d behind %0d grants of its class",
         grant.ask_cyc,
         grant.cyc,
         grant.ahead
         ));
    wait_idle(20000);

    // Class 1 is allowed again within 2 * 256 cycles of each charge, as
    // long as only its own lines are charged
    allowed  = 2 * 256 + 16;
    previous = null;
    class1   = 0;
    class0   = 0;
    foreach (watch.grants[i]) begin
      kl_mbw_grant g;
      g = watch.grants[i];
      if (g.cyc < sent - 100) continue;
      if (g.cls == 0) begin
        class0++;
        if (!g.rd || !g.wr)
          fail($sformatf(
               "class 0 fill of line %h charged rd %0d wr %0d, its victim is dirty",
               g.line,
               g.rd,
               g.wr
               ));
        continue;
      end
      if (g.cls != 1) continue;
      class1++;
      if (!g.rd || g.wr)
        fail($sformatf("class 1 read of line %h charged rd %0d wr %0d", g.line, g.rd, g.wr));
      if (previous != null && g.ask_cyc < previous.cyc) begin
        gap = g.cyc - previous.cyc;
        if (gap > allowed)
          fail($sformatf(
               "class 1 granted %0d cycles after its previous grant with an ask waiting, bound %0d",
               gap,
               allowed
               ));
      end
      previous = g;
    end
    if (class0 != DIRTY) fail($sformatf("%0d class 0 grants, expected %0d", class0, DIRTY));
    if (class1 != HELD + 1) fail($sformatf("%0d class 1 grants, expected %0d", class1, HELD + 1));
    if (grant.ahead > grant.holders - 1)
      fail($sformatf(
           "class 1 read waited behind %0d grants with %0d trackers", grant.ahead, grant.holders));

    // Class 0's victims are charged to class 0 alone
    mbw_read(0, 0, rd0[1], wr0[1], held0[1]);
    mbw_read(0, 1, rd1[1], wr1[1], held1[1]);
    note($sformatf(
         "class 0: rd +%0d wr +%0d held +%0d, class 1: rd +%0d wr +%0d held +%0d",
         rd0[1] - rd0[0],
         wr0[1] - wr0[0],
         held0[1] - held0[0],
         rd1[1] - rd1[0],
         wr1[1] - wr1[0],
         held1[1] - held1[0]
         ));
    if (wr1[1] != wr1[0])
      fail($sformatf(
           "SREG_MBW_WR(1) grew by %0d while class 0 evicted class 1's lines", wr1[1] - wr1[0]));
    if (wr0[1] - wr0[0] != DIRTY)
      fail($sformatf("SREG_MBW_WR(0) grew by %0d, expected %0d", wr0[1] - wr0[0], DIRTY));
    if (rd0[1] - rd0[0] != DIRTY)
      fail($sformatf("SREG_MBW_RD(0) grew by %0d, expected %0d", rd0[1] - rd0[0], DIRTY));
    if (rd1[1] - rd1[0] != HELD + 1)
      fail($sformatf("SREG_MBW_RD(1) grew by %0d, expected %0d", rd1[1] - rd1[0], HELD + 1));
    if (held0[1] != held0[0]) fail("SREG_MBW_HELD(0) counted with class 0 unregulated");
    if (held1[1] == held1[0]) fail("SREG_MBW_HELD(1) did not count with class 1 held");

    // Memory holds class 1's dirty data
    foreach (dirty[i]) expect_memory(dirty[i], env.sb.value_of(dirty[i]), "evicted class 1 line");
    set_way_mask(0, (1 << env.num_ways) - 1);
    set_way_mask(1, (1 << env.num_ways) - 1);
  endtask
endclass

// Design review row 19: the lone tracker of an unregulated class beside a
// class of 40 trackers held at RATE 0
class kl_test_mbw_lone_tracker extends kl_test_mbw_directed_base;
  localparam int HELD = 40;
  bit stop;
  int lone_misses;

  virtual task run(kl_env env);
    longint lines[$];
    longint start_cyc;
    longint limit;
    int distinct[int];
    int slices_done;
    super.run(env);
    set_quota(1, HELD);
    regulate(1, 0, 0);

    // The lone class 0 tracker starts first, so that it is tracker 0
    stop = 0;
    lone_misses = 0;
    start_cyc = env.cyc;
    fork
      lone_stream();
    join_none
    while (!env.hung && watch.admits.size() == 0) env.wait_cycles(1);
    env.wait_cycles(10);

    // Every slice gets 40 misses of class 1 from the other cores
    note($sformatf("%0d misses of class 1 per slice at RATE 0 beside one class 0 tracker", HELD));
    start_cyc = env.cyc;
    for (int s = 0; s < env.num_slices; s++)
      for (int i = 0; i < HELD; i++) begin
        int core;
        core = 1 + (s * HELD + i) % (env.num_cores - 1);
        env.cores[core].issue(REQ_RD_SHARED, fresh_line(s, i % 32), 1);
      end

    // Wait for every class 1 read
    limit = env.sb.own_bound + mbw_term(HELD, 0) + 1000;
    while (!env.hung && env.cyc - start_cyc < limit) begin
      slices_done = 0;
      for (int s = 0; s < env.num_slices; s++)
      if (watch.grants_in(s, 1, start_cyc, env.cyc + 1) >= HELD) slices_done++;
      if (slices_done == env.num_slices) break;
      env.wait_cycles(16);
    end
    for (int c = 1; c < env.num_cores; c++) wait_core_idle(c, 2000);
    stop = 1;
    wait_core_idle(0, 2000);
    wait_trackers_idle();

    // Every tracker of the held class was granted, and the lone one throughout
    for (int s = 0; s < env.num_slices; s++) begin
      int class0;
      distinct.delete();
      class0 = 0;
      foreach (watch.grants[i]) begin
        if (watch.grants[i].slice != s || watch.grants[i].cyc < start_cyc) continue;
        if (watch.grants[i].cls == 1) distinct[watch.grants[i].trk] = 1;
        if (watch.grants[i].cls == 0) class0++;
      end
      note($sformatf(
           "slice %0d: %0d class 1 trackers granted, %0d class 0 grants", s, distinct.num(), class0
           ));
      if (watch.grants_in(s, 1, start_cyc, env.cyc + 1) != HELD)
        fail($sformatf(
             "slice %0d granted class 1 %0d times, expected %0d",
             s,
             watch.grants_in(
                 s, 1, start_cyc, env.cyc + 1
             ),
             HELD
             ));
      if (distinct.num() != HELD)
        fail(
            $sformatf(
            "slice %0d granted %0d distinct class 1 trackers, expected %0d", s, distinct.num(), HELD
            ));
      void'(check_window(s, 1, start_cyc, env.cyc, "class 1 at RATE 0"));
    end
    if (lone_misses < 10)
      fail($sformatf("the lone tracker sent only %0d misses while class 1 was held", lone_misses));

    // Answers within the retirement bound of each class
    if (check_latency(
            1, start_cyc, env.sb.own_bound + mbw_term(HELD, 0), "held class"
        ) != HELD * env.num_slices)
      fail("not every class 1 read was answered");
    void'(check_latency(0, start_cyc, env.sb.own_bound, "lone tracker"));
  endtask

  // Class 0 misses one after the other, on every slice in turn
  task lone_stream();
    int slice;
    while (!stop && !env.hung) begin
      slice = lone_misses % env.num_slices;
      request(0, REQ_RD_SHARED, fresh_line(slice, 48 + (lone_misses / env.num_slices) % 16), 0);
      lone_misses++;
    end
  endtask
endclass

// Design review row 21: a held read of class 1 whose victim is class 0's
// line X, with X dirty, held M, held E and clean with no holder, and a
// re-read, a WRITEBACK or an EVICT of X racing the eviction
class kl_test_mbw_victim_release extends kl_test_mbw_directed_base;
  localparam int KIND_DIRTY = 0;
  localparam int KIND_MODIFIED = 1;
  localparam int KIND_EXCLUSIVE = 2;
  localparam int KIND_CLEAN = 3;
  localparam int AHEAD = 6;
  int case_index;
  int writebacks;
  int evicts;

  virtual task run(kl_env env);
    int offsets[4] = '{0, 2, 4, 8};
    super.run(env);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 48;
      env.mems[s].cfg.wr_latency = 48;
    end
    case_index = 0;
    writebacks = 0;
    evicts = 0;
    one_case(KIND_DIRTY, 0);
    one_case(KIND_DIRTY, 40);
    foreach (offsets[i]) one_case(KIND_MODIFIED, offsets[i]);
    foreach (offsets[i]) one_case(KIND_EXCLUSIVE, offsets[i]);
    one_case(KIND_CLEAN, 0);
    if (writebacks == 0) fail("no WRITEBACK of X reached the slice in any case");
    if (evicts == 0) fail("no EVICT of X reached the slice in any case");
  endtask

  function string kind_name(int kind);
    case (kind)
      KIND_DIRTY: return "dirty";
      KIND_MODIFIED: return "held M";
      KIND_EXCLUSIVE: return "held E";
      default: return "clean";
    endcase
  endfunction

  task one_case(int kind, int offset);
    longint x;
    longint y;
    int set;
    int way;
    int reader;
    longint sent;
    longint read_sent;
    longint answer_bound;
    longint race_bound;
    longint last_answer;
    kl_mbw_admit y_admit;
    kl_mbw_admit race_admit;
    kl_mbw_done reread;
    kl_mbw_done race;
    kl_mbw_grant y_grant;
    kl_mbw_burst y_read;
    set = 4 + case_index;
    x   = fresh_line(0, set);
    y   = fresh_line(0, set);
    case_index++;

    // Class 0's line X, by core 0
    request(0, (kind == KIND_DIRTY || kind == KIND_MODIFIED) ? REQ_RD_UNIQUE : REQ_RD_SHARED, x, 0);
    way = fill_way(x);
    if (way < 0) return;
    if (kind == KIND_DIRTY || kind == KIND_MODIFIED) env.cores[0].store(x);
    if (kind == KIND_DIRTY) request(0, REQ_WRITEBACK, x, 0);
    if (kind == KIND_CLEAN) request(0, REQ_EVICT, x, 0);
    wait_trackers_idle();

    // Class 1 may use X's way alone. Core 2 holds E lines of the class in
    // that way of other sets, so each ask ahead of Y charges two lines and
    // the class is allowed only every 512 cycles. Y is sent right after a
    // grant, so it waits at least that long.
    set_way_mask(1, 1 << way);
    for (int i = 0; i < AHEAD; i++) env.cores[2].issue(REQ_RD_SHARED, fresh_line(0, 32 + i), 1);
    wait_core_idle(2, 5000);
    regulate(1, 0, 0);
    for (int i = 0; i < AHEAD; i++) env.cores[2].issue(REQ_RD_SHARED, fresh_line(0, 32 + i), 1);
    wait_grants(0, 1, watch.grants_in(0, 1, 0, env.cyc + 1) + 2, 2000);
    note($sformatf(
         "case %0d: X %h %s in way %0d, class 1 read of Y %h, race at %0d cycles, %0d asks waiting",
         case_index,
         x,
         kind_name(
             kind
         ),
         way,
         y,
         offset,
         watch.waiting_of(
             0, 1
         )
         ));
    sent = env.cyc;
    env.cores[1].issue(REQ_RD_SHARED, y, 1);
    if (kind == KIND_MODIFIED || kind == KIND_EXCLUSIVE) begin
      env.wait_cycles(offset);
      env.cores[0].issue((kind == KIND_MODIFIED) ? REQ_WRITEBACK : REQ_EVICT, x, 0);
    end
    wait_admit_of(0, OP_RD_SHARED, y, sent, y_admit);
    if (y_admit == null) return;

    // A racing request that owns X's way first leaves Y without a way, and
    // Y looks up again once it retires
    while (!env.hung && y_admit.res_kind != KIND_MISS && env.cyc - y_admit.cyc < 2000)
      env.wait_cycles(1);
    if (y_admit.res_kind != KIND_MISS || !y_admit.vic_valid || y_admit.vic_line != x) begin
      fail($sformatf(
           "Y's lookup gave result %0d with victim %h, not a miss evicting X",
           y_admit.res_kind,
           y_admit.vic_line
           ));
      unregulate(1);
      wait_idle(5000);
      return;
    end

    // Re-read X from class 0 while Y waits
    if (kind == KIND_DIRTY) env.wait_cycles(offset);
    reader = (kind == KIND_DIRTY || kind == KIND_CLEAN) ? 0 : 3;
    read_sent = env.cyc;
    env.cores[reader].issue(REQ_RD_SHARED, x, 0);

    // Each answer within a miss lifetime
    answer_bound = 200 + env.mems[0].cfg.rd_latency + env.mems[0].cfg.wr_latency;
    race_bound   = 200 + env.mems[0].cfg.rd_latency;
    wait_core_idle(reader, 4 * answer_bound);
    wait_core_idle(0, 4 * answer_bound);
    reread = watch.done_of(reader, x, REQ_RD_SHARED, read_sent);
    last_answer = -1;
    if (reread == null) fail($sformatf("the re-read of X %h was not answered", x));
    else begin
      last_answer = reread.done;
      note($sformatf("re-read of X answered after %0d cycles", reread.done - reread.sent));
      if (reread.done - reread.sent > answer_bound)
        fail($sformatf(
             "%s X: re-read answered after %0d cycles, bound %0d",
             kind_name(
                 kind
             ),
             reread.done - reread.sent,
             answer_bound
             ));
    end
    if (kind == KIND_MODIFIED) begin
      race = watch.done_of(0, x, REQ_WRITEBACK, sent);
      if (race != null) begin
        writebacks++;
        if (race.done > last_answer) last_answer = race.done;
        note($sformatf("WRITEBACK of X answered after %0d cycles", race.done - race.sent));
        if (race.done - race.sent > race_bound)
          fail($sformatf(
               "WRITEBACK of X answered after %0d cycles, bound %0d",
               race.done - race.sent,
               race_bound
               ));
      end else note("the snoop took X before the WRITEBACK left core 0");
    end
    if (kind == KIND_EXCLUSIVE) begin
      race_admit = watch.find_admit(0, OP_EVICT, x, sent);
      if (race_admit != null) begin
        evicts++;
        while (race_admit.retired < 0 && !env.hung && env.cyc - race_admit.cyc <= 4 * race_bound)
        env.wait_cycles(1);
        note($sformatf(
             "EVICT of X retired %0d cycles after its lookup", race_admit.retired - race_admit.cyc
             ));
        if (race_admit.retired < 0 || race_admit.retired - race_admit.cyc > race_bound)
          fail($sformatf("EVICT of X not retired within %0d cycles of its lookup", race_bound));
        if (race_admit.retired > last_answer) last_answer = race_admit.retired;
      end else note("the snoop took X before the EVICT left core 0");
    end

    // Y was still waiting through all of it
    y_grant = watch.grant_of(0, y_admit.trk, y_admit.cyc);
    y_read  = watch.first_burst(0, y, 0, sent);
    note($sformatf(
         "Y asked at %0d and was %s",
         y_admit.cyc + 3,
         (y_grant == null) ? "still waiting" : $sformatf(
             "granted at %0d", y_grant.cyc
         )
         ));
    if (y_grant != null && y_grant.cyc <= last_answer)
      fail($sformatf(
           "Y was granted at %0d, before the last answer for X at %0d, so the case was not reached",
           y_grant.cyc,
           last_answer
           ));
    if (y_read != null && y_read.cyc <= last_answer)
      fail(
          $sformatf(
          "Y's memory read at %0d came before the last answer for X at %0d", y_read.cyc, last_answer
          ));

    // Release class 1 and let Y finish, its data checked by the model
    unregulate(1);
    wait_idle(5000);
    set_way_mask(1, (1 << env.num_ways) - 1);
    if (env.cores[1].get_state(y) != LINE_E)
      fail($sformatf("core 1 holds Y in %s", env.cores[1].get_state(y).name()));
  endtask
endclass

// EN set and cleared with asks held
class kl_test_mbw_enable extends kl_test_mbw_directed_base;
  localparam int COUNT = 12;
  localparam int BURST = 3;
  int set_cursor;

  virtual task run(kl_env env);
    longint held[8];
    longint held_after[8];
    longint held_later[8];
    longint rd;
    longint wr;
    longint phase;
    longint cleared;
    longint read_cyc[8];
    int remaining[8];
    super.run(env);
    set_cursor = 0;

    // Set with nothing waiting: a full balance
    regulate(1, 0, BURST);
    phase = env.cyc;
    send_misses(COUNT);
    env.wait_cycles(300);
    for (int s = 0; s < env.num_slices; s++) check_full_balance(s, phase, "EN set while idle");
    for (int s = 0; s < env.num_slices; s++) begin
      mbw_read(s, 1, rd, wr, held[s]);
      read_cyc[s] = env.cyc;
      if (held[s] < 200) fail($sformatf("slice %0d counted %0d held cycles in 300", s, held[s]));
    end

    // Clear with asks held: all of them go at once
    for (int s = 0; s < env.num_slices; s++) begin
      remaining[s] = COUNT - watch.grants_in(s, 1, phase, env.cyc + 1);
      if (remaining[s] < 4) fail($sformatf("slice %0d holds only %0d asks", s, remaining[s]));
    end
    unregulate(1);
    cleared = env.cyc;
    env.wait_cycles(COUNT + 20);
    for (int s = 0; s < env.num_slices; s++) begin
      int late;
      late = watch.grants_in(s, 1, cleared + COUNT + 8, env.cyc + 1);
      note($sformatf(
           "slice %0d: %0d held asks released, %0d granted within %0d cycles of EN clear",
           s,
           remaining[s],
           watch.grants_in(
               s, 1, cleared - 4, cleared + COUNT + 8
           ),
           COUNT + 8
           ));
      if (watch.grants_in(s, 1, phase, env.cyc + 1) != COUNT || late != 0)
        fail($sformatf("slice %0d did not grant its held asks at once after EN clear", s));
    end
    wait_idle(5000);
    for (int s = 0; s < env.num_slices; s++) mbw_read(s, 1, rd, wr, held_after[s]);
    env.wait_cycles(100);
    for (int s = 0; s < env.num_slices; s++) begin
      mbw_read(s, 1, rd, wr, held_later[s]);
      if (held_later[s] != held_after[s])
        fail($sformatf(
             "slice %0d SREG_MBW_HELD(1) grew from %0d to %0d with EN clear",
             s,
             held_after[s],
             held_later[s]
             ));
      if (held_after[s] - held[s] > cleared - read_cyc[s] + 8)
        fail($sformatf(
             "slice %0d counted %0d held cycles from its read to EN clear, %0d cycles apart",
             s,
             held_after[s] - held[s],
             cleared - read_cyc[s]
             ));
    end

    // Set again after the class was unregulated: the balance is full again
    regulate(1, 0, BURST);
    phase = env.cyc;
    send_misses(COUNT);
    env.wait_cycles(300);
    for (int s = 0; s < env.num_slices; s++) check_full_balance(s, phase, "EN set again");
    unregulate(1);
    wait_idle(5000);

    // Set in the middle of a stream of asks
    mbw_set(1, 0, 0, 1);
    rate_of[1] = 0;
    burst_of[1] = 1;
    phase = env.cyc;
    send_misses(3 * COUNT);
    wait_grants(0, 1, 4, 1000);
    regulate(1, 0, 1);
    cleared = env.cyc;
    env.wait_cycles(400);
    for (int s = 0; s < env.num_slices; s++) begin
      longint lines;
      lines = check_window(s, 1, cleared + 2, cleared + 102, "EN set mid-stream, 100 cycles");
      lines = check_window(s, 1, cleared + 2, cleared + 402, "EN set mid-stream, 400 cycles");
      if (watch.grants_in(s, 1, phase, cleared + 402) == 3 * COUNT)
        fail($sformatf("slice %0d granted every ask, the stream was not held", s));
    end
    unregulate(1);
    wait_idle(5000);
  endtask

  // COUNT misses of class 1 per slice from every core but core 0
  task send_misses(int count);
    for (int s = 0; s < env.num_slices; s++)
      for (int i = 0; i < count; i++) begin
        int core;
        core = 1 + (s * count + i) % (env.num_cores - 1);
        env.cores[core].issue(REQ_RD_SHARED, fresh_line(s, (set_cursor + i) % env.num_sets), 1);
      end
    set_cursor += count;
  endtask

  // The first BURST + 1 asks go at once, then the class is held
  function void check_full_balance(int slice, longint from, string what);
    int granted;
    granted = 0;
    foreach (watch.grants[i]) begin
      kl_mbw_grant g;
      g = watch.grants[i];
      if (g.slice != slice || g.cls != 1 || g.cyc < from) continue;
      granted++;
      if (granted <= BURST + 1 && g.cyc - g.ask_cyc > 6)
        fail($sformatf(
             "%s: slice %0d held ask %0d of the full balance for %0d cycles",
             what,
             slice,
             granted,
             g.cyc - g.ask_cyc
             ));
    end
    note($sformatf("%s: slice %0d granted %0d asks of %0d", what, slice, granted, COUNT));
    if (granted < BURST + 1)
      fail($sformatf(
           "%s: slice %0d granted %0d asks, a full balance takes %0d",
           what,
           slice,
           granted,
           BURST + 1
           ));
    void'(check_window(slice, 1, from, env.cyc, what));
  endfunction
endclass

// RATE lowered and raised and BURST shrunk while a class streams misses
class kl_test_mbw_rate_change extends kl_test_mbw_directed_base;
  localparam int WINDOW = 2000;
  bit stop;
  int issued;

  virtual task run(kl_env env);
    longint lines;
    super.run(env);

    // New trackers join the class during every wait
    watch.check_order = 0;
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 64;
    foreach (env.cores[c]) env.cores[c].cfg.drop_after_read = 1;
    regulate(1, 63, 3);
    start_streams();
    env.wait_cycles(300);
    measure(WINDOW, "RATE 63 BURST 3");

    // Lower, then raise the rate
    regulate(1, 7, 3);
    measure(WINDOW, "RATE lowered to 7");
    regulate(1, 47, 3);
    measure(WINDOW, "RATE raised to 47");

    // Shrink BURST while streaming
    regulate(1, 47, 0);
    measure(WINDOW / 2, "BURST shrunk to 0 while streaming");

    // Shrink BURST over a full balance: the next burst of grants is clamped
    stop_streams();
    regulate(1, 47, 63);
    env.wait_cycles(64 * 256 / 48 + 50);
    regulate(1, 47, 1);
    start_streams();
    env.wait_cycles(150);
    lines =
        check_window(0, 1, env.cyc - 150, env.cyc, "BURST shrunk from 63 to 1 over a full balance");
    if (lines == 0) fail("no grant after the streams restarted");
    stop_streams();
    unregulate(1);
  endtask

  // Lines per cycle over a window that starts when the settings are used
  task measure(int length, string what);
    longint from;
    longint upto;
    longint lines;
    longint covered;
    longint floor_lines;
    longint rd;
    longint wr;
    longint held[2];
    mbw_read(0, 1, rd, wr, held[0]);
    env.wait_cycles(2);
    from = env.cyc;
    covered = watch.wait_cycles_of(0, 1);
    env.wait_cycles(length);
    upto = env.cyc;
    covered = watch.wait_cycles_of(0, 1) - covered;
    mbw_read(0, 1, rd, wr, held[1]);
    lines = check_window(0, 1, from, upto, what);
    note($sformatf(
         "%s: %0.4f lines per cycle, setting %0.4f, asks waiting in %0d of %0d cycles, %0d held cycles counted",
         what,
         real'(lines) / real'(upto - from),
         real'(rate_of[1] + 1) / 256.0,
         covered,
         upto - from,
         held[1] - held[0]
         ));

    // With asks waiting throughout, the class takes its whole refill
    if (covered < (upto - from) * 95 / 100) begin
      fail($sformatf(
           "%s: asks waited in only %0d of %0d cycles, the stream did not saturate the class",
           what,
           covered,
           upto - from
           ));
      return;
    end
    floor_lines = ((covered) * (rate_of[1] + 1)) / 256 - burst_of[1] - 4;
    if (lines < floor_lines)
      fail(
          $sformatf(
          "%s: %0d lines charged, at least %0d expected with asks waiting", what, lines, floor_lines
          ));
    if (held[1] - held[0] == 0) fail($sformatf("%s: no held cycle counted", what));
  endtask

  task start_streams();
    stop = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int core = c;
      fork
        stream(core);
      join_none
    end
  endtask

  task stop_streams();
    stop = 1;
    foreach (env.cores[c]) wait_core_idle(c, 20000);
    wait_trackers_idle();
  endtask

  // Keep 16 misses of class 1 outstanding from one core
  task stream(int core);
    while (!stop && !env.hung) begin
      if (env.cores[core].outstanding() + env.cores[core].directed_q.size() < 16) begin
        issued++;
        env.cores[core].issue(REQ_RD_SHARED, fresh_line(
                              issued % env.num_slices, (issued / env.num_slices) % env.num_sets),
                              1);
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// The smallest rate with the class's whole quota held
class kl_test_mbw_slowest extends kl_test_mbw_directed_base;
  virtual task run(kl_env env);
    int quota;
    longint start_cyc;
    longint bound;
    longint first_grant;
    longint last_done;
    longint rd;
    longint wr;
    longint held;
    super.run(env);
    quota = QUOTA_RESET;
    regulate(1, 0, 0);
    bound = env.sb.own_bound + mbw_term(quota, 0);
    env.watchdog_limit = bound;
    note($sformatf(
         "%0d misses of class 1 per slice at RATE 0 BURST 0, bound %0d cycles each", quota, bound));

    start_cyc = env.cyc;
    for (int s = 0; s < env.num_slices; s++)
      for (int i = 0; i < quota; i++) begin
        int core;
        core = (s * quota + i) % env.num_cores;
        env.cores[core].issue(REQ_RD_SHARED, fresh_line(s, i % env.num_sets), 1);
      end
    for (int c = 0; c < env.num_cores; c++) wait_core_idle(c, bound + 1000);
    wait_trackers_idle();

    // Everything finished in time, and no faster than the rate allows
    if (check_latency(1, start_cyc, bound, "RATE 0") != quota * env.num_slices)
      fail("not every read of the class was answered");
    last_done = 0;
    foreach (watch.done[i]) if (watch.done[i].done > last_done) last_done = watch.done[i].done;
    for (int s = 0; s < env.num_slices; s++) begin
      first_grant = -1;
      foreach (watch.grants[i])
      if (watch.grants[i].slice == s && first_grant < 0) first_grant = watch.grants[i].cyc;
      void'(check_window(s, 1, start_cyc, env.cyc, "RATE 0"));
      if (watch.grants_in(s, 1, start_cyc, env.cyc) != quota)
        fail($sformatf(
             "slice %0d granted class 1 %0d times, expected %0d",
             s,
             watch.grants_in(
                 s, 1, start_cyc, env.cyc
             ),
             quota
             ));
      mbw_read(s, 1, rd, wr, held);
      note($sformatf(
           "slice %0d: rd %0d wr %0d held %0d, grants from %0d to %0d",
           s,
           rd,
           wr,
           held,
           first_grant,
           last_done
           ));
      if (rd != quota || wr != 0)
        fail($sformatf("slice %0d counted rd %0d wr %0d, expected %0d and 0", s, rd, wr, quota));
      if (held < (quota - 4) * 200)
        fail($sformatf("slice %0d counted only %0d held cycles", s, held));
    end
    if (last_done - start_cyc < (quota - 3) * 256)
      fail($sformatf(
           "%0d reads finished in %0d cycles, faster than RATE 0 allows",
           quota,
           last_done - start_cyc
           ));
    unregulate(1);
  endtask
endclass

// The stash class regulated: write order, BRESP and writes without the
// hint held ahead of the eviction buffer
class kl_test_mbw_stash_order extends kl_test_mbw_directed_base;
  localparam int STASH_CLS = 2;
  localparam int IDS = 4;
  localparam int BURSTS = 3;
  localparam int LINES = 4;

  virtual task run(kl_env env);
    kl_dev_burst unhinted[$];
    kl_dev_burst hinted[$];
    kl_dev_burst partial;
    kl_dev_burst reads[$];
    int unhinted_index[$];
    longint start_cyc;
    int checked;
    longint rd_total;
    longint wr_total;
    longint rd;
    longint wr;
    longint held;
    super.run(env);
    env.dev.enabled   = 1;
    watch.check_order = 0;
    set_stash_class(STASH_CLS);
    regulate(STASH_CLS, 7, 1);
    fork
      track_answers();
    join_none

    start_cyc = env.cyc;
    note($sformatf(
         "stash class %0d at RATE 7: %0d IDs of unhinted bursts, hinted and partial writes, reads",
         STASH_CLS,
         IDS
         ));
    for (int n = 0; n < BURSTS; n++)
      for (int id = 0; id < IDS; id++) begin
        kl_dev_burst b;
        b = dev_burst(1, id, fresh_page(), LINES, 0, (n + id) % 2);
        unhinted_index.push_back(tracked.size());
        unhinted.push_back(b);
        send_tracked(b);
      end
    for (int i = 0; i < 2; i++) begin
      kl_dev_burst b;
      b = dev_burst(1, IDS + i, fresh_page(), 2, 1);
      hinted.push_back(b);
      send_tracked(b);
    end
    partial = dev_burst(1, IDS + 2, fresh_page(), 1, 1, 0);
    partial.wstrb[0][0] = 1'b0;
    send_tracked(partial);
    for (int i = 0; i < 3; i++) begin
      kl_dev_burst b;
      b = dev_burst(0, IDS + 3 + i, fresh_page(), 1, 0);
      reads.push_back(b);
      send_tracked(b);
    end
    wait_device_idle(20000);
    wait_trackers_idle();
    env.wait_cycles(2);

    // Unhinted lines reach memory after their grants, and BRESP after the
    // grants of all their lines
    checked = check_writes_after_grants(STASH_CLS);
    if (checked != IDS * BURSTS * LINES)
      fail($sformatf(
           "%0d unhinted device write lines granted, expected %0d", checked, IDS * BURSTS * LINES));
    foreach (unhinted[i]) check_burst_after_grants(unhinted[i], unhinted_index[i]);

    // Lines of one ID are granted in the order of their bursts and beats
    for (int id = 0; id < IDS; id++) begin
      longint previous;
      previous = -1;
      foreach (unhinted[i]) begin
        if (unhinted[i].id != id) continue;
        for (int l = 0; l < LINES; l++) begin
          kl_mbw_grant g;
          g = grant_of_line(OP_DEV_WR, (unhinted[i].addr >> 6) + l);
          if (g == null) continue;
          if (g.cyc <= previous)
            fail($sformatf(
                 "ID %0d: line %h granted at %0d, not after the line before it at %0d",
                 id,
                 g.line,
                 g.cyc,
                 previous
                 ));
          previous = g.cyc;
        end
      end
    end

    // Hinted whole-line writes over invalid ways make no ask, the partial
    // write and the reads each charge one read line
    foreach (watch.grants[i]) begin
      kl_mbw_grant g;
      g = watch.grants[i];
      if (g.op == OP_STASH_WR && g.wr)
        fail($sformatf("hinted write of line %h over an invalid way was charged a write", g.line));
      if ((g.op == OP_STASH_WR || g.op == OP_DEV_RD) && (!g.rd || g.wr))
        fail($sformatf(
             "op %0d of line %h charged rd %0d wr %0d, expected one read line",
             g.op,
             g.line,
             g.rd,
             g.wr
             ));
    end
    foreach (watch.admits[i])
      if ((watch.admits[i].op == OP_DEV_RD || watch.admits[i].op == OP_DEV_WR ||
         watch.admits[i].op == OP_STASH_WR) && watch.admits[i].cls != STASH_CLS)
        fail($sformatf(
             "device op %0d of line %h took a tracker of class %0d, the stash class is %0d",
             watch.admits[i].op,
             watch.admits[i].line,
             watch.admits[i].cls,
             STASH_CLS
             ));

    // Counters and the rate of every slice
    rd_total = 0;
    wr_total = 0;
    for (int s = 0; s < env.num_slices; s++) begin
      void'(check_window(s, STASH_CLS, start_cyc, env.cyc, "stash class at RATE 7"));
      mbw_read(s, STASH_CLS, rd, wr, held);
      rd_total += rd;
      wr_total += wr;
    end
    note($sformatf("stash class charged %0d read and %0d write lines", rd_total, wr_total));
    if (rd_total != 1 + reads.size())
      fail($sformatf("%0d read lines charged, expected %0d", rd_total, 1 + reads.size()));
    if (wr_total != IDS * BURSTS * LINES)
      fail($sformatf("%0d write lines charged, expected %0d", wr_total, IDS * BURSTS * LINES));
    unregulate(STASH_CLS);
  endtask

  function kl_mbw_grant grant_of_line(int op, longint line);
    foreach (watch.grants[i])
    if (watch.grants[i].op == op && watch.grants[i].line == line) return watch.grants[i];
    return null;
  endfunction

  function void check_burst_after_grants(kl_dev_burst b, int index);
    longint last;
    last = -1;
    for (int l = 0; l <= b.len / 2; l++) begin
      kl_mbw_grant g;
      g = grant_of_line(OP_DEV_WR, (b.addr >> 6) + l);
      if (g == null) fail($sformatf("line %h of %s has no grant", (b.addr >> 6) + l, b.describe()));
      else if (g.cyc > last) last = g.cyc;
    end
    if (!tracked_done.exists(index)) fail($sformatf("%s has no BRESP", b.describe()));
    else if (tracked_done[index] <= last)
      fail($sformatf(
           "BRESP of %s at %0d, the last grant of its lines at %0d",
           b.describe(),
           tracked_done[index],
           last
           ));
  endfunction
endclass

// Atomics of a regulated class that miss, and atomics looked up again
// after an uncorrectable word in a clean line
class kl_test_mbw_atomic extends kl_test_mbw_directed_base;
  localparam int CLS = 2;

  virtual task run(kl_env env);
    longint rd[2];
    longint wr[2];
    longint held[2];
    longint lines[$];
    longint dirty[$];
    bit [LINE_BITS-1:0] value;
    bit [63:0] old_value;
    bit err;
    int granted;
    int with_victim;
    super.run(env);
    foreach (env.cores[c]) begin
      env.cores[c].cfg.at_delay_pct = 0;
      env.cores[c].cfg.at_hold = 0;
    end

    // Dirty lines of class 0 in way 0 of half the sets
    set_way_mask(0, 'b1);
    for (int i = 0; i < 4; i++) begin
      dirty.push_back(fresh_line(0, 20 + i));
      make_dirty(0, dirty[i], 0, value);
    end
    set_way_mask(0, (1 << env.num_ways) - 1);
    wait_trackers_idle();

    // Eight atomics of the class miss into way 0
    set_way_mask(CLS, 'b1);
    regulate(CLS, 15, 0);
    mbw_read(0, CLS, rd[0], wr[0], held[0]);
    for (int i = 0; i < 8; i++) begin
      lines.push_back(fresh_line(0, 20 + i));
      env.cores[i%env.num_cores].issue_atomic(lines[i], AT_ADD, 3, 8, 64'h1, 0, CLS);
    end
    foreach (env.cores[c]) wait_core_idle(c, 5000);
    wait_trackers_idle();
    mbw_read(0, CLS, rd[1], wr[1], held[1]);
    note($sformatf(
         "atomics: rd +%0d wr +%0d held +%0d", rd[1] - rd[0], wr[1] - wr[0], held[1] - held[0]));
    if (rd[1] - rd[0] != 8)
      fail($sformatf("%0d read lines charged for 8 atomic misses", rd[1] - rd[0]));
    if (wr[1] - wr[0] != 4)
      fail($sformatf("%0d write lines charged for 4 dirty victims", wr[1] - wr[0]));
    if (held[1] == held[0]) fail("the atomics were never held");
    granted = 0;
    with_victim = 0;
    foreach (watch.grants[i]) begin
      if (watch.grants[i].op != OP_ATOMIC) continue;
      granted++;
      if (watch.grants[i].wr) with_victim++;
      if (!watch.grants[i].rd)
        fail($sformatf("atomic of line %h granted without a read line", watch.grants[i].line));
    end
    if (granted != 8 || with_victim != 4)
      fail($sformatf("%0d atomic grants, %0d with a victim, expected 8 and 4", granted, with_victim
           ));
    foreach (lines[i]) begin
      if (!env.cores[i%env.num_cores].last_atomic(lines[i], old_value, err) || err)
        fail($sformatf("atomic of line %h did not complete without error", lines[i]));
      else if (old_value != word_of(kl_mem_init(lines[i]), 1))
        fail($sformatf(
             "atomic of line %h returned %h, memory holds %h",
             lines[i],
             old_value,
             word_of(
                 kl_mem_init(lines[i]), 1
             )
             ));
    end
    void'(check_window(0, CLS, 0, env.cyc, "atomics at RATE 15"));
    set_way_mask(CLS, (1 << env.num_ways) - 1);

    refetch_case(30, 0);
    refetch_case(31, 1);
    unregulate(CLS);
  endtask

  // The class reads a line whose fill gets an uncorrectable word, then an
  // atomic of the class hits it, drops it and misses: the line is read
  // and charged twice. A stuck word fails the re-run, which asks once.
  task refetch_case(int set, bit stuck);
    longint line;
    int way;
    int word;
    int bits[$];
    longint rd[2];
    longint wr[2];
    longint held[2];
    bit [63:0] old_value;
    bit err;
    longint sent;
    kl_mbw_admit admit;
    int grants;
    line = fresh_line(0, set);
    mbw_read(0, CLS, rd[0], wr[0], held[0]);
    pick_bits(2, word, bits);
    injector.arm(set, -1, word, bits);
    request(1, REQ_RD_SHARED, line, CLS);
    way = fill_way(line);
    wait_trackers_idle();
    if (!injector.fired || injector.fired_way != way) begin
      fail($sformatf("the fill of line %h never reached the array in way %0d", line, way));
      return;
    end
    env.sb.poison_array_word(line, word);
    note($sformatf(
         "line %h: word %0d uncorrectable in a clean line%s, atomic of class %0d",
         line,
         word,
         stuck ? ", stuck" : "",
         CLS
         ));
    if (stuck) begin
      injector.arm(set, way, word, bits);
      env.sb.stuck[line] = 1;
    end
    sent = env.cyc;
    env.cores[0].issue_atomic(line, AT_ADD, 3, 8 * ((word + 1) % 8), 64'h5, 0, CLS);
    env.wait_cycles(1);
    wait_core_idle(0, 5000);
    wait_trackers_idle();
    if (stuck) env.sb.stuck.delete(line);
    if (!env.cores[0].last_atomic(line, old_value, err)) fail("no DATA_AT for the atomic");
    else if (err != stuck) fail($sformatf("atomic error flag %0d, expected %0d", err, stuck));
    else if (!stuck && old_value != word_of(kl_mem_init(line), (word + 1) % 8))
      fail($sformatf(
           "atomic returned %h, memory holds %h",
           old_value,
           word_of(
               kl_mem_init(line), (word + 1) % 8
           )
           ));

    // One grant of the atomic, for its re-run, and two reads of the line
    admit = watch.find_admit(0, OP_ATOMIC, line, sent);
    if (admit == null) fail("no lookup of the atomic");
    else begin
      grants = watch.grants_of_tracker(0, admit.trk, admit.cyc,
                                       admit.retired < 0 ? env.cyc + 1 : admit.retired + 1);
      if (grants != 1) fail($sformatf("the atomic was granted %0d times, expected once", grants));
    end
    if (watch.bursts_of(0, line, 0) != 2)
      fail($sformatf("memory read line %h %0d times, expected 2", line, watch.bursts_of(0, line, 0)
           ));
    mbw_read(0, CLS, rd[1], wr[1], held[1]);
    note($sformatf("line %h: rd +%0d wr +%0d", line, rd[1] - rd[0], wr[1] - wr[0]));
    if (rd[1] - rd[0] != 2)
      fail($sformatf("%0d read lines charged for the fill and the re-run, expected 2", rd[1] - rd[0]
           ));
    if (wr[1] != wr[0]) fail($sformatf("%0d write lines charged with no victim", wr[1] - wr[0]));
  endtask
endclass

// A range flush meeting held reads of the same lines and sets
class kl_test_mbw_flush extends kl_test_mbw_directed_base;
  localparam int HELD = 6;

  virtual task run(kl_env env);
    longint tag;
    longint reads[$];
    longint dirty[$];
    bit [LINE_BITS-1:0] values[$];
    bit [LINE_BITS-1:0] value;
    longint first;
    longint last;
    longint started;
    longint last_grant;
    longint sent;
    bit ok;
    kl_mbw_admit admit;
    kl_mbw_grant grant;
    super.run(env);
    tag = 'h7000;

    // Dirty lines of class 0 in the sets of the reads
    for (int i = 0; i < HELD; i++) begin
      dirty.push_back(env.amap.make_line(0, 10 + i, tag));
      make_dirty(0, dirty[i], 0, value);
      values.push_back(value);
      reads.push_back(env.amap.make_line(0, 10 + i, tag + 1));
    end
    wait_trackers_idle();

    // Both classes spend their balance at RATE 0
    regulate(0, 0, 0);
    regulate(1, 0, 0);
    for (int i = 0; i < 2; i++) begin
      env.cores[2].issue(REQ_RD_SHARED, fresh_line(0, 40 + i), 0);
      env.cores[3].issue(REQ_RD_SHARED, fresh_line(0, 44 + i), 1);
    end
    wait_grants(0, 0, 2, 1000);
    wait_grants(0, 1, 2, 1000);

    // Held reads of class 1
    sent = env.cyc;
    foreach (reads[i]) env.cores[1+i%2].issue(REQ_RD_SHARED, reads[i], 1);
    wait_waiting(0, 1, HELD, 2000);

    // Flush the range that holds the reads' lines and the dirty lines
    first = env.amap.make_line(0, 10, tag);
    last  = env.amap.make_line(0, 10 + HELD - 1, tag + 1);
    note($sformatf(
         "range clean and invalidate %h to %h with %0d reads held",
         first,
         last,
         watch.waiting_of(
             0, 1
         )
         ));
    started = env.cyc;
    seq.start(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, first, last, ok);
    if (!ok) return;

    seq.wait_done(HELD * 2 * 256 + 20000);
    wait_idle(5000);

    // Each dirty line written once by the flush, with no grant for it
    foreach (dirty[i]) begin
      kl_mbw_burst write;
      write = watch.first_burst(0, dirty[i], 1, started);
      if (write == null) fail($sformatf("the flush never wrote dirty line %h", dirty[i]));
      else
        note($sformatf(
             "dirty line %h written %0d cycles after the start", dirty[i], write.cyc - started));
    end

    // The flush finished after the held reads it met
    last_grant = -1;
    foreach (reads[i]) begin
      admit = watch.find_admit(0, OP_RD_SHARED, reads[i], sent);
      if (admit == null) begin
        fail($sformatf("no lookup of the read of line %h", reads[i]));
        continue;
      end
      grant = watch.grant_of(0, admit.trk, admit.cyc);
      if (grant == null) fail($sformatf("the read of line %h was never granted", reads[i]));
      else if (grant.cyc > last_grant) last_grant = grant.cyc;
    end
    note($sformatf("flush done at %0d, last held read granted at %0d", seq.done_cyc, last_grant));
    if (seq.done_cyc >= 0 && seq.done_cyc < last_grant)
      fail("the flush completed before the held reads of its lines");

    // No maintenance tracker asked
    foreach (watch.grants[i])
      if (watch.grants[i].trk >= TRK_SNP_BASE)
        fail($sformatf("maintenance tracker %0d was granted", watch.grants[i].trk));

    // Memory holds the dirty data, and the reads' lines are gone from the cores
    foreach (dirty[i]) expect_memory(dirty[i], values[i], "flushed dirty line");
    foreach (reads[i]) expect_state(1 + i % 2, reads[i], LINE_I);
    unregulate(0);
    unregulate(1);
  endtask
endclass

// Reset with asks held, then an APB access and a core request right after
class kl_test_mbw_reset extends kl_test_mbw_directed_base;
  virtual task run(kl_env env);
    bit [31:0] value;
    longint reset_end;
    longint rd;
    longint wr;
    longint held;
    longint line;
    longint sent;
    kl_mbw_admit admit;
    kl_mbw_grant grant;
    super.run(env);

    // Reset with held asks, then read REG_MBW in the first cycle
    held_traffic();
    env.reset();
    forget_settings();
    reset_end = env.cyc;
    note("REG_MBW(1) read in the first cycle after reset");
    env.apb.read_ok(16'(KL_REG_MBW_BASE + 4 * 1), value);
    note($sformatf("REG_MBW(1) reads %h after %0d cycles", value, env.cyc - reset_end));
    if (value != KL_MBW_RESET)
      fail($sformatf("REG_MBW(1) reads %h after reset, expected %h", value, KL_MBW_RESET));
    if (env.cyc - reset_end > 16 + 3)
      fail($sformatf("the access took %0d cycles", env.cyc - reset_end));
    env.wait_ready();
    for (int c = 0; c < 16; c++) begin
      env.apb.read_ok(16'(KL_REG_MBW_BASE + 4 * c), value);
      if (value != KL_MBW_RESET)
        fail($sformatf("REG_MBW(%0d) reads %h after reset, expected %h", c, value, KL_MBW_RESET));
    end
    for (int s = 0; s < env.num_slices; s++) begin
      mbw_read(s, 1, rd, wr, held);
      if (rd != 0 || wr != 0 || held != 0)
        fail($sformatf("slice %0d counters rd %0d wr %0d held %0d after reset", s, rd, wr, held));
    end

    // Reset with held asks again, then a request of the class first
    held_traffic();
    env.reset();
    forget_settings();
    line = fresh_line(0, 9);
    env.cores[1].issue(REQ_RD_SHARED, line, 1);
    env.wait_ready();
    wait_core_idle(1, 2000);
    note($sformatf(
         "first credit at cycle %0d, first request at cycle %0d",
         env.cores[1].first_req_credit_cyc,
         env.cores[1].first_req_cyc
         ));
    if (env.cores[1].first_req_cyc != env.cores[1].first_req_credit_cyc + 1)
      fail("the request did not go in the cycle after the first credit");
    admit = watch.find_admit(0, OP_RD_SHARED, line, 0);
    if (admit == null) fail("no lookup of the first request");
    else begin
      grant = watch.grant_of(0, admit.trk, admit.cyc);
      if (grant == null) fail("the first request after reset was not granted");
      else if (grant.cyc - grant.ask_cyc > 4)
        fail($sformatf(
             "the first request waited %0d cycles for its grant, its class is unregulated after reset",
             grant.cyc - grant.ask_cyc
             ));
    end
    mbw_read(0, 1, rd, wr, held);
    if (rd != 1 || wr != 0 || held != 0)
      fail($sformatf("slice 0 counters rd %0d wr %0d held %0d, expected 1, 0 and 0", rd, wr, held));
  endtask

  function void forget_settings();
    foreach (rate_of[c]) begin
      rate_of[c]  = 255;
      burst_of[c] = 63;
    end
  endfunction

  // Class 1 at RATE 0 with asks held on every slice, class 0 streaming
  task held_traffic();
    int waiting;
    regulate(1, 0, 0);
    for (int s = 0; s < env.num_slices; s++)
      for (int i = 0; i < 8; i++) begin
        env.cores[1+i%(env.num_cores-1)].issue(REQ_RD_SHARED, fresh_line(s, 20 + i), 1);
        env.cores[0].issue(REQ_RD_SHARED, fresh_line(s, 40 + i), 0);
      end
    for (int s = 0; s < env.num_slices; s++) wait_waiting(s, 1, 4, 2000);
    env.wait_cycles($urandom_range(5, 40));
    waiting = 0;
    for (int s = 0; s < env.num_slices; s++) waiting += watch.waiting_of(s, 1);
    note($sformatf(
         "reset with %0d trackers active and %0d asks of class 1 waiting",
         env.active_trackers(),
         waiting
         ));
    if (waiting == 0) fail("no ask held at the reset");
  endtask
endclass

// Registers and counters of the regulator
class kl_test_mbw_regs extends kl_test_mbw_directed_base;
  localparam bit [31:0] FIELDS = 32'h0001_3FFF;

  task expect_read(bit [15:0] addr, bit [31:0] want, string what);
    bit [31:0] value;
    env.apb.read_ok(addr, value);
    if (value != want) fail($sformatf("%s reads %h, expected %h", what, value, want));
  endtask

  virtual task run(kl_env env);
    bit [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hFFFE_C000, 32'h0001_2A55};
    bit [31:0] value;
    bit err;
    longint rd;
    longint wr;
    longint held[8];
    longint held_later[8];
    longint held_done[8];
    super.run(env);

    expect_read(REG_VERSION, 32'h0001_0002, "REG_VERSION");

    // Reset values, every pattern, reserved bits reading 0, no refusal
    note("REG_MBW of every class");
    for (int c = 0; c < 16; c++) begin
      bit [15:0] addr;
      addr = 16'(KL_REG_MBW_BASE + 4 * c);
      expect_read(addr, KL_MBW_RESET, $sformatf("REG_MBW(%0d) after reset", c));
      foreach (patterns[p]) begin
        env.apb.write(addr, patterns[p], err);
        if (err) fail($sformatf("REG_MBW(%0d) write of %h refused", c, patterns[p]));
        expect_read(addr, patterns[p] & FIELDS, $sformatf(
                    "REG_MBW(%0d) after writing %h", c, patterns[p]));
      end
      value = $urandom();
      env.apb.write(addr, value, err);
      if (err) fail($sformatf("REG_MBW(%0d) write of %h refused", c, value));
      expect_read(addr, value & FIELDS, $sformatf("REG_MBW(%0d) after writing %h", c, value));
      mbw_set(c, 0, 255, 63);
      expect_read(addr, KL_MBW_RESET, $sformatf("REG_MBW(%0d) set back", c));
    end

    // Counters of every slice start at 0
    note("regulator counters of every slice");
    for (int s = 0; s < env.num_slices; s++)
      for (int c = 0; c < 16; c++) expect_counters(s, c, 0, 0, "after reset", 0);
    for (int s = 0; s < env.num_slices; s++) begin
      env.apb.read(slice_reg(s, 'h90), value, err);
      if (!err) fail($sformatf("slice %0d word 0x90 answered without PSLVERR", s));
      env.apb.write(slice_reg(s, KL_SREG_MBW_RD + 3), 'h1234, err);
      if (err) fail($sformatf("slice %0d write to SREG_MBW_RD(3) answered PSLVERR", s));
    end

    // Class 3 held, class 0 free, on every slice
    regulate(3, 0, 0);
    for (int s = 0; s < env.num_slices; s++)
      for (int i = 0; i < 4; i++) begin
        env.cores[1+i%(env.num_cores-1)].issue(REQ_RD_SHARED, fresh_line(s, 10 + i), 3);
        env.cores[0].issue(REQ_RD_SHARED, fresh_line(s, 20 + i), 0);
      end
    for (int s = 0; s < env.num_slices; s++) wait_waiting(s, 3, 2, 2000);
    for (int s = 0; s < env.num_slices; s++) mbw_read(s, 3, rd, wr, held[s]);
    env.wait_cycles(100);
    for (int s = 0; s < env.num_slices; s++) begin
      mbw_read(s, 3, rd, wr, held_later[s]);
      if (held_later[s] - held[s] < 100)
        fail($sformatf(
             "slice %0d SREG_MBW_HELD(3) grew by %0d in 100 cycles with asks held",
             s,
             held_later[s] - held[s]
             ));
    end
    wait_idle(4 * 256 * 2 + 2000);
    for (int s = 0; s < env.num_slices; s++) begin
      expect_counters(s, 0, 4, 0, "class 0 unregulated", 0);
      mbw_read(s, 3, rd, wr, held_done[s]);
      if (rd != 4 || wr != 0)
        fail($sformatf("slice %0d class 3 counters rd %0d wr %0d, expected 4 and 0", s, rd, wr));
      expect_counters(s, 5 + s % 10, 0, 0, "idle class", 0);
    end
    env.wait_cycles(100);
    for (int s = 0; s < env.num_slices; s++) begin
      mbw_read(s, 3, rd, wr, held_later[s]);
      if (held_later[s] != held_done[s])
        fail($sformatf(
             "slice %0d SREG_MBW_HELD(3) grew from %0d to %0d with nothing waiting",
             s,
             held_done[s],
             held_later[s]
             ));
    end

    // SREG_CNT_CLEAR clears every regulator counter of its slice alone
    for (int s = 0; s < env.num_slices; s++) begin
      env.apb.write_ok(slice_reg(s, SREG_CNT_CLEAR), 1);
      expect_counters(s, 0, 0, 0, "after SREG_CNT_CLEAR", 0);
      expect_counters(s, 3, 0, 0, "after SREG_CNT_CLEAR", 0);
      if (s + 1 < env.num_slices) expect_counters(s + 1, 0, 4, 0, "before its own clear", -1);
    end
    unregulate(3);
  endtask

  // Held -1 leaves the held counter unchecked
  task expect_counters(int slice, int cls, longint want_rd, longint want_wr, string what,
                       longint want_held);
    longint rd;
    longint wr;
    longint held;
    mbw_read(slice, cls, rd, wr, held);
    if (rd != want_rd || wr != want_wr || (want_held >= 0 && held != want_held))
      fail($sformatf(
           "%s: slice %0d class %0d counters rd %0d wr %0d held %0d, expected %0d %0d %0d",
           what,
           slice,
           cls,
           rd,
           wr,
           held,
           want_rd,
           want_wr,
           want_held
           ));
  endtask
endclass

// Test selection for the regulator tests
function automatic kl_test_base kl_make_mbw_test(string name);
  case (name)
    "mbw_dev_stream": begin
      kl_test_mbw_dev_stream t = new();
      return t;
    end
    "mbw_victim_class": begin
      kl_test_mbw_victim_class t = new();
      return t;
    end
    "mbw_lone_tracker": begin
      kl_test_mbw_lone_tracker t = new();
      return t;
    end
    "mbw_victim_release": begin
      kl_test_mbw_victim_release t = new();
      return t;
    end
    "mbw_enable": begin
      kl_test_mbw_enable t = new();
      return t;
    end
    "mbw_rate_change": begin
      kl_test_mbw_rate_change t = new();
      return t;
    end
    "mbw_slowest": begin
      kl_test_mbw_slowest t = new();
      return t;
    end
    "mbw_stash_order": begin
      kl_test_mbw_stash_order t = new();
      return t;
    end
    "mbw_atomic": begin
      kl_test_mbw_atomic t = new();
      return t;
    end
    "mbw_flush": begin
      kl_test_mbw_flush t = new();
      return t;
    end
    "mbw_reset": begin
      kl_test_mbw_reset t = new();
      return t;
    end
    "mbw_regs": begin
      kl_test_mbw_regs t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

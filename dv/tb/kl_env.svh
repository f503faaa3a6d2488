// Testbench environment

class kl_env;
  int num_slices;
  int num_sets;
  int num_ways;
  int num_cores;

  virtual kl_sys_if sys;
  kl_scoreboard sb;
  kl_addr_map amap;
  kl_stats stats;
  kl_mem_store store;
  kl_core_model cores[];
  kl_mem_model mems[];
  kl_probe_mon probes[];
  kl_apb_agent apb;
  kl_perf_mon perf;
  kl_mem_service mem_service;
  kl_mbw_checker mbw;

  // Bucket checker of the bandwidth regulator, on in every test
  bit mbw_checker_on = 1;
  virtual kl_stash_if stash;
  kl_dev_agent dev;

  // Cycle count since reset ended
  longint cyc;
  bit in_reset;
  longint resets;

  // Watchdog and the longest run a test may take. The watchdog waits for
  // the larger of watchdog_limit and the longest own work of one tracker.
  int watchdog_limit = 20000;

  // Tests whose traffic the scoreboard does not model leave its count out
  bit sb_counted = 1;
  longint max_cycles = 2000000;
  longint last_progress;
  bit hung;

  // Cover points the running test must reach
  string must_cover[$];

  int errors;
  int retired_sb_errors;
  bit verbose;

  function new(int num_slices, int num_sets, int num_ways, int num_cores, virtual kl_sys_if sys,
               virtual kl_apb_if apb_vif);
    this.num_slices = num_slices;
    this.num_sets = num_sets;
    this.num_ways = num_ways;
    this.num_cores = num_cores;
    this.sys = sys;
    sb = new(num_slices, num_sets, num_ways, num_cores);
    amap = new(num_slices, num_sets);
    stats = new();
    store = new();
    cores = new[num_cores];
    mems = new[num_slices];
    probes = new[num_slices];
    apb = new(apb_vif);
    perf = new(num_slices, num_cores);
    mem_service = new();
    mbw = new(num_slices, apb_vif, sb);
    errors = 0;
    retired_sb_errors = 0;
    resets = 0;
    hung = 0;
    verbose = 0;
    in_reset = 1;
    cyc = 0;
  endfunction

  // The stash port stays idle unless a test drives it
  function void set_stash(virtual kl_stash_if vif);
    stash = vif;
    stash.awvalid = 0;
    stash.awid = '0;
    stash.awaddr = '0;
    stash.awlen = '0;
    stash.awsize = '0;
    stash.awburst = '0;
    stash.awuser = 0;
    stash.wvalid = 0;
    stash.wdata = '0;
    stash.wstrb = '0;
    stash.wlast = 0;
    stash.bready = 1;
    stash.arvalid = 0;
    stash.arid = '0;
    stash.araddr = '0;
    stash.arlen = '0;
    stash.arsize = '0;
    stash.arburst = '0;
    stash.rready = 1;
    dev = new(vif, sb);
  endfunction

  function void add_core(int core, virtual kl_core_if vif);
    cores[core] = new(core, vif, sb, stats, amap);
    perf.core_vifs[core] = vif;
  endfunction

  function void add_slice(int slice, virtual kl_mem_if mem_vif, virtual kl_probe_if probe_vif);
    mems[slice] = new(slice, mem_vif, store, sb);
    mems[slice].service = mem_service;
    mbw.add_slice(slice, mem_vif, probe_vif);
    probes[slice] = new(slice, probe_vif, sb, stats);
    perf.mem_vifs[slice] = mem_vif;
    perf.probe_vifs[slice] = probe_vif;
  endfunction

  function void fail(string msg);
    errors++;
    $error("[ENV] cycle %0d: %s", cyc, msg);
  endfunction

  function void set_verbose(bit on);
    verbose = on;
    foreach (cores[c]) cores[c].verbose = on;
    foreach (mems[s]) mems[s].verbose = on;
    foreach (probes[s]) probes[s].verbose = on;
    if (dev != null) dev.verbose = on;
    apb.verbose = on;
    mbw.verbose = on;
  endfunction

  // Drive after each edge and sample just before the next
  task run();
    forever begin
      @(posedge sys.clk);
      #(DRIVE_DELAY);
      foreach (cores[c]) cores[c].drive();
      foreach (mems[s]) mems[s].drive();
      if (dev != null) dev.drive();
      #(SAMPLE_DELAY - DRIVE_DELAY);
      if (!in_reset) begin
        cyc++;
        foreach (probes[s]) probes[s].sample(cyc);
        foreach (mems[s]) mems[s].sample(cyc);
        foreach (cores[c]) cores[c].sample(cyc);
        perf.sample(cyc);
        if (dev != null) dev.sample(cyc);
        mbw.sample(cyc, mbw_checker_on);
        watchdog();
      end else if (dev != null) dev.check_held("while rst_n is low");
    end
  endtask

  function longint progress_limit();
    return (sb.own_limit() > watchdog_limit) ? sb.own_limit() : longint'(watchdog_limit);
  endfunction

  // Fail a stretch with work pending and nothing moving
  function void watchdog();
    longint latest;
    latest = last_progress;
    foreach (cores[c]) if (cores[c].last_activity > latest) latest = cores[c].last_activity;
    foreach (mems[s]) if (mems[s].last_activity > latest) latest = mems[s].last_activity;
    foreach (probes[s]) if (probes[s].last_activity > latest) latest = probes[s].last_activity;
    if (dev != null && dev.last_activity > latest) latest = dev.last_activity;
    if (mbw.last_activity > latest) latest = mbw.last_activity;
    last_progress = latest;
    if (quiet()) last_progress = cyc;
    if (!hung && cyc - last_progress > progress_limit()) begin
      hung = 1;
      fail($sformatf("no progress for %0d cycles with work outstanding", progress_limit()));
    end
    if (!hung && cyc > max_cycles) begin
      hung = 1;
      fail($sformatf("test still running after %0d cycles", max_cycles));
    end
  endfunction

  // Reset the block and every model together
  task reset(int cycles = 10);
    @(posedge sys.clk);
    #(DRIVE_DELAY);
    sys.rst_n = 0;
    in_reset  = 1;
    if (resets != 0) begin
      retired_sb_errors += sb.error_count();
      sb = new(num_slices, num_sets, num_ways, num_cores);
      store.clear();
    end
    resets++;
    stats.clear();
    perf.reset();
    foreach (cores[c]) begin
      cores[c].set_scoreboard(sb);
      cores[c].reset();
    end
    foreach (mems[s]) begin
      mems[s].set_scoreboard(sb);
      mems[s].reset();
    end
    foreach (probes[s]) begin
      probes[s].set_scoreboard(sb);
      probes[s].reset();
    end
    if (dev != null) begin
      dev.set_scoreboard(sb);
      dev.reset();
    end
    mbw.set_scoreboard(sb);
    mbw.reset();
    mem_service.reset();
    apb.idle();
    repeat (cycles) @(posedge sys.clk);
    #(DRIVE_DELAY);
    sys.rst_n = 1;
    cyc = 0;
    last_progress = 0;
    hung = 0;
    in_reset = 0;
    foreach (cores[c]) cores[c].start(0);
    $display("[ENV] reset %0d released", resets);
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge sys.clk);
  endtask

  // Wait until every core holds all its request credits
  task wait_ready(int limit = 20000);
    longint start;
    start = cyc;
    while (!hung) begin
      bit ready;
      ready = 1;
      foreach (cores[c])
      if (cores[c].req_credits < CREDITS_REQ || cores[c].ursp_credits < CREDITS_URSP ||
          cores[c].udat_credits < CREDITS_UDAT)
        ready = 0;
      if (ready) break;
      if (cyc - start > limit) begin
        fail($sformatf("credits not returned within %0d cycles of reset", limit));
        break;
      end
      @(posedge sys.clk);
    end
    $display("[ENV] block ready at cycle %0d", cyc);
  endtask

  function int active_trackers();
    int n;
    n = 0;
    foreach (probes[s]) n += probes[s].active;
    return n;
  endfunction

  // Check that nothing is queued or outstanding
  function bit quiet();
    foreach (cores[c]) if (!cores[c].idle()) return 0;
    foreach (mems[s]) if (!mems[s].idle()) return 0;
    if (dev != null && !dev.idle()) return 0;
    return active_trackers() == 0;
  endfunction

  // Shared service limit of the memory model across every slice's port, in
  // lines per cycle times 256, with at most queue_depth lines waiting for
  // service (0 for no limit). A rate of 0 turns the limit off.
  function void mem_shared_limit(int lines_per_cycle_x256, int queue_depth);
    mem_service.rate_x256 = lines_per_cycle_x256;
    mem_service.depth = queue_depth;
    $display("[ENV] memory service limit %0d/256 lines per cycle, queue depth %0d",
             lines_per_cycle_x256, queue_depth);
  endfunction

  function void random_traffic(bit on);
    foreach (cores[c]) cores[c].cfg.random_on = on;
  endfunction

  // Stop new traffic and wait for everything to drain, for at least as long
  // as the scoreboard's retirement bound
  task drain(longint limit = 50000);
    longint start;
    int settled;
    if (sb.retire_limit() > limit) limit = sb.retire_limit();
    random_traffic(0);
    start   = cyc;
    settled = 0;
    while (!hung && settled < 20) begin
      @(posedge sys.clk);
      if (quiet()) settled++;
      else settled = 0;
      if (cyc - start > limit) begin
        fail($sformatf("traffic did not drain within %0d cycles", limit));
        break;
      end
    end
    $display("[ENV] drained at cycle %0d", cyc);
  endtask

  // Every credit the block gave a core is back with it once all is quiet
  function void check_credits_home();
    foreach (cores[c])
    if (cores[c].req_credits != CREDITS_REQ || cores[c].ursp_credits != CREDITS_URSP ||
        cores[c].udat_credits != CREDITS_UDAT)
      fail($sformatf(
           "core %0d holds %0d REQ, %0d RSP and %0d DAT up credits at the end, expected %0d, %0d and %0d",
           c,
           cores[c].req_credits,
           cores[c].ursp_credits,
           cores[c].udat_credits,
           CREDITS_REQ,
           CREDITS_URSP,
           CREDITS_UDAT
           ));
  endfunction

  function int total_errors();
    int n;
    n = errors + apb.errors + perf.errors + mbw.errors;
    if (sb_counted) n += retired_sb_errors + sb.error_count();
    foreach (cores[c]) n += cores[c].errors;
    foreach (mems[s]) n += mems[s].errors;
    foreach (probes[s]) n += probes[s].errors;
    if (dev != null) n += dev.errors;
    return n;
  endfunction

  function void summary();
    longint reqs;
    longint hits;
    longint misses;
    reqs   = 0;
    hits   = 0;
    misses = 0;
    foreach (cores[c]) reqs += cores[c].reqs_sent;
    foreach (probes[s]) begin
      hits += probes[s].hits;
      misses += probes[s].misses;
    end
    $display("[ENV] %0d cycles, %0d requests, %0d hits, %0d misses at the probes", cyc, reqs, hits,
             misses);
    $display("[ENV] scoreboard: %0d demand hits, %0d demand misses", sb.demand_hits(),
             sb.demand_misses());
    $display("[ENV] %0d randomize() calls by the stimulus sequences", sequence_draws());
    cover_report();
  endfunction

  function longint sequence_draws();
    longint n;
    n = 0;
    foreach (cores[c]) n += cores[c].seq.draws + cores[c].credit_seq.draws;
    foreach (mems[s]) n += mems[s].seq.draws;
    return n;
  endfunction

  // Cover points seen in this run
  function void cover_report();
    longint merged[string];
    string kind_names[10] = '{
        "result HIT",
        "result MISS",
        "result CHAIN",
        "result EVB_WAIT",
        "result NO_WAY",
        "result REPLAY",
        "result NOALLOC_MISS",
        "result kind 7",
        "victim valid",
        "re-entry"
    };
    foreach (cores[c]) foreach (cores[c].covered[name]) merged[name] += cores[c].covered[name];
    foreach (probes[s]) foreach (probes[s].kinds[k]) merged[kind_names[k]] += probes[s].kinds[k];
    foreach (mems[s]) begin
      merged["memory read"] += mems[s].reads;
      merged["memory write"] += mems[s].writes;
      merged["memory read error"] += mems[s].read_errors;
      merged["memory write error"] += mems[s].write_errors;
    end
    foreach (merged[name]) $display("[COVER] %s: %0d", name, merged[name]);
    foreach (must_cover[i])
    if (!merged.exists(must_cover[i]) || merged[must_cover[i]] == 0)
      fail($sformatf("cover point '%s' was never reached", must_cover[i]));
  endfunction

  // Compare every slice's charged-line counters with the model once idle.
  // Grants close to a counter clear may count on either side of it.
  task check_mbw_counters();
    bit [31:0] got_rd;
    bit [31:0] got_wr;
    bit [31:0] got_held;
    longint want_rd;
    longint want_wr;
    int compared;
    compared = 0;
    for (int s = 0; s < num_slices; s++) begin
      for (int c = 0; c < KL_NUM_CLASSES; c++) begin
        apb.read_ok(16'(KL_REG_SLICE_BASE + KL_REG_SLICE_STRIDE * s + 4 * (KL_SREG_MBW_RD + c)),
                    got_rd);
        apb.read_ok(16'(KL_REG_SLICE_BASE + KL_REG_SLICE_STRIDE * s + 4 * (KL_SREG_MBW_WR + c)),
                    got_wr);
        want_rd = sb.mbw_rd[s][c];
        want_wr = sb.mbw_wr[s][c];
        if (!counter_fits(got_rd, want_rd, sb.mbw_rd_slack[s][c]))
          fail($sformatf("slice %0d SREG_MBW_RD(%0d) is %0d, model %0d (up to %0d more near a clear)",
                         s, c, got_rd, want_rd, sb.mbw_rd_slack[s][c]));
        if (!counter_fits(got_wr, want_wr, sb.mbw_wr_slack[s][c]))
          fail($sformatf("slice %0d SREG_MBW_WR(%0d) is %0d, model %0d (up to %0d more near a clear)",
                         s, c, got_wr, want_wr, sb.mbw_wr_slack[s][c]));
        apb.read_ok(16'(KL_REG_SLICE_BASE + KL_REG_SLICE_STRIDE * s + 4 * (KL_SREG_MBW_HELD + c)),
                    got_held);
        if (mbw_checker_on &&
            (got_held < mbw.held_lo[s][c] || got_held > mbw.held_hi[s][c] + mbw.held_slack[s]))
          fail($sformatf("slice %0d SREG_MBW_HELD(%0d) is %0d, expected %0d to %0d from the held cycles with an ask",
                         s, c, got_held, mbw.held_lo[s][c], mbw.held_hi[s][c] + mbw.held_slack[s]));
        compared += 3;
      end
    end
    $display("[ENV] %0d regulator counters compared with the model", compared);
  endtask

  function bit counter_fits(bit [31:0] got, longint want, longint slack);
    for (longint extra = 0; extra <= slack; extra++) if (got == 32'(want + extra)) return 1;
    return 0;
  endfunction

  // Final checks and the verdict
  task finish();
    int total;
    if (!hung) begin
      drain();
      if (quiet()) check_credits_home();
    end
    mbw.final_check();
    if (!hung && quiet() && sb_counted) check_mbw_counters();
    sb.final_check();
    summary();
    total = total_errors();
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", total);
    $finish;
  endtask
endclass

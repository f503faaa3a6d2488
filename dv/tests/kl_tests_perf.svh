// Throughput and latency targets

// Warm a private pool per core, then drop every copy
class kl_test_perf_base extends kl_test_base;
  int lines_per_slice = 8;

  function void private_pool(int core, ref longint pool[$]);
    for (int s = 0; s < env.num_slices; s++)
    for (int i = 0; i < lines_per_slice; i++)
    pool.push_back(env.amap.make_line(s, (core * lines_per_slice + i) % env.num_sets, 'h900 + core
                   ));
  endfunction

  task warm(int core);
    foreach (env.cores[core].cfg.pool[i])
      env.cores[core].issue(REQ_RD_SHARED, env.cores[core].cfg.pool[i]);
  endtask

  task settle(int first, int last);
    env.wait_cycles(1);
    for (int c = first; c <= last; c++) wait_core_idle(c, 50000);
    for (int c = first; c <= last; c++)
      foreach (env.cores[c].cfg.pool[i]) env.cores[c].drop(env.cores[c].cfg.pool[i]);
  endtask

  // Reads that hit, dropped at once so that the next read hits again
  function void hit_reader(int core, int outstanding);
    kl_core_cfg cfg;
    cfg = env.cores[core].cfg;
    cfg.w_rd_shared = 1;
    cfg.w_rd_unique = 0;
    cfg.w_upgrade = 0;
    cfg.w_writeback = 0;
    cfg.w_evict = 0;
    cfg.store_pct = 0;
    cfg.drop_after_read = 1;
    cfg.issue_pct = 100;
    cfg.max_outstanding = outstanding;
  endfunction
endclass

// Saturating read hits from every core
class kl_test_hit_bandwidth extends kl_test_perf_base;
  int window = 2000;
  int target_pct = 90;

  virtual task run(kl_env env);
    real worst;
    this.env = env;
    foreach (env.cores[c]) env.cores[c].cfg.credits_ddat = 15;
    start();

    note("warming a private pool per core");
    foreach (env.cores[c]) begin
      longint pool[$];
      private_pool(c, pool);
      env.cores[c].cfg.pool = pool;
      warm(c);
    end
    settle(0, env.num_cores - 1);

    note("every core streams read hits");
    foreach (env.cores[c]) begin
      hit_reader(c, 16);
      env.cores[c].cfg.random_on = 1;
    end
    env.wait_cycles(500);
    env.stats.start_window(env.cyc);
    env.wait_cycles(window);
    env.stats.stop_window(env.cyc);
    env.random_traffic(0);

    worst = 100.0;
    for (int s = 0; s < env.num_slices; s++) begin
      real busy;
      busy = env.stats.busy_pct(s);
      $display("[TEST] slice %0d data-out busy %0.1f%% over %0d cycles", s, busy, window);
      if (busy < worst) worst = busy;
    end
    $display("[TEST] lowest slice data-out busy %0.1f%% (target %0d%%)", worst, target_pct);
    if (worst < target_pct)
      fail($sformatf("data-out busy %0.1f%% is below %0d%%", worst, target_pct));
  endtask
endclass

// One core's hits while every other core streams misses in its own class
class kl_test_hit_isolation extends kl_test_perf_base;
  int samples = 400;
  int other_quota = 3;
  int probe_outstanding = 2;

  task measure(string label, output int p99);
    longint start_cyc;
    env.stats.hit_latency.delete();
    start_cyc = env.cyc;
    while (env.stats.samples(
        0
    ) < samples && !env.hung && env.cyc - start_cyc < 200000)
      env.wait_cycles(100);
    p99 = env.stats.percentile(0, 99);
    $display("[TEST] %s read-hit latency over %0d hits: min %0d, p99 %0d, max %0d cycles", label,
             env.stats.samples(0), env.stats.min_latency(0), p99, env.stats.max_latency(0));
    if (env.stats.samples(0) < samples)
      fail($sformatf("only %0d %s hits measured", env.stats.samples(0), label));
  endtask

  virtual task run(kl_env env);
    int unloaded;
    int loaded;
    int probe_ways;
    longint pool[$];
    super.run(env);

    // Core 0 alone in class 0 with its own ways, the rest share the others
    probe_ways = env.num_ways / 4;
    set_way_mask(0, (1 << probe_ways) - 1);
    for (int c = 1; c < 16; c++) begin
      set_way_mask(c, ((1 << env.num_ways) - 1) & ~((1 << probe_ways) - 1));
      set_quota(c, other_quota);
    end
    note($sformatf(
         "other classes hold %0d trackers in all, core 0 keeps %0d outstanding",
         15 * other_quota,
         probe_outstanding
         ));

    private_pool(0, pool);
    env.cores[0].cfg.pool = pool;
    env.cores[0].cfg.cls  = 0;
    warm(0);
    settle(0, 0);
    hit_reader(0, probe_outstanding);
    env.cores[0].cfg.random_on = 1;
    measure("unloaded", unloaded);

    // Every other core streams misses over lines it never reuses
    for (int c = 1; c < env.num_cores; c++) begin
      hit_reader(c, 8);
      env.cores[c].cfg.cls = c;
      env.cores[c].cfg.stream_on = 1;
      env.cores[c].cfg.stream_next = longint'(c) << 24;
      env.cores[c].cfg.random_on = 1;
    end
    env.wait_cycles(1000);
    measure("loaded", loaded);
    env.random_traffic(0);
    $display("[TEST] p99 hit latency %0d cycles loaded against %0d unloaded (limit %0d)", loaded,
             unloaded, 2 * unloaded);
    if (loaded > 2 * unloaded)
      fail($sformatf("loaded p99 %0d is above twice the unloaded %0d", loaded, unloaded));
  endtask
endclass

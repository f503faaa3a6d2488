// Throughput and latency targets

// Warm a private pool per core, then drop every copy
class kl_test_perf_base extends kl_test_base;
  int lines_per_slice = 8;

  // Reads that hit over a private pool, dropped at once so that the next
  // read hits again
  function void hit_reader(int core, int outstanding);
    kl_hit_seq seq;
    seq = new(env.amap);
    seq.own_lines = lines_per_slice * env.num_slices;
    seq.own_span = lines_per_slice;
    seq.own_set_base = core * lines_per_slice;
    seq.own_tag_base = 'h900 + core;
    seq.cls_lo = env.cores[core].cfg.cls;
    seq.cls_hi = env.cores[core].cfg.cls;
    env.cores[core].seq = seq;
    env.cores[core].cfg.drop_after_read = 1;
    env.cores[core].cfg.max_outstanding = outstanding;
  endfunction

  task warm(int core);
    longint lines[$];
    env.cores[core].seq.own_pool(lines);
    foreach (lines[i]) env.cores[core].issue(REQ_RD_SHARED, lines[i]);
  endtask

  task settle(int first, int last);
    env.wait_cycles(1);
    for (int c = first; c <= last; c++) wait_core_idle(c, 50000);
    for (int c = first; c <= last; c++) begin
      longint lines[$];
      env.cores[c].seq.own_pool(lines);
      foreach (lines[i]) env.cores[c].drop(lines[i]);
    end
  endtask

  // Reads over consecutive lines that no core used before
  function void streamer(int core, int outstanding, longint first_line);
    kl_stream_seq seq;
    seq = new(env.amap);
    seq.w_rd_shared = 1;
    seq.w_rd_unique = 0;
    seq.gap_max = 0;
    seq.stream_next = first_line;
    seq.cls_lo = env.cores[core].cfg.cls;
    seq.cls_hi = env.cores[core].cfg.cls;
    env.cores[core].seq = seq;
    env.cores[core].cfg.drop_after_read = 1;
    env.cores[core].cfg.max_outstanding = outstanding;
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
      hit_reader(c, 16);
      warm(c);
    end
    settle(0, env.num_cores - 1);

    note("every core streams read hits");
    foreach (env.cores[c]) env.cores[c].cfg.random_on = 1;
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

    env.cores[0].set_class(0);
    hit_reader(0, probe_outstanding);
    warm(0);
    settle(0, 0);
    env.cores[0].cfg.random_on = 1;
    measure("unloaded", unloaded);

    // Every other core streams misses over lines it never reuses
    for (int c = 1; c < env.num_cores; c++) begin
      env.cores[c].set_class(c);
      streamer(c, 8, longint'(c) << 24);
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

// Steps shared by the miss and eviction throughput runs
class kl_test_throughput_base extends kl_test_perf_base;
  int round_trip = 128;
  int warmup = 1000;
  int window = 4000;

  // Memory answers every read and write after the round trip
  function void set_memory();
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = round_trip;
      env.mems[s].cfg.wr_latency = round_trip;
    end
  endfunction

  task measure();
    env.perf.start_window(env.cyc);
    for (int i = 0; i < window / 1000 && !env.hung; i++) begin
      env.wait_cycles(1000);
      note($sformatf(
           "%0d misses in the window, %0d trackers active",
           total(
               env.perf.misses
           ),
           env.active_trackers()
           ));
    end
    env.perf.stop_window(env.cyc);
    env.random_traffic(0);
  endtask

  function longint total(longint counts[]);
    longint n;
    n = 0;
    foreach (counts[s]) n += counts[s];
    return n;
  endfunction

  // Lowest and mean per-cycle rate of a per-slice count
  function void rates(longint counts[], output real lowest, output real mean);
    lowest = 1.0e9;
    mean   = 0.0;
    foreach (counts[s]) begin
      real rate;
      rate = env.perf.per_cycle(counts[s]);
      if (rate < lowest) lowest = rate;
      mean += rate / env.num_slices;
    end
  endfunction

  function void report_slices();
    for (int s = 0; s < env.num_slices; s++)
    $display(
        "[TEST] slice %0d: %0.3f misses, %0.3f write bursts, %0.3f write beats per cycle, trackers in use mean %0.1f max %0d",
        s,
        env.perf.per_cycle(
            env.perf.misses[s]
        ),
        env.perf.per_cycle(
            env.perf.write_bursts[s]
        ),
        env.perf.per_cycle(
            env.perf.write_beats[s]
        ),
        env.perf.active_mean(
            s
        ),
        env.perf.active_max[s]
    );
  endfunction

  // Mean lifetime of the window's misses, part by part
  function void report_lifetime();
    string names[PART_COUNT] = '{
        "pipeline",
        "AR issue",
        "memory",
        "data out",
        "second beat",
        "COMP_ACK",
        "retire"
    };
    $display("[TEST] miss lifetime over %0d misses: %0.1f cycles", env.perf.lives,
             env.perf.lifetime_mean());
    for (int p = 0; p < PART_COUNT; p++)
    $display("[TEST]   %-12s %6.1f cycles", names[p], env.perf.part_mean(p));
    $display("[TEST] tracker hold, acceptance to retirement: WRITEBACK %0.1f cycles over %0d, EVICT %0.1f cycles over %0d",
             env.perf.wb_hold_mean(), env.perf.wb_holds, env.perf.evict_hold_mean(),
             env.perf.evict_holds);
    if (env.perf.lives == 0) fail("no miss of the window was traced from acceptance to retirement");
    if (env.perf.incomplete != 0)
      fail($sformatf("%0d misses of the window missed a step of their lifetime", env.perf.incomplete
           ));
  endfunction
endclass

// Every core streams read misses to every slice
class kl_test_miss_throughput extends kl_test_throughput_base;
  real target = 0.5;

  virtual task run(kl_env env);
    real lowest;
    real mean;
    super.run(env);
    set_memory();
    env.perf.enabled = 1;
    note($sformatf(
         "%0d cores stream read misses, memory round trip %0d cycles", env.num_cores, round_trip));
    foreach (env.cores[c]) begin
      env.cores[c].set_class(c);
      streamer(c, 32, longint'(c + 1) << 24);
      env.cores[c].cfg.random_on = 1;
    end
    env.wait_cycles(warmup);
    measure();
    env.drain();

    report_slices();
    report_lifetime();
    rates(env.perf.misses, lowest, mean);
    $display("[TEST] misses per cycle per slice: lowest %0.3f, mean %0.3f (target %0.2f)", lowest,
             mean, target);
    $display("[TEST] %0d of %0d misses in the window had a valid victim", total(
             env.perf.valid_victims), total(env.perf.misses));
    if (lowest < target)
      fail($sformatf("lowest slice carries %0.3f misses per cycle, below %0.2f", lowest, target));
  endtask
endclass

// Every core streams reads for ownership, stores and writes each line back,
// so that every victim is dirty
class kl_test_evict_throughput extends kl_test_throughput_base;
  virtual task run(kl_env env);
    real lowest;
    real mean;
    real beats_lowest;
    real beats_mean;
    real miss_lowest;
    real miss_mean;
    longint capacity;
    longint victims;
    longint writes;
    super.run(env);
    set_memory();
    env.perf.enabled = 1;
    foreach (env.cores[c]) begin
      env.cores[c].set_class(c);
      streamer(c, 32, longint'(c + 1) << 24);
      env.cores[c].seq.w_rd_shared = 0;
      env.cores[c].seq.w_rd_unique = 1;
      env.cores[c].cfg.drop_after_read = 0;
      env.cores[c].cfg.store_on_grant = 1;
      env.cores[c].cfg.writeback_on_store = 1;
      env.cores[c].cfg.random_on = 1;
    end

    // Fill every way of every slice before measuring
    capacity = longint'(env.num_sets) * env.num_ways;
    note($sformatf("filling %0d lines per slice with dirty data", capacity));
    while (!env.hung) begin
      longint fewest;
      fewest = env.perf.run_misses[0];
      foreach (env.perf.run_misses[s])
      if (env.perf.run_misses[s] < fewest) fewest = env.perf.run_misses[s];
      if (fewest >= capacity) break;
      env.wait_cycles(100);
      if (env.cyc % 1000 < 100)
        note($sformatf("fewest misses in a slice %0d of %0d", fewest, capacity));
    end
    env.wait_cycles(warmup);
    note("every slice is full, measuring");
    measure();
    env.drain();

    report_slices();
    report_lifetime();
    rates(env.perf.write_bursts, lowest, mean);
    rates(env.perf.write_beats, beats_lowest, beats_mean);
    rates(env.perf.misses, miss_lowest, miss_mean);
    $display("[TEST] dirty evictions per cycle per slice: lowest %0.3f, mean %0.3f", lowest, mean);
    $display("[TEST] memory write channel busy: lowest %0.1f%%, mean %0.1f%%",
             100.0 * beats_lowest, 100.0 * beats_mean);
    $display("[TEST] misses per cycle per slice in the same window: lowest %0.3f, mean %0.3f",
             miss_lowest, miss_mean);

    // Every valid victim was dirty and written to memory exactly once
    victims = total(env.perf.run_valid_victims);
    writes  = total(env.perf.run_write_bursts);
    note($sformatf("%0d valid victims, %0d write bursts over the run", victims, writes));
    if (writes != victims)
      fail($sformatf(
           "%0d write bursts for %0d valid victims, every victim should be dirty", writes, victims
           ));
    if (total(env.perf.valid_victims) != total(env.perf.misses))
      fail($sformatf(
           "%0d of %0d misses in the window found a valid victim",
           total(
               env.perf.valid_victims
           ),
           total(
               env.perf.misses
           )
           ));
    foreach (env.perf.write_bursts[s])
      if (env.perf.write_bursts[s] == 0)
        fail($sformatf("slice %0d wrote nothing in the window", s));
  endtask
endclass

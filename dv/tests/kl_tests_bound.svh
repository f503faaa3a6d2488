// Retirement bound tests

// Longest time any tracker of the scoreboard has been allocated
class kl_trk_age_watch;
  kl_env env;
  longint longest;
  bit stop;

  function new(kl_env env);
    this.env = env;
    longest = 0;
    stop = 0;
  endfunction

  task run();
    while (!stop && !env.hung) begin
      foreach (env.sb.slices[s])
      foreach (env.sb.slices[s].trk[t]) begin
        kl_sb_trk trk;
        trk = env.sb.slices[s].trk[t];
        if (trk.state != KL_TS_IDLE && trk.alloc_cyc >= 0 && env.cyc - trk.alloc_cyc > longest)
          longest = env.cyc - trk.alloc_cyc;
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// One read whose memory answers 4,500 cycles after its AR
class kl_test_slow_memory extends kl_test_base;
  int latency = 4500;

  virtual task run(kl_env env);
    longint line;
    longint start_cyc;
    longint took;
    kl_trk_age_watch watch;
    super.run(env);
    line = env.amap.make_line(0, 7, 'h5A);

    // Set the models and the limits of the bound from the one latency. The
    // last R beat comes one cycle after the first.
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = latency;
    env.sb.set_env_limits(latency + 1, 64, 16);
    note($sformatf("memory answers every AR after %0d cycles, own work of a tracker within %0d",
                   latency, env.sb.own_bound));

    // Read a line that is not cached
    watch = new(env);
    fork
      watch.run();
    join_none
    start_cyc = env.cyc;
    note($sformatf("core 0 reads line %h", line));
    request(0, REQ_RD_SHARED, line, -1, 2 * latency);
    took = env.cyc - start_cyc;
    watch.stop = 1;
    note($sformatf("read completed after %0d cycles, tracker allocated for %0d", took,
                   watch.longest));

    // Check the answer and that the tracker outlived the memory's answer
    expect_state(0, line, LINE_E);
    if (env.cores[0].get_data(line) != kl_mem_init(line)) fail("the read returned wrong data");
    if (watch.longest < latency)
      fail($sformatf("the tracker lived %0d cycles, less than the memory's %0d", watch.longest,
                     latency));
    if (env.mems[0].reads != 1)
      fail($sformatf("memory saw %0d reads, expected 1", env.mems[0].reads));
  endtask
endclass

// Four cores on twelve lines of one set, in a class with one way
class kl_test_one_way_crowd extends kl_test_base;
  int cycles = 20000;
  int latency_max = 220;
  int lines = 12;
  int cls = 1;

  virtual task run(kl_env env);
    kl_trk_age_watch watch;
    longint sent;
    super.run(env);
    void'($value$plusargs("CYCLES=%d", cycles));
    must_cover('{"result NO_WAY", "result CHAIN", "re-entry", "AT_GO", "store", "WRITEBACK"});

    // Memory latency from 1 to latency_max, and the limits from the same figure
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 1;
      env.mems[s].cfg.rd_jitter  = latency_max - 1;
      env.mems[s].cfg.wr_latency = 1;
      env.mems[s].cfg.wr_jitter  = latency_max - 1;
    end
    env.sb.set_env_limits(latency_max + 1, 64, 16);
    set_way_mask(cls, 'b1);
    note($sformatf("%0d cores on %0d lines of one set in class %0d with one way, memory 1 to %0d cycles",
                   env.num_cores, lines, cls, latency_max));

    // Reads, stores, write-backs and atomics on the shared lines only
    foreach (env.cores[c]) begin
      kl_core_seq seq;
      seq = env.cores[c].seq;
      seq.shared_lines = lines;
      seq.shared_span = 1;
      seq.shared_set_base = 5;
      seq.shared_tag_base = 'h700;
      seq.own_lines = 0;
      seq.w_atomic = 2;
      env.cores[c].set_class(cls);
      env.cores[c].cfg.random_on = 1;
    end

    // Two cores store into a line once they own it and write it back at once,
    // because a line in the one way is seldom held long enough otherwise
    for (int c = env.num_cores - 2; c < env.num_cores; c++) begin
      env.cores[c].cfg.store_on_grant = 1;
      env.cores[c].cfg.writeback_on_store = 1;
    end

    watch = new(env);
    fork
      watch.run();
    join_none
    for (int i = 0; i < cycles / 1000 && !env.hung; i++) begin
      env.wait_cycles(1000);
      sent = 0;
      foreach (env.cores[c]) sent += env.cores[c].reqs_sent;
      note($sformatf("%0d requests sent, %0d trackers active, longest tracker life %0d cycles",
                     sent, env.active_trackers(), watch.longest));
    end
    env.drain();
    watch.stop = 1;
    note($sformatf("longest tracker life %0d cycles", watch.longest));

    // Check that the crowd kept a tracker past 4,000 cycles, which a fixed
    // limit of that size would have refused
    if (watch.longest <= 4000)
      fail($sformatf("longest tracker life %0d cycles, not past 4,000", watch.longest));
  endtask
endclass

function automatic kl_test_base kl_make_bound_test(string name);
  case (name)
    "slow_memory": begin
      kl_test_slow_memory t = new();
      return t;
    end
    "one_way_crowd": begin
      kl_test_one_way_crowd t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

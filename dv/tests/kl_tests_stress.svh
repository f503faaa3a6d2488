// Mixed stress tests

// Core, device, maintenance, scrub and register traffic at once
class kl_test_stress extends kl_test_stash_base;
  kl_dev_seq dev_seq;
  kl_mnt_seq mnt;
  bit stopping;
  bit device_done;
  int num_classes = 4;

  // Knobs of the mix
  int bursts_per_kcycle = 10;
  int mnt_gap_min = 300;
  int mnt_gap_max = 2000;
  int reg_gap_min = 200;
  int reg_gap_max = 1200;
  int scrub_interval_max = 200;
  int snoop_delay_pct = 30;
  int snoop_delay_max = 40;
  int mem_backpressure = 70;

  // What the run did
  int mnt_started[3][3];
  int mask_writes;
  int quota_writes;
  int class_writes;
  int mbw_writes;

  function new();
    cycles = 20000;
  endfunction

  // The shared pool holds half again as many lines as its sets have ways,
  // so victims and back-invalidations are frequent
  virtual function void setup_pools();
    int weight;
    foreach (env.cores[c]) begin
      kl_core_seq seq;
      seq = env.cores[c].seq;
      if ($value$plusargs("AT_WEIGHT=%d", weight)) seq.w_atomic = weight;
      seq.shared_lines = env.num_slices * set_span * (env.num_ways + env.num_ways / 2);
      seq.shared_span = set_span;
      seq.shared_tag_base = 'h100;
      seq.own_lines = env.num_slices * 4;
      seq.own_span = set_span * 2;
      seq.own_set_base = set_span;
      seq.own_tag_base = 'h200 + 'h10 * c;
      seq.w_drop = 1;
      env.cores[c].set_class(c % num_classes);
      env.cores[c].cfg.random_on = 1;
    end
  endfunction

  virtual function void configure();
    foreach (env.mems[s]) begin
      env.mems[s].seq.set_backpressure(mem_backpressure);
      env.mems[s].cfg.rd_latency = 40;
      env.mems[s].cfg.wr_latency = 40;
      env.mems[s].cfg.rd_jitter  = 200;
      env.mems[s].cfg.wr_jitter  = 300;
      env.mems[s].cfg.rd_reorder = 1;
    end
    foreach (env.cores[c]) begin
      env.cores[c].cfg.snoop_delay_pct  = snoop_delay_pct;
      env.cores[c].cfg.snoop_delay_max  = snoop_delay_max;
      env.cores[c].credit_seq.delay_pct = 20;
      env.cores[c].credit_seq.delay_max = 12;
    end
    env.dev.cfg.bready_pct = 60;
    env.dev.cfg.rready_pct = 60;
    env.dev.cfg.hold_max   = 20;
  endfunction

  virtual function void configure_device();
    dev_seq.num_ids   = 8;
    dev_seq.hot_lines = 2;
    dev_seq.hot_pct   = 20;
    dev_seq.hint_pct  = 60;
    dev_seq.full_pct  = 40;
  endfunction

  function int pick(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  // A line of the core pools, for set/way and range operations
  function longint pool_line();
    longint lines[$];
    device_pool(lines);
    return lines[$urandom_range(lines.size()-1)];
  endfunction

  // Start one maintenance operation and wait for its done
  task one_maintenance();
    int op;
    int scope;
    int slice;
    int set;
    int way;
    longint first;
    longint last;
    longint swap;
    op = pick(1, 3);
    scope = $urandom_range(99) < 10 ? kl_mnt_seq::SCOPE_ALL :
        ($urandom_range(1) ? kl_mnt_seq::SCOPE_RANGE : kl_mnt_seq::SCOPE_SETWAY);
    first = pool_line();
    slice = env.amap.slice_of(first);
    set = env.amap.set_of(first);
    way = pick(0, env.num_ways - 1);
    last = first;
    if (scope == kl_mnt_seq::SCOPE_RANGE) begin
      // Half the ranges span a few lines, the others two pool lines
      if ($urandom_range(1)) last = first + pick(0, 4 * env.num_slices);
      else begin
        last = pool_line();
        if (last < first) begin
          swap  = first;
          first = last;
          last  = swap;
        end
      end
    end
    mnt_started[op-1][scope]++;
    mnt.run_op(op, scope, slice, set, way, first, last);
  endtask

  task maintenance_loop();
    while (!stopping && !env.hung) begin
      env.wait_cycles(pick(mnt_gap_min, mnt_gap_max));
      if (stopping || env.hung) break;
      one_maintenance();
    end
  endtask

  // Way masks and quotas of the classes in use, and the stash class
  task register_loop();
    int cls;
    int mask;
    while (!stopping && !env.hung) begin
      env.wait_cycles(pick(reg_gap_min, reg_gap_max));
      if (stopping || env.hung) break;
      cls = pick(0, num_classes - 1);
      case ($urandom_range(
          6
      ))
        0, 1, 2: begin
          mask = $urandom_range((1 << env.num_ways) - 1, 1);
          note($sformatf("way mask of class %0d set to %h", cls, mask));
          set_way_mask(cls, mask);
          mask_writes++;
        end
        3: begin
          note($sformatf("regulator settings of class %0d drawn again", cls));
          mbw_draw(cls);
          mbw_writes++;
        end
        4: begin
          int quota;
          quota = ($urandom_range(3) == 0) ? pick(1, 4) : pick(5, QUOTA_MAX);
          note($sformatf("quota of class %0d set to %0d", cls, quota));
          set_quota(cls, quota);
          quota_writes++;
        end
        5: begin
          int quota;
          quota = ($urandom_range(3) == 0) ? pick(1, 4) : pick(5, QUOTA_MAX);
          note($sformatf("quota of class %0d set to %0d", cls, quota));
          set_quota(cls, quota);
          quota_writes++;
        end
        default: begin
          note($sformatf("stash class set to %0d", cls));
          set_stash_class(cls);
          class_writes++;
        end
      endcase
    end
  endtask

  // Put every class back to all ways and the full quota. Half the runs also
  // stop regulating, which releases held asks during the drain.
  task restore_classes();
    bit unregulate;
    unregulate = $urandom_range(1);
    for (int cls = 0; cls < num_classes; cls++) begin
      set_way_mask(cls, (1 << env.num_ways) - 1);
      set_quota(cls, QUOTA_RESET);
      if (unregulate) mbw_set(cls, 0, 255, 63);
    end
  endtask

  // Nothing may stay active or away from its owner after the drain
  function void check_drained();
    env.check_credits_home();
    if (env.active_trackers() != 0)
      fail($sformatf("%0d trackers still active after the drain", env.active_trackers()));
    if (!env.dev.idle()) fail("the device still has bursts outstanding after the drain");
  endfunction

  function void stress_summary();
    longint delayed;
    delayed = 0;
    foreach (env.cores[c]) delayed += env.cores[c].snoops_delayed;
    for (int op = 0; op < 3; op++)
    note($sformatf(
         "maintenance op %0d: %0d set/way, %0d all, %0d range",
         op + 1,
         mnt_started[op][kl_mnt_seq::SCOPE_SETWAY],
         mnt_started[op][kl_mnt_seq::SCOPE_ALL],
         mnt_started[op][kl_mnt_seq::SCOPE_RANGE]
         ));
    note($sformatf(
         "%0d way-mask, %0d quota, %0d regulator and %0d stash-class writes, %0d snoop answers delayed",
         mask_writes,
         quota_writes,
         mbw_writes,
         class_writes,
         delayed
         ));
    note($sformatf("%0d scrub lookups in the model", env.sb.scrub_lookups));
    if (mnt.accepted == 0) fail("no maintenance operation ran");
    if (mask_writes + quota_writes == 0) fail("no class register changed during the run");
    if (delayed == 0 && snoop_delay_pct > 0) fail("no snoop answer was delayed");
    if (env.sb.scrub_lookups == 0) fail("patrol scrub made no lookup");
  endfunction

  // Registers, pools, models and the device bursts of one stretch
  task prepare(int length);
    mnt.setup();
    setup_registers();
    setup_pools();
    configure();
    set_stash_class(pick(0, num_classes - 1));
    mnt.scrub(1, pick(8, scrub_interval_max));

    dev_seq = new(env);
    device_pool(dev_seq.lines);
    configure_device();
    dev_seq.draw(length / 1000 * bursts_per_kcycle);
    note($sformatf(
         "stress: %0d cores, %0d device bursts over %0d lines, stash class %0d, %0d cycles",
         env.num_cores,
         dev_seq.drawn.size(),
         dev_seq.lines.size(),
         stash_class,
         length
         ));
  endtask

  // Run every source of traffic until the core traffic ends. The device
  // keeps sending its drawn bursts after that.
  task mixed(int length);
    stopping = 0;
    device_done = 0;
    fork
      begin
        dev_seq.run(length * 20);
        device_done = 1;
      end
    join_none
    fork
      begin
        traffic(length);
        stopping = 1;
      end
      maintenance_loop();
      register_loop();
    join
  endtask

  // No new requests, classes back to full, scrub off, then drain
  task wind_down();
    env.random_traffic(0);
    restore_classes();
    while (!device_done && !env.hung) env.wait_cycles(1);
    wait_device_idle();
    mnt.scrub(0);
    env.drain();
    check_drained();
    stash_summary();
    stress_summary();
    if (dev_seq.drawn.size() != 0) fail($sformatf("%0d bursts never sent", dev_seq.drawn.size()));
  endtask

  // Reset, the cycle count and the maintenance monitor
  task begin_run(kl_env env);
    super.run(env);
    void'($value$plusargs("CYCLES=%d", cycles));
    mnt = new(env, name);
    fork
      mnt.monitor();
    join_none
  endtask

  virtual task run(kl_env env);
    begin_run(env);
    prepare(cycles);
    mixed(cycles);
    wind_down();
  endtask
endclass

// Reset in the middle of the mixed traffic, with a flush running, then the
// mix again
class kl_test_stress_reset extends kl_test_stress;
  virtual task run(kl_env env);
    bit ok;
    bit [31:0] status;
    longint line;
    begin_run(env);

    // Core and device traffic with a flush of every line started
    prepare(cycles / 2);
    mixed(cycles / 2);
    env.random_traffic(1);
    mnt.start(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_ALL, 0, 0, 0, 0, 0, ok);
    env.wait_cycles(pick(20, 400));
    note($sformatf(
         "reset with the flush %s and %0d device bursts outstanding",
         mnt.running ? "running" : "done",
         env.dev.outstanding()
         ));
    env.random_traffic(0);
    dev_seq.stop = 1;

    // A request offered in the first cycle after the credits return
    env.reset();
    line = env.amap.make_line(0, 3, 'h7700);
    env.cores[0].issue(REQ_RD_SHARED, line);
    env.wait_ready();
    wait_core_idle(0);
    if (env.cores[0].first_req_cyc != env.cores[0].first_req_credit_cyc + 1)
      fail("the first request did not go in the cycle after the first credit");
    if (env.cores[0].get_data(line) != kl_mem_init(line))
      fail("read after reset returned wrong data");
    env.apb.read_ok(kl_mnt_seq::STATUS_ADDR, status);
    if (status != 0) fail($sformatf("maintenance status reads %h after reset", status));

    // The mix again on the registers' reset values
    env.sb.stash.set_stash_class(0, env.cyc);
    stash_class  = 0;
    mask_writes  = 0;
    quota_writes = 0;
    mbw_writes   = 0;
    prepare(cycles / 2);
    mixed(cycles / 2);
    wind_down();
  endtask
endclass

// Regulator measurements

// Read misses over consecutive new lines. The lines are set after the draw
// in this class, because the Verilator build calls the base class's
// post_randomize from the base class's draw.
class kl_mbw_stream_seq extends kl_stream_seq;
  longint next_line;

  function new(kl_addr_map amap, longint first_line);
    super.new(amap);
    next_line = first_line;
    w_rd_shared = 1;
    w_rd_unique = 0;
    gap_max = 0;
  endfunction

  virtual function bit draw();
    bit drawn;
    drawn = randomize();
    foreach (line[i]) line[i] = next_line++;
    return drawn;
  endfunction
endclass

// Let a core stream read misses in one class, up to 32 outstanding
function automatic void kl_mbw_stream(kl_env env, int core, int cls, longint first_line);
  kl_mbw_stream_seq seq;
  env.cores[core].set_class(cls);
  seq = new(env.amap, first_line);
  seq.cls_lo = cls;
  seq.cls_hi = cls;
  env.cores[core].seq = seq;
  env.cores[core].cfg.drop_after_read = 1;
  env.cores[core].cfg.max_outstanding = 32;
endfunction

// Lines that each slice charges each class, seen at the grant probes. The
// meter keeps the settings that every slice uses, from the APB writes, and
// checks the charge bound over each stretch between two setting changes.
class kl_mbw_meter;
  kl_env env;
  kl_test_base test;
  int num_slices;
  longint cyc;
  bit quiet;

  // Settings in use by the slices, and writes on their way to them
  int used[KL_NUM_CLASSES];
  int pending_value[$];
  int pending_cls[$];
  longint pending_cyc[$];

  // Lines and grants since reset, and whether the class is held now
  longint charged[][KL_NUM_CLASSES];
  longint grants[][KL_NUM_CLASSES];
  bit held_now[][KL_NUM_CLASSES];

  // Window of a fixed length from the first held ask after arming
  bit armed[KL_NUM_CLASSES];
  longint window[KL_NUM_CLASSES];
  longint held_at[][KL_NUM_CLASSES];
  longint window_base[][KL_NUM_CLASSES];
  longint window_lines[][KL_NUM_CLASSES];
  bit window_done[][KL_NUM_CLASSES];

  // Stretch since the last setting change of each class
  longint step_start[KL_NUM_CLASSES];
  longint step_base[][KL_NUM_CLASSES];
  int steps_checked;
  real least_room;

  // First grant after EN was cleared, and whether asks were held just before
  longint released_at[KL_NUM_CLASSES];
  bit held_at_release[][KL_NUM_CLASSES];
  longint first_grant[][KL_NUM_CLASSES];

  function new(kl_env env, kl_test_base test);
    this.env = env;
    this.test = test;
    num_slices = env.num_slices;
    charged = new[num_slices];
    grants = new[num_slices];
    held_now = new[num_slices];
    held_at = new[num_slices];
    window_base = new[num_slices];
    window_lines = new[num_slices];
    window_done = new[num_slices];
    step_base = new[num_slices];
    held_at_release = new[num_slices];
    first_grant = new[num_slices];
    quiet = 0;
    clear();
  endfunction

  // Reset values of the block
  function void clear();
    pending_value.delete();
    pending_cls.delete();
    pending_cyc.delete();
    for (int c = 0; c < KL_NUM_CLASSES; c++) begin
      used[c] = KL_MBW_RESET;
      armed[c] = 0;
      window[c] = 0;
      step_start[c] = 0;
      released_at[c] = -1;
      for (int s = 0; s < num_slices; s++) begin
        charged[s][c] = 0;
        grants[s][c] = 0;
        held_now[s][c] = 0;
        held_at[s][c] = -1;
        window_base[s][c] = 0;
        window_lines[s][c] = 0;
        window_done[s][c] = 0;
        step_base[s][c] = 0;
        held_at_release[s][c] = 0;
        first_grant[s][c] = -1;
      end
    end
    steps_checked = 0;
    least_room = 1.0e9;
    cyc = 0;
  endfunction

  function int rate_of(int value);
    return (value >> KL_MBW_RATE_LSB) & 'hFF;
  endfunction

  function int burst_of(int value);
    return (value >> KL_MBW_BURST_LSB) & 'h3F;
  endfunction

  function bit en_of(int value);
    return value[KL_MBW_EN_BIT];
  endfunction

  // Sample just before the models, as the coverage collector does
  task run();
    forever begin
      @(posedge env.sys.clk);
      #(SAMPLE_DELAY - 1);
      if (env.in_reset) clear();
      else sample (env.cyc + 1);
    end
  endtask

  function void sample (longint now);
    cyc = now;
    apply_settings();
    for (int s = 0; s < num_slices; s++) sample_slice(s);
    snoop_apb();
  endfunction

  // Measure from the next held ask of the class, for the given cycles
  function void arm(int cls, longint cycles);
    armed[cls]  = 1;
    window[cls] = cycles;
    for (int s = 0; s < num_slices; s++) begin
      held_at[s][cls] = -1;
      window_done[s][cls] = 0;
      window_lines[s][cls] = 0;
    end
  endfunction

  function void disarm(int cls);
    armed[cls] = 0;
  endfunction

  function bit all_held(int cls);
    for (int s = 0; s < num_slices; s++) if (held_at[s][cls] < 0) return 0;
    return 1;
  endfunction

  function bit all_done(int cls);
    for (int s = 0; s < num_slices; s++) if (!window_done[s][cls]) return 0;
    return 1;
  endfunction

  // Settings that the slices use from this cycle on
  function void apply_settings();
    while (pending_cyc.size() != 0 && pending_cyc[0] <= cyc) begin
      int cls;
      int value;
      cls   = pending_cls.pop_front();
      value = pending_value.pop_front();
      void'(pending_cyc.pop_front());
      close_step(cls);
      if (en_of(used[cls]) && !en_of(value)) begin
        released_at[cls] = cyc;
        for (int s = 0; s < num_slices; s++) begin
          held_at_release[s][cls] = held_now[s][cls];
          first_grant[s][cls] = -1;
        end
      end
      used[cls] = value;
    end
  endfunction

  // Check the stretch that ends before this cycle and start the next one
  function void close_step(int cls);
    longint cycles;
    longint lines;
    real bound;
    cycles = cyc - step_start[cls];
    if (en_of(used[cls]) && cycles > 0) begin
      for (int s = 0; s < num_slices; s++) begin
        lines = charged[s][cls] - step_base[s][cls];
        bound = burst_of(used[cls]) + 3 + real'(cycles) * (rate_of(used[cls]) + 1) / 256.0;
        steps_checked++;
        if (bound - lines < least_room) least_room = bound - lines;
        if (!quiet)
          $display(
              "[TEST] slice %0d class %0d at RATE %0d BURST %0d: %0d lines in %0d cycles, bound %0.1f",
              s,
              cls,
              rate_of(
                  used[cls]
              ),
              burst_of(
                  used[cls]
              ),
              lines,
              cycles,
              bound
          );
        if (real'(lines) > bound)
          test.fail($sformatf(
                    "slice %0d charged class %0d %0d lines in %0d cycles at RATE %0d BURST %0d, above the bound of %0.1f",
                    s,
                    cls,
                    lines,
                    cycles,
                    rate_of(
                        used[cls]
                    ),
                    burst_of(
                        used[cls]
                    ),
                    bound
                    ));
      end
    end
    step_start[cls] = cyc;
    for (int s = 0; s < num_slices; s++) step_base[s][cls] = charged[s][cls];
  endfunction

  // Check every open stretch, as the settings stand now
  function void close_all();
    for (int c = 0; c < KL_NUM_CLASSES; c++) close_step(c);
  endfunction

  function void sample_slice(int s);
    virtual kl_probe_if vif;
    int cls;
    vif = env.probes[s].vif;

    // Held asks before this cycle's grant is counted
    for (int c = 0; c < KL_NUM_CLASSES; c++) begin
      held_now[s][c] = vif.mbw_ask_cls[c] === 1'b1 && vif.mbw_allow[c] === 1'b0;
      if (armed[c] && held_at[s][c] < 0 && held_now[s][c]) begin
        held_at[s][c] = cyc;
        window_base[s][c] = charged[s][c];
      end
    end

    if (vif.mbw_gnt_valid === 1'b1) begin
      cls = vif.mbw_gnt_cls;
      charged[s][cls] += vif.mbw_gnt_rd + vif.mbw_gnt_wr;
      grants[s][cls]++;
      if (released_at[cls] >= 0 && first_grant[s][cls] < 0) first_grant[s][cls] = cyc;
    end

    // Close the window after its last cycle
    for (int c = 0; c < KL_NUM_CLASSES; c++) begin
      if (!armed[c] || held_at[s][c] < 0 || window_done[s][c]) continue;
      if (cyc >= held_at[s][c] + window[c] - 1) begin
        window_lines[s][c] = charged[s][c] - window_base[s][c];
        window_done[s][c]  = 1;
      end
    end
  endfunction

  // Wait until no slice has an ask of the class waiting
  task wait_no_asks(int cls, int limit);
    longint start_cyc;
    int calm;
    start_cyc = env.cyc;
    calm = 0;
    while (calm < 4 && !env.hung) begin
      bit asking;
      asking = 0;
      for (int s = 0; s < num_slices; s++)
      if (env.probes[s].vif.mbw_ask_cls[cls] === 1'b1) asking = 1;
      calm = asking ? 0 : calm + 1;
      if (env.cyc - start_cyc > limit) begin
        test.fail($sformatf("class %0d still has asks waiting after %0d cycles", cls, limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Settings writes complete here and are used two cycles later
  function void snoop_apb();
    virtual kl_apb_if vif;
    int addr;
    vif = env.apb.vif;
    if (!(vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 &&
          vif.pwrite === 1'b1 && vif.pslverr !== 1'b1))
      return;
    addr = int'(vif.paddr) & ~3;
    if (addr < KL_REG_MBW_BASE || addr >= KL_REG_MBW_BASE + 4 * KL_NUM_CLASSES) return;
    pending_cls.push_back((addr - KL_REG_MBW_BASE) / 4);
    pending_value.push_back(int'(vif.pwdata) & ((1 << (KL_MBW_EN_BIT + 1)) - 1) & ~'hC000);
    pending_cyc.push_back(cyc + 2);
  endfunction
endclass

// Steps shared by the rate and isolation runs
class kl_test_mbw_base extends kl_test_base;
  kl_mbw_meter meter;

  virtual task run(kl_env env);
    super.run(env);
    meter = new(env, this);
    fork
      meter.run();
    join_none
  endtask

  // Charged-line counters of a class in a slice, read together
  task read_charged(int slice, int cls, output longint lines, output longint held,
                    output longint at);
    longint rd;
    longint wr;
    at = env.cyc;
    mbw_read(slice, cls, rd, wr, held);
    lines = rd + wr;
  endtask
endclass

// Lines charged per cycle per slice to regulated classes with more demand
// than their rate. RATE 0, 15 and 31 run together in three classes, then
// RATE 95 alone with the whole quota.
class kl_test_mbw_rate extends kl_test_mbw_base;
  int window = 20000;
  int burst = 3;
  int hold_limit = 5000;

  // Classes of the running phase, with their rate and quota
  int classes[$];
  int rates[$];
  int quotas[$];

  virtual task run(kl_env env);
    super.run(env);
    note($sformatf(
         "%0d cores, memory round trip %0d cycles", env.num_cores, env.mems[0].cfg.rd_latency));

    classes = {};
    rates   = {};
    quotas  = {};
    add_class(1, 0, 4);
    add_class(2, 15, 20);
    add_class(3, 31, 37);
    run_phase(0);

    classes = {};
    rates   = {};
    quotas  = {};
    add_class(4, 95, 61);
    run_phase(1);
  endtask

  function void add_class(int cls, int rate, int quota);
    classes.push_back(cls);
    rates.push_back(rate);
    quotas.push_back(quota);
  endfunction

  // Cores in proportion to the quotas, at least one each, the rest to the last
  function void share_cores(ref int owner[]);
    int total;
    int next;
    total = 0;
    foreach (quotas[i]) total += quotas[i];
    owner = new[env.num_cores];
    next  = 0;
    foreach (classes[i]) begin
      int count;
      if (i == classes.size() - 1) count = env.num_cores - next;
      else count = (env.num_cores * quotas[i] + total / 2) / total;
      if (count < 1) count = 1;
      for (int k = 0; k < count && next < env.num_cores; k++) owner[next++] = i;
    end
  endfunction

  task run_phase(int phase);
    int owner[];
    longint apb_start[int];
    longint apb_lines[int];
    longint apb_held[int];
    longint apb_cycles[int];
    longint start_cyc;
    longint first_read;

    // Quotas and settings, used two cycles after the write
    foreach (classes[i]) begin
      set_quota(classes[i], quotas[i]);
      mbw_set(classes[i], 1, rates[i], burst);
    end
    env.wait_cycles(2);
    foreach (classes[i]) meter.arm(classes[i], window);

    share_cores(owner);
    foreach (owner[c]) begin
      kl_mbw_stream(env, c, classes[owner[c]], longint'(phase * 16 + c + 1) << 24);
      env.cores[c].cfg.random_on = 1;
    end
    foreach (classes[i]) begin
      int count;
      count = 0;
      foreach (owner[c]) if (owner[c] == i) count++;
      note($sformatf(
           "class %0d at RATE %0d BURST %0d, quota %0d, %0d cores streaming",
           classes[i],
           rates[i],
           burst,
           quotas[i],
           count
           ));
    end

    // Every slice must hold every class before the counters are read
    start_cyc = env.cyc;
    while (!env.hung && env.cyc - start_cyc < hold_limit) begin
      bit held;
      held = 1;
      foreach (classes[i]) if (!meter.all_held(classes[i])) held = 0;
      if (held) break;
      env.wait_cycles(1);
    end
    foreach (classes[i])
      for (int s = 0; s < env.num_slices; s++)
        if (meter.held_at[s][classes[i]] < 0)
          fail($sformatf(
               "slice %0d never held class %0d within %0d cycles", s, classes[i], hold_limit));
        else
          note($sformatf(
               "slice %0d first held class %0d at cycle %0d",
               s,
               classes[i],
               meter.held_at[s][classes[i]]
               ));

    // Counters over APB across the window, keyed by slice and class
    first_read = env.cyc;
    for (int s = 0; s < env.num_slices; s++)
      foreach (classes[i]) begin
        int key;
        longint lines;
        longint held;
        longint at;
        key = s * KL_NUM_CLASSES + classes[i];
        read_charged(s, classes[i], lines, held, at);
        apb_start[key] = at;
        apb_lines[key] = lines;
        apb_held[key]  = held;
      end
    while (!env.hung && env.cyc < first_read + window) begin
      env.wait_cycles(100);
      if ((env.cyc - first_read) % 5000 < 100)
        note($sformatf(
             "%0d cycles of the window, %0d trackers active",
             env.cyc - first_read,
             env.active_trackers()
             ));
    end
    for (int s = 0; s < env.num_slices; s++)
      foreach (classes[i]) begin
        int key;
        longint lines;
        longint held;
        longint at;
        key = s * KL_NUM_CLASSES + classes[i];
        read_charged(s, classes[i], lines, held, at);
        apb_cycles[key] = at - apb_start[key];
        apb_lines[key]  = lines - apb_lines[key];
        apb_held[key]   = held - apb_held[key];
      end

    // Windows at the probes end by now, since every class was held first
    start_cyc = env.cyc;
    while (!env.hung && env.cyc - start_cyc < window) begin
      bit done;
      done = 1;
      foreach (classes[i]) if (!meter.all_done(classes[i])) done = 0;
      if (done) break;
      env.wait_cycles(10);
    end

    // Stop, release every held ask and drain
    env.random_traffic(0);
    foreach (classes[i]) mbw_set(classes[i], 0, rates[i], burst);
    env.drain();
    foreach (classes[i]) meter.disarm(classes[i]);

    foreach (classes[i]) begin
      real worst;
      worst = 0.0;
      for (int s = 0; s < env.num_slices; s++) begin
        int key;
        key = s * KL_NUM_CLASSES + classes[i];
        if (meter.window_done[s][classes[i]])
          judge("probes", s, i, meter.window_lines[s][classes[i]], window, worst);
        else
          fail($sformatf("the probe window of class %0d in slice %0d did not end", classes[i], s));
        judge("APB", s, i, apb_lines[key], apb_cycles[key], worst);
        $display("[TEST] slice %0d class %0d held in %0d of %0d cycles (SREG_MBW_HELD)", s,
                 classes[i], apb_held[key], apb_cycles[key]);
      end
      $display(
          "[TEST] class %0d RATE %0d: largest deviation %0.1f lines over %0d slices, allowed %0.1f",
          classes[i], rates[i], worst, env.num_slices, allowed_lines(i, window));
    end
  endtask

  function real allowed_lines(int index, longint cycles);
    real allowed;
    allowed = 0.02 * real'(cycles) * (rates[index] + 1) / 256.0;
    if (allowed < burst + 3) allowed = burst + 3;
    return allowed;
  endfunction

  // Lines against the rate, within 2% or BURST + 3 lines, whichever is larger
  function void judge(string source, int slice, int index, longint lines, longint cycles,
                      ref real worst);
    real expected;
    real allowed;
    real deviation;
    if (cycles <= 0) begin
      fail($sformatf("no %s window for class %0d in slice %0d", source, classes[index], slice));
      return;
    end
    expected  = real'(cycles) * (rates[index] + 1) / 256.0;
    allowed   = allowed_lines(index, cycles);
    deviation = real'(lines) - expected;
    if (deviation < 0) deviation = -deviation;
    if (deviation > worst) worst = deviation;
    $display(
        "[TEST] slice %0d class %0d RATE %0d (%s): %0d lines in %0d cycles, %0.5f per cycle, target %0.5f, off by %0.1f lines (allowed %0.1f)",
        slice, classes[index], rates[index], source, lines, cycles, real'(lines) / real'(cycles),
        (rates[index] + 1) / 256.0, deviation, allowed);
    if (deviation > allowed)
      fail($sformatf(
           "slice %0d charged class %0d %0d lines in %0d cycles (%s), %0.1f from the rate's %0.1f",
           slice,
           classes[index],
           lines,
           cycles,
           source,
           deviation,
           expected
           ));
  endfunction
endclass

// Mean miss latency of one sparse core of class 0 while 15 cores of class 1
// stream misses, against a memory with one line per cycle for the whole block
class kl_test_mbw_isolation extends kl_test_mbw_base;
  bit regulated = 1;
  int rate = 15;
  int burst = 3;
  int quota_probe = 4;
  int quota_stream = 56;
  int round_trip = 128;
  int samples = 32;
  int gap = 16;
  int warmup = 2000;
  real limit = 1.25;

  // One read miss at a time from core 0, each to a line no core used before
  task sparse_misses(string label, longint tag_base, output real mean);
    longint total;
    int worst;
    int best;
    total = 0;
    worst = 0;
    best  = 1 << 30;
    for (int i = 0; i < samples && !env.hung; i++) begin
      kl_core_req r;
      longint start_cyc;
      int latency;
      r = new();
      r.op = REQ_RD_SHARED;
      r.cls = 0;
      r.line = env.amap.make_line(
          i % env.num_slices,
          (i / env.num_slices) % env.num_sets,
          tag_base + i / (env.num_slices * env.num_sets)
      );
      env.cores[0].directed_q.push_back(r);
      start_cyc = env.cyc;
      while (!(r.sent && r.have_beat0) && !env.hung && env.cyc - start_cyc < 20000)
      env.wait_cycles(1);
      if (!(r.sent && r.have_beat0)) begin
        fail($sformatf("%s miss of line %h got no data", label, r.line));
        break;
      end
      latency = int'(env.cyc - r.sent_cyc);
      total += latency;
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
      wait_core_idle(0, 20000);
      env.wait_cycles(gap);
    end
    mean = real'(total) / real'(samples);
    $display("[TEST] %s class 0 miss latency over %0d misses: mean %0.1f, min %0d, max %0d cycles",
             label, samples, mean, best, worst);
  endtask

  virtual task run(kl_env env);
    real unloaded;
    real loaded;
    real ratio;
    longint base[];
    longint start_cyc;
    real lowest;
    real highest;
    super.run(env);

    // Every tracker's read and every buffered write of every slice can be
    // queued for service ahead of a burst
    env.sb.set_env_limits(round_trip + 1 + (TRK_NUM + EVB_NUM) * env.num_slices, 64, 16);
    env.mem_shared_limit(256, 0);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = round_trip;
      env.mems[s].cfg.wr_latency = round_trip;
    end

    set_quota(0, quota_probe);
    set_quota(1, quota_stream);
    if (regulated) mbw_set(1, 1, rate, burst);
    note($sformatf(
         "class 1 %s, quota %0d, class 0 quota %0d",
         regulated ? $sformatf(
             "at RATE %0d BURST %0d", rate, burst
         ) : "unregulated",
         quota_stream,
         quota_probe
         ));
    env.cores[0].set_class(0);
    env.cores[0].cfg.drop_after_read = 1;
    for (int c = 1; c < env.num_cores; c++) kl_mbw_stream(env, c, 1, longint'(c + 1) << 24);

    sparse_misses("unloaded", 'h3000, unloaded);

    note($sformatf("%0d cores of class 1 stream read misses", env.num_cores - 1));
    for (int c = 1; c < env.num_cores; c++) env.cores[c].cfg.random_on = 1;
    env.wait_cycles(warmup);

    base = new[env.num_slices];
    foreach (base[s]) base[s] = meter.charged[s][1];
    start_cyc = env.cyc;
    sparse_misses("loaded", 'h3400, loaded);

    // Class 1's charge while class 0 was measured
    lowest  = 1.0e9;
    highest = 0.0;
    foreach (base[s]) begin
      real per_cycle;
      per_cycle = real'(meter.charged[s][1] - base[s]) / real'(env.cyc - start_cyc);
      if (per_cycle < lowest) lowest = per_cycle;
      if (per_cycle > highest) highest = per_cycle;
    end
    $display(
        "[TEST] class 1 charged %0.4f to %0.4f lines per cycle per slice, memory queue peak %0d lines",
        lowest, highest, env.mem_service.peak);

    env.random_traffic(0);
    if (regulated) mbw_set(1, 0, rate, burst);
    env.drain();

    ratio = loaded / unloaded;
    $display(
        "[TEST] class 0 mean miss latency %0.1f cycles loaded against %0.1f unloaded, ratio %0.3f (%s %0.2f)",
        loaded, unloaded, ratio, regulated ? "limit" : "must exceed", limit);
    if (regulated && ratio > limit)
      fail($sformatf(
           "class 0's miss latency rose %0.3f times with class 1 regulated, above %0.2f",
           ratio,
           limit
           ));
    if (!regulated && ratio <= limit)
      fail($sformatf(
           "class 0's miss latency rose only %0.3f times with class 1 unregulated, so the run cannot tell the regulator's effect",
           ratio
           ));
  endtask
endclass

// The same run with class 1 unregulated, which must exceed the limit
class kl_test_mbw_isolation_open extends kl_test_mbw_isolation;
  function new();
    regulated = 0;
  endfunction
endclass

// Setting changes under traffic, each stretch between changes against the
// charge bound, with device writes charged to a regulated stash class
class kl_test_mbw_rate_steps extends kl_test_stash_base;
  kl_mbw_meter meter;
  int step = 3000;
  int device_lines = 48;
  int release_limit = 20;

  // Unhinted whole-line writes to lines that are not resident, each only charged
  task device_writes();
    for (int i = 0; i < device_lines && !env.hung; i++) begin
      longint line;
      line = env.amap.make_line(i % env.num_slices, (3 * i) % env.num_sets, 'h5000 + i);
      while (env.dev.outstanding() >= 4 && !env.hung) env.wait_cycles(1);
      env.dev.send(line_write(i % 4, line, random_line(), '1, 0));
    end
  endtask

  // Wait until the class is held in slice 0, or give up
  task wait_held(int cls, int limit);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!meter.held_now[0][cls] && !env.hung && env.cyc - start_cyc < limit) env.wait_cycles(1);
  endtask

  virtual task run(kl_env env);
    longint rd;
    longint wr;
    longint held_before;
    longint held_after;
    bit held_any;
    super.run(env);
    meter = new(env, this);
    fork
      meter.run();
    join_none

    set_stash_class(2);
    set_quota(1, 48);
    set_quota(2, 8);
    foreach (env.cores[c]) kl_mbw_stream(env, c, 1, longint'(c + 1) << 24);

    // Full balance of 64 lines, cut to 4 before any traffic
    mbw_set(1, 1, 31, 63);
    env.wait_cycles(8);
    mbw_set(1, 1, 31, 3);
    mbw_set(2, 1, 15, 3);
    env.wait_cycles(2);
    note("class 1 streams, class 2 takes device writes");
    env.random_traffic(1);
    fork
      device_writes();
    join_none
    env.wait_cycles(step);

    mbw_set(1, 1, 95, 3);
    env.wait_cycles(step);

    // Stop until the balance is full again
    note("class 1 stops until its balance refills");
    env.random_traffic(0);
    meter.wait_no_asks(1, 20000);
    env.wait_cycles(32);
    env.random_traffic(1);

    mbw_set(1, 1, 7, 3);
    env.wait_cycles(step);

    // Release the held asks by clearing EN
    wait_held(1, 2000);
    mbw_set(1, 0, 7, 3);
    env.wait_cycles(release_limit + 4);
    held_any = 0;
    for (int s = 0; s < env.num_slices; s++) begin
      longint waited;
      if (!meter.held_at_release[s][1]) continue;
      held_any = 1;
      waited   = meter.first_grant[s][1] - meter.released_at[1];
      $display("[TEST] slice %0d: held class 1 granted %0d cycles after EN cleared (limit %0d)", s,
               waited, release_limit);
      if (meter.first_grant[s][1] < 0 || waited > release_limit)
        fail($sformatf(
             "slice %0d granted no held ask of class 1 within %0d cycles of EN cleared",
             s,
             release_limit
             ));
    end
    if (!held_any) fail("class 1 had no held ask when EN was cleared");

    // An unregulated class is never counted as held
    mbw_read(0, 1, rd, wr, held_before);
    env.wait_cycles(1000);
    mbw_read(0, 1, rd, wr, held_after);
    $display("[TEST] SREG_MBW_HELD of class 1 in slice 0 after EN cleared: %0d, then %0d",
             held_before, held_after);
    if (held_after != held_before)
      fail($sformatf(
           "SREG_MBW_HELD of unregulated class 1 rose from %0d to %0d", held_before, held_after));

    env.random_traffic(0);
    wait_device_idle();
    mbw_set(2, 0, 15, 3);
    env.drain();
    meter.close_all();
    $display("[TEST] %0d stretches checked against the bound, least room %0.1f lines",
             meter.steps_checked, meter.least_room);
    if (meter.steps_checked == 0) fail("no stretch of a regulated class was checked");
  endtask
endclass

function automatic kl_test_base kl_make_mbw_perf_test(string name);
  case (name)
    "mbw_rate": begin
      kl_test_mbw_rate t = new();
      return t;
    end
    "mbw_rate_steps": begin
      kl_test_mbw_rate_steps t = new();
      return t;
    end
    "mbw_isolation": begin
      kl_test_mbw_isolation t = new();
      return t;
    end
    "mbw_isolation_open": begin
      kl_test_mbw_isolation_open t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

// Common test steps

class kl_test_base;
  string name;
  kl_env env;
  int errors;

  virtual task run(kl_env env);
    this.env = env;
    start();
  endtask

  // Steps after the test body and before the final checks
  virtual task wind_up();
  endtask

  // Compare memory with the model's value of every line it knows. Call it
  // once every line is clean, because a dirty line is ahead of memory.
  function int compare_memory_image();
    int compared;
    compared = 0;
    foreach (env.sb.latest[line]) begin
      if (env.sb.unknown.exists(line) || env.sb.refused.exists(line)) continue;
      compared++;
      if (env.store.read(line) != env.sb.value_of(line))
        fail($sformatf("memory holds line %h with bits %h differing from the model", line,
                       env.store.read(line) ^ env.sb.value_of(line)));
    end
    note($sformatf("memory image: %0d lines compared with the model", compared));
    return compared;
  endfunction

  function void fail(string msg);
    errors++;
    env.errors++;
    $error("[TEST] %s: %s", name, msg);
  endfunction

  function void must_cover(string names[$]);
    foreach (names[i]) env.must_cover.push_back(names[i]);
  endfunction

  function void note(string msg);
    $display("[TEST] %0d: %s", env.cyc, msg);
  endfunction

  // Reset the block and wait for its credits
  task start();
    env.reset();
    env.wait_ready();
  endtask

  // Lines of one slice and set, with tags counting up from base
  function void same_set_lines(int slice, int set, int count, longint base, ref longint lines[$]);
    for (int i = 0; i < count; i++) lines.push_back(env.amap.make_line(slice, set, base + i));
  endfunction

  // A spread of lines over every slice and a range of sets
  function void spread_lines(int count, int set_span, longint tag_base, ref longint lines[$]);
    int slice;
    int set;
    for (int i = 0; i < count; i++) begin
      slice = i % env.num_slices;
      set   = (i / env.num_slices) % set_span;
      lines.push_back(env.amap.make_line(slice, set, tag_base + i / (env.num_slices * set_span)));
    end
  endfunction

  // Wait until one core has nothing outstanding
  task wait_core_idle(int core, int limit = 5000);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!env.cores[core].idle() && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("core %0d still busy after %0d cycles", core, limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Issue one request and wait for it to finish
  task request(int core, int op, longint line, int cls = -1, int limit = 20000);
    env.cores[core].issue(op, line, cls);
    env.wait_cycles(1);
    wait_core_idle(core, limit);
  endtask

  // Register access that mirrors class settings into the scoreboard
  task set_way_mask(int cls, int mask);
    bit err;
    env.apb.write(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * cls, mask, err);
    if (err) fail($sformatf("way mask %h of class %0d refused", mask, cls));
    else env.sb.set_way_mask(cls, mask);
  endtask

  task set_quota(int cls, int quota);
    bit err;
    env.apb.write(REG_QUOTA_BASE + REG_CLASS_STRIDE * cls, quota, err);
    if (err) fail($sformatf("quota %0d of class %0d refused", quota, cls));
    else env.sb.set_quota(cls, quota);
  endtask

  task set_epoch_log2(int n);
    bit err;
    env.apb.write(REG_EPOCH_LOG2, n, err);
    if (err) fail($sformatf("epoch size %0d refused", n));
    else env.sb.set_epoch_log2(n);
  endtask

  // Regulator settings of one class: RATE, BURST and EN
  task mbw_set(int cls, bit en, int rate, int burst);
    bit err;
    bit [31:0] value;
    value = 0;
    value[KL_MBW_RATE_LSB+:8] = rate[7:0];
    value[KL_MBW_BURST_LSB+:6] = burst[5:0];
    value[KL_MBW_EN_BIT] = en;
    env.apb.write(16'(KL_REG_MBW_BASE + 4 * cls), value, err);
    if (err) fail($sformatf("regulator settings %h of class %0d refused", value, cls));
    else note($sformatf("class %0d regulator EN %0d RATE %0d BURST %0d", cls, en, rate, burst));
  endtask

  // Charged-line and held-cycle counters of one class in one slice
  task mbw_read(int slice, int cls, output longint rd, output longint wr, output longint held);
    bit [31:0] value;
    read_slice_reg(slice, KL_SREG_MBW_RD + cls, value);
    rd = value;
    read_slice_reg(slice, KL_SREG_MBW_WR + cls, value);
    wr = value;
    read_slice_reg(slice, KL_SREG_MBW_HELD + cls, value);
    held = value;
  endtask

  // Counters against the model's prediction, once the block is idle
  task mbw_expect_counters();
    env.check_mbw_counters();
  endtask

  function bit [15:0] slice_reg(int slice, int word);
    return REG_SLICE_BASE + REG_SLICE_STRIDE * slice + 4 * word;
  endfunction

  task read_slice_reg(int slice, int word, output bit [31:0] value);
    env.apb.read_ok(slice_reg(slice, word), value);
  endtask

  function void expect_state(int core, longint line, kl_line_state_e want);
    kl_line_state_e got;
    got = env.cores[core].get_state(line);
    if (got != want)
      fail($sformatf(
           "core %0d holds line %h in %s, expected %s", core, line, got.name(), want.name()));
  endfunction
endclass

// Maintenance tests

// Steps shared by the maintenance tests
class kl_test_mnt_smoke_base extends kl_test_base;
  localparam int OP_CLEAN = 1;
  localparam int OP_INV = 2;
  localparam int OP_FLUSH = 3;
  localparam int SCOPE_SETWAY = 0;
  localparam int SCOPE_ALL = 1;
  localparam int SCOPE_RANGE = 2;

  // Done monitor that reports to the model, and the fields last written
  kl_mnt_seq seq;
  int sw_slice;
  int sw_set;
  int sw_way;
  longint range_first;
  longint range_last;

  virtual task run(kl_env env);
    super.run(env);
    watch_done();
  endtask

  // Report done to the model from the first cycle irq is high
  task watch_done();
    seq = new(env, name);
    fork
      seq.monitor();
    join_none
    seq.setup();
  endtask

  // Start an operation and report whether it was refused. The done bit of
  // the interrupt status is cleared first, because irq marks done for the
  // model and a start leaves that bit alone.
  task mnt_start(int op, int scope, output bit refused);
    env.apb.write_ok(REG_IRQ_STATUS, 1 << IRQ_MNT_DONE_BIT);
    env.apb.write(REG_MNT_CTRL, (1 << 31) | (scope << 2) | op, refused);
    if (refused) return;
    seq.running = 1;
    seq.start_cyc = env.cyc;
    env.sb.mnt_begin(op, scope, sw_slice, sw_set, sw_way, range_first, range_last, env.cyc);
  endtask

  task mnt_set_way(int slice, int set, int way);
    env.apb.write_ok(REG_MNT_SETWAY, (slice << 24) | (way << 16) | set);
    sw_slice = slice;
    sw_set = set;
    sw_way = way;
  endtask

  task mnt_range(longint first, longint last);
    env.apb.write_ok(REG_MNT_START_LO, first[25:0] << 6);
    env.apb.write_ok(REG_MNT_START_HI, first[37:26]);
    env.apb.write_ok(REG_MNT_END_LO, last[25:0] << 6);
    env.apb.write_ok(REG_MNT_END_HI, last[37:26]);
    range_first = first;
    range_last = last;
  endtask

  // Poll for done and return the cycles since the start
  task mnt_wait_done(string what, output longint cycles, input int limit = 200000);
    bit [31:0] status;
    longint start_cyc;
    start_cyc = env.cyc;
    cycles = -1;
    while (!env.hung) begin
      env.apb.read_ok(REG_MNT_STATUS, status);
      if (status[1]) begin
        cycles = env.cyc - start_cyc;
        if (status[0]) fail($sformatf("%s: busy and done both set", what));
        note($sformatf("%s: done after about %0d cycles", what, cycles));
        return;
      end
      if (!status[0]) begin
        fail($sformatf("%s: neither busy nor done", what));
        return;
      end
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("%s: not done within %0d cycles", what, limit));
        return;
      end
      env.wait_cycles(8);
    end
  endtask

  // Run one operation to completion
  task mnt_run(string what, int op, int scope, output longint cycles);
    bit refused;
    note($sformatf("%s: op %0d scope %0d", what, op, scope));
    mnt_start(op, scope, refused);
    cycles = -1;
    if (refused) begin
      fail($sformatf("%s: start refused", what));
      return;
    end
    mnt_wait_done(what, cycles);
  endtask

  function void expect_memory(string what, longint line, bit [LINE_BITS-1:0] value);
    bit [LINE_BITS-1:0] held;
    held = env.store.read(line);
    if (held != value) fail($sformatf("%s: memory holds a different value for line %h", what, line));
  endfunction

  // Fill a line dirty into the array and leave no core holding it
  task fill_dirty(int core, longint line, output bit [LINE_BITS-1:0] value);
    request(core, REQ_RD_UNIQUE, line);
    env.cores[core].store(line);
    value = env.cores[core].get_data(line);
    request(core, REQ_WRITEBACK, line);
  endtask

  // Fill a line and keep it modified in a core
  task fill_modified(int core, longint line, output bit [LINE_BITS-1:0] value);
    request(core, REQ_RD_UNIQUE, line);
    env.cores[core].store(line);
    value = env.cores[core].get_data(line);
  endtask
endclass

// Every operation and scope on a few lines, checked in memory and cores
class kl_test_mnt_smoke extends kl_test_mnt_smoke_base;
  virtual task run(kl_env env);
    longint held_m;
    longint dirty;
    longint shared_line;
    longint cycles;
    bit [LINE_BITS-1:0] held_value;
    bit [LINE_BITS-1:0] dirty_value;
    bit [LINE_BITS-1:0] old_value;
    bit [31:0] value;
    bit refused;
    int way;
    super.run(env);

    held_m = env.amap.make_line(0, 3, 'h100);
    dirty = env.amap.make_line(env.num_slices - 1, 5, 'h101);
    shared_line = env.amap.make_line(0, 7, 'h102);

    // Refusals
    note("starts with reserved fields are refused");
    mnt_start(0, SCOPE_ALL, refused);
    if (!refused) fail("start with op 0 was not refused");
    mnt_start(OP_CLEAN, 3, refused);
    if (!refused) fail("start with scope 3 was not refused");
    mnt_set_way(0, 0, env.num_ways);
    mnt_start(OP_CLEAN, SCOPE_SETWAY, refused);
    if (!refused) fail("set/way start with a way outside the build was not refused");
    mnt_range(200, 100);
    mnt_start(OP_CLEAN, SCOPE_RANGE, refused);
    if (!refused) fail("range start with its last line below its first was not refused");
    env.apb.read_ok(REG_MNT_STATUS, value);
    if (value != 0) fail($sformatf("REG_MNT_STATUS reads %h after refused starts", value));

    // Clean of everything: memory gets the dirty data, holders keep S
    fill_modified(0, held_m, held_value);
    fill_dirty(1, dirty, dirty_value);
    request(2, REQ_RD_SHARED, shared_line);
    env.apb.write_ok(REG_IRQ_ENABLE, 1 << IRQ_MNT_DONE_BIT);
    mnt_run("clean all", OP_CLEAN, SCOPE_ALL, cycles);
    expect_memory("clean all", held_m, held_value);
    expect_memory("clean all", dirty, dirty_value);
    expect_state(0, held_m, LINE_S);
    expect_state(2, shared_line, LINE_S);
    env.apb.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_MNT_DONE_BIT]) fail("interrupt status bit 1 not set by done");
    if (env.sys.irq !== 1'b1) fail("interrupt low with maintenance done enabled");
    env.apb.write_ok(REG_IRQ_STATUS, 1 << IRQ_MNT_DONE_BIT);
    env.apb.write_ok(REG_MNT_STATUS, 1 << 1);
    env.apb.read_ok(REG_MNT_STATUS, value);
    if (value != 0) fail($sformatf("REG_MNT_STATUS reads %h after done was cleared", value));

    // Clean and invalidate of a range: every holder loses its copy
    mnt_range(held_m < shared_line ? held_m : shared_line, dirty > shared_line ?
              (dirty > held_m ? dirty : held_m) : (shared_line > held_m ? shared_line : held_m));
    mnt_run("clean and invalidate range", OP_FLUSH, SCOPE_RANGE, cycles);
    expect_state(0, held_m, LINE_I);
    expect_state(2, shared_line, LINE_I);
    expect_memory("clean and invalidate range", held_m, held_value);

    // A read after the flush misses and returns memory's copy
    request(3, REQ_RD_SHARED, held_m);
    if (env.cores[3].get_data(held_m) != held_value) fail("read after the flush returned other data");
    request(3, REQ_EVICT, held_m);

    // Invalidate by set and way discards dirty data
    old_value = env.store.read(dirty);
    request(1, REQ_RD_UNIQUE, dirty);
    way = env.probes[env.num_slices-1].last_way;
    env.cores[1].store(dirty);
    request(1, REQ_WRITEBACK, dirty);
    mnt_set_way(env.num_slices - 1, 5, way);
    mnt_run("invalidate set/way", OP_INV, SCOPE_SETWAY, cycles);
    expect_memory("invalidate set/way", dirty, old_value);
    request(2, REQ_RD_SHARED, dirty);
    if (env.cores[2].get_data(dirty) != old_value)
      fail("read after the invalidate did not return memory's older copy");

    // A clean of a line held M by a core
    request(2, REQ_EVICT, dirty);
    fill_modified(3, dirty, held_value);
    mnt_range(dirty, dirty);
    mnt_run("clean of a line held M", OP_CLEAN, SCOPE_RANGE, cycles);
    expect_memory("clean of a line held M", dirty, held_value);
    expect_state(3, dirty, LINE_S);
    env.drain();
  endtask
endclass

// Clean and invalidate of one full slice, half dirty and some held M
class kl_test_mnt_flush_slice extends kl_test_mnt_smoke_base;
  virtual task run(kl_env env);
    longint lines[$];
    bit [LINE_BITS-1:0] values[longint];
    bit [LINE_BITS-1:0] value;
    longint cycles;
    int core;
    int held;
    super.run(env);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 16;
      env.mems[s].cfg.wr_latency = 16;
    end

    // Fill every way of every set
    for (int t = 0; t < env.num_ways; t++)
    for (int set = 0; set < env.num_sets; set++) lines.push_back(env.amap.make_line(0, set, 'h400 + t));
    note($sformatf("filling %0d lines", lines.size()));
    held = 0;
    foreach (lines[i]) begin
      core = i % env.num_cores;
      if (i % 2 == 0) begin
        env.cores[core].issue(REQ_RD_SHARED, lines[i]);
      end else begin
        env.cores[core].issue(REQ_RD_UNIQUE, lines[i]);
      end
      if (i % env.num_cores == env.num_cores - 1) begin
        for (int c = 0; c < env.num_cores; c++) wait_core_idle(c);
        for (int k = i - env.num_cores + 1; k <= i; k++) begin
          core = k % env.num_cores;
          if (k % 2 == 0) begin
            env.cores[core].drop(lines[k]);
          end else begin
            env.cores[core].store(lines[k]);
            values[lines[k]] = env.cores[core].get_data(lines[k]);
            if (k % 16 != 1) env.cores[core].issue(REQ_WRITEBACK, lines[k]);
            else held++;
          end
        end
        for (int c = 0; c < env.num_cores; c++) wait_core_idle(c);
      end
    end
    env.drain();
    note($sformatf("%0d lines dirty, %0d of them held M by cores", values.size(), held));

    mnt_run("clean and invalidate of one slice", OP_FLUSH, SCOPE_ALL, cycles);
    $display("[TEST] flush cycles: %0d", cycles);
    foreach (values[line]) expect_memory("flush", line, values[line]);
    foreach (lines[i]) expect_state(i % env.num_cores, lines[i], LINE_I);
    env.drain();
  endtask
endclass

// Patrol scrub corrects a single-bit error and logs a double-bit one
class kl_test_scrub_smoke extends kl_test_mnt_smoke_base;
  int fixed_set = 9;
  int bad_set = 12;

  // Check that the slice looks nothing up for a while
  task expect_idle_lookups(string what);
    bit [31:0] first_count;
    bit [31:0] last_count;
    read_slice_reg(0, SREG_LOOKUPS, first_count);
    env.wait_cycles(300);
    read_slice_reg(0, SREG_LOOKUPS, last_count);
    if (last_count != first_count)
      fail($sformatf("%s: %0d lookups with no traffic", what, last_count - first_count));
  endtask

  virtual task run(kl_env env);
    kl_ded_injector injector;
    longint fixed;
    longint bad;
    int fixed_way;
    int bad_way;
    int ce_count;
    int ue_count;
    bit [31:0] value;
    super.run(env);
    injector = new(env);
    fixed = env.amap.make_line(0, fixed_set, 'h300);
    bad = env.amap.make_line(0, bad_set, 'h301);

    // Fill one line with one bit flipped and one with two
    note($sformatf("line %h gets one flipped bit, line %h two", fixed, bad));
    injector.arm(fixed_set, -1, 2, '{5});
    request(0, REQ_RD_SHARED, fixed);
    fixed_way = env.probes[0].last_way;
    request(0, REQ_EVICT, fixed);
    injector.arm(bad_set, -1, 6, '{11, 40});
    request(1, REQ_RD_SHARED, bad);
    bad_way = env.probes[0].last_way;
    request(1, REQ_EVICT, bad);
    env.drain();
    env.sb.poison_array(bad);

    // Nothing is looked up while scrub is off
    expect_idle_lookups("before scrub is enabled");

    // One full pass at the fastest rate
    env.apb.write_ok(REG_SCRUB_INTERVAL, 0);
    env.apb.write_ok(REG_SCRUB_CTRL, 1);
    note("scrub enabled");
    env.wait_cycles(env.num_sets * env.num_ways * 12);
    env.apb.write_ok(REG_SCRUB_CTRL, 0);
    env.wait_cycles(50);
    expect_idle_lookups("after scrub is disabled");

    env.apb.read_ok(slice_reg(0, SREG_ERR_CNT_BASE + ERR_DATA_CE - 1), value);
    ce_count = value;
    env.apb.read_ok(slice_reg(0, SREG_ERR_CNT_BASE + ERR_DATA_UE - 1), value);
    ue_count = value;
    note($sformatf("scrub logged %0d corrected and %0d uncorrectable errors", ce_count, ue_count));
    if (ce_count != 1) fail($sformatf("%0d corrected errors counted, expected 1", ce_count));
    if (ue_count < 1) fail("the double-bit error was not logged");

    // The first record is the error met first in the walk
    env.apb.read_ok(slice_reg(0, SREG_ERR_INFO), value);
    if (value[3:0] == ERR_DATA_CE) begin
      env.apb.read_ok(slice_reg(0, SREG_ERR_LINE_LO), value);
      if (value != fixed[31:0]) fail($sformatf("corrected error logged line %h", value));
    end else if (value[3:0] == ERR_DATA_UE) begin
      env.apb.read_ok(slice_reg(0, SREG_ERR_LINE_LO), value);
      if (value != bad[31:0]) fail($sformatf("uncorrectable error logged line %h", value));
    end else fail($sformatf("first error logged with type %0d", value[3:0]));

    // The corrected line now reads without error, the bad one still flagged
    env.apb.write_ok(slice_reg(0, SREG_ERR_CLEAR), 1);
    request(2, REQ_RD_SHARED, fixed);
    if (env.cores[2].get_data(fixed) != kl_mem_init(fixed)) fail("corrected line reads other data");
    env.apb.read_ok(slice_reg(0, SREG_ERR_CNT_BASE + ERR_DATA_CE - 1), value);
    if (value != 0) fail("the line scrub corrected still has a single-bit error");
    request(3, REQ_RD_SHARED, bad);
    if (env.cores[3].data_errors != 1) fail("the line with a double-bit error read without the flag");
    env.drain();
  endtask
endclass

// A clean of every line while cores keep evicting dirty lines
class kl_test_mnt_traffic extends kl_test_dirty_victims;
  virtual function void configure();
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 40;
      env.mems[s].cfg.wr_latency = 40;
    end
    foreach (env.cores[c]) env.cores[c].cfg.store_on_grant = 1;
  endfunction

  virtual task run(kl_env env);
    bit refused;
    bit [31:0] status;
    longint start_cyc;
    kl_mnt_seq seq;
    this.env = env;
    start();
    seq = new(env, name);
    fork
      seq.monitor();
    join_none
    seq.setup();
    setup_registers();
    setup_pools();
    configure();
    traffic(3000);

    // Done must come while the eviction buffer keeps filling
    note("clean of every line under traffic");
    env.apb.write(REG_MNT_CTRL, (1 << 31) | (1 << 2) | 1, refused);
    if (refused) fail("clean start refused");
    start_cyc = env.cyc;
    if (!refused) begin
      seq.running = 1;
      seq.start_cyc = start_cyc;
      env.sb.mnt_begin(1, 1, 0, 0, 0, 0, 0, start_cyc);
    end
    do begin
      env.wait_cycles(16);
      env.apb.read_ok(REG_MNT_STATUS, status);
    end while (!status[1] && env.cyc - start_cyc < 40000 && !env.hung);
    if (!status[1]) fail($sformatf("clean not done %0d cycles into traffic", env.cyc - start_cyc));
    else note($sformatf("clean done after about %0d cycles of traffic", env.cyc - start_cyc));
    env.drain();
  endtask
endclass

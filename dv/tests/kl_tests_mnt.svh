// Maintenance, scrub and error-log tests

// Steps shared by the maintenance tests
class kl_test_mnt_base extends kl_test_ded_base;
  localparam longint WRITE_HOLD = 1 << 30;

  kl_mnt_seq seq;
  kl_cex_log log;
  int saved_wr_latency = 128;

  virtual task run(kl_env env);
    super.run(env);
    seq = new(env, name);
    log = new(env, 0);
    fork
      seq.monitor();
      log.run();
    join_none
    seq.setup();
  endtask

  // A dirty line in the array: take it unique, store, write it back
  task make_dirty(int core, longint line, int cls, output bit [LINE_BITS-1:0] value);
    request(core, REQ_RD_UNIQUE, line, cls);
    env.cores[core].store(line);
    value = env.cores[core].get_data(line);
    request(core, REQ_WRITEBACK, line, cls);
  endtask

  // A line held M by a core
  task make_modified(int core, longint line, int cls, output bit [LINE_BITS-1:0] value);
    request(core, REQ_RD_UNIQUE, line, cls);
    env.cores[core].store(line);
    value = env.cores[core].get_data(line);
  endtask

  function longint lowest(longint lines[$]);
    longint found;
    found = lines[0];
    foreach (lines[i]) if (lines[i] < found) found = lines[i];
    return found;
  endfunction

  function longint highest(longint lines[$]);
    longint found;
    found = lines[0];
    foreach (lines[i]) if (lines[i] > found) found = lines[i];
    return found;
  endfunction

  function void expect_memory(longint line, bit [LINE_BITS-1:0] value, string what);
    if (env.store.read(line) != value)
      fail($sformatf(
           "%s: memory holds line %h with bits%s differing",
           what,
           line,
           diff_text(
               env.store.read(line) ^ value
           )
           ));
  endfunction

  // Result of the first lookup of a tracker at or after a cycle
  function kl_cex_event first_result(int trk, longint after);
    return log.next_of(CEX_RESULT, trk, after - 1);
  endfunction

  // Maintenance lookups (snoop-driven trackers) seen in the log from a cycle on
  function int mnt_lookups_since(longint after, int set = -1);
    int count;
    count = 0;
    foreach (log.events[i]) begin
      kl_cex_event e;
      e = log.events[i];
      if ((e.kind == CEX_ADMIT || e.kind == CEX_REENTRY) && e.cyc >= after &&
          e.trk >= TRK_SNP_BASE && e.op > int'(OP_EVICT))
        if (set < 0 || env.amap.set_of(e.line) == set) count++;
    end
    return count;
  endfunction

  // Lookup results of a slice seen so far, by trackers and by probes
  function longint lookups_of(int slice);
    longint count;
    count = env.probes[slice].probe_results;
    for (int kind = 0; kind < 8; kind++)
    if (env.probes[slice].kinds.exists(kind)) count += env.probes[slice].kinds[kind];
    return count;
  endfunction

  // Memory error record of slice 0
  task check_mem_log(string what, int err_type, int resp, int set, int way, longint line);
    bit [31:0] info;
    bit [31:0] location;
    bit [31:0] line_lo;
    bit [31:0] line_hi;
    longint logged_line;
    int count;
    read_slice_reg(0, SREG_ERR_INFO, info);
    read_slice_reg(0, SREG_ERR_LOC, location);
    read_slice_reg(0, SREG_ERR_LINE_LO, line_lo);
    read_slice_reg(0, SREG_ERR_LINE_HI, line_hi);
    read_error_count(err_type, count);
    logged_line = {line_hi[5:0], line_lo};
    note($sformatf(
         "%s: log type %0d syndrome %h overflow %0d set %0d way %0d line %h, count %0d",
         what,
         info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W],
         info[SREG_ERR_SYN_LSB+:ERR_SYN_W],
         info[SREG_ERR_OVERFLOW_BIT],
         location[SREG_ERR_SET_LSB+:16],
         location[SREG_ERR_WAY_LSB+:4],
         logged_line,
         count
         ));
    if (info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W] != err_type)
      fail($sformatf(
           "%s: logged type %0d, expected %0d", what, info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W], err_type
           ));
    if (info[SREG_ERR_SYN_LSB+:2] != resp)
      fail($sformatf(
           "%s: logged response code %0d, memory answered %0d", what, info[SREG_ERR_SYN_LSB+:2],
           resp));
    if (info[SREG_ERR_OVERFLOW_BIT]) fail($sformatf("%s: overflow set after one error", what));
    if (location[SREG_ERR_SET_LSB+:16] != set || location[SREG_ERR_WAY_LSB+:4] != way)
      fail($sformatf(
           "%s: logged set %0d way %0d, expected set %0d way %0d",
           what,
           location[SREG_ERR_SET_LSB+:16],
           location[SREG_ERR_WAY_LSB+:4],
           set,
           way
           ));
    if (logged_line != line)
      fail($sformatf("%s: logged line %h, expected %h", what, logged_line, line));
    if (count != 1) fail($sformatf("%s: counter of type %0d reads %0d, expected 1", what,
                                   err_type, count));
  endtask

  task clear_error_log();
    env.apb.write_ok(slice_reg(0, SREG_ERR_CLEAR), 1);
    env.apb.write_ok(REG_IRQ_STATUS, 1 << IRQ_ERR_BIT);
  endtask

  // Wait until memory has taken a number of writes of a slice
  task wait_writes(int slice, longint target, int limit = 5000);
    longint start_cyc;
    start_cyc = env.cyc;
    while (env.mems[slice].writes < target && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("memory of slice %0d took %0d writes in %0d cycles, expected %0d",
                       slice, env.mems[slice].writes, limit, target));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // First lookup of a core's request from a cycle on
  task wait_admit(int core, longint line, int op, longint after, output kl_cex_event admit,
                  input int limit = 2000);
    admit = null;
    while (admit == null && !env.hung) begin
      if (env.cyc - after > limit) begin
        fail($sformatf("core %0d's request for line %h was not looked up", core, line));
        return;
      end
      env.wait_cycles(1);
      admit = log.admit_of(core, line, op, after);
    end
  endtask

  // Memory takes writes but answers none until released
  function void hold_write_responses(int slice);
    if (env.mems[slice].cfg.wr_latency < WRITE_HOLD) saved_wr_latency = env.mems[slice].cfg.wr_latency;
    env.mems[slice].cfg.wr_latency = WRITE_HOLD;
  endfunction

  // Answer the held writes one every spacing cycles
  function void release_write_responses(int slice, int spacing = 1);
    env.mems[slice].cfg.wr_latency = saved_wr_latency;
    foreach (env.mems[slice].b_q[i])
    if (env.mems[slice].b_q[i].due > env.cyc + saved_wr_latency)
      env.mems[slice].b_q[i].due = env.cyc + 1 + spacing * i;
  endfunction
endclass

// Memory read and write errors logged with the memory's own response code
class kl_test_errlog_resp extends kl_test_mnt_base;
  virtual task run(kl_env env);
    int codes[2] = '{AXI_DECERR, AXI_SLVERR};
    super.run(env);
    set_way_mask(3, 'b1);
    foreach (codes[i]) begin
      longint line;
      longint dirty;
      longint evictor;
      int way;
      int set;
      bit [LINE_BITS-1:0] value;
      longint snoops_before;
      string code_name;
      code_name = (codes[i] == AXI_DECERR) ? "DECERR" : "SLVERR";

      // Failed fill
      set = 20 + i;
      line = env.amap.make_line(0, set, 'h510 + i);
      clear_error_log();
      env.mems[0].cfg.rd_err_line[line] = codes[i];
      note($sformatf("core 0 reads line %h and memory answers %s", line, code_name));
      request(0, REQ_RD_SHARED, line);
      way = fill_way(line);
      env.mems[0].cfg.rd_err_line.delete(line);
      expect_state(0, line, LINE_I);
      wait_trackers_idle();
      check_mem_log($sformatf("read %s", code_name), ERR_MEM_RD, codes[i], set, way, line);

      // The requester was not recorded
      snoops_before = env.cores[0].snoops_seen;
      request(1, REQ_RD_UNIQUE, line);
      if (env.cores[0].snoops_seen != snoops_before)
        fail($sformatf("core 0 was snooped after its fill answered %s", code_name));
      request(1, REQ_EVICT, line);

      // Failed write of a dirty victim in class 3's only way
      set = 30 + i;
      dirty = env.amap.make_line(0, set, 'h520 + i);
      evictor = env.amap.make_line(0, set, 'h530 + i);
      make_dirty(2, dirty, 3, value);
      wait_trackers_idle();
      clear_error_log();
      env.mems[0].cfg.wr_err_line[dirty] = codes[i];
      note($sformatf("core 3 evicts dirty line %h and memory answers its write %s", dirty,
                     code_name));
      request(3, REQ_RD_SHARED, evictor, 3);
      env.drain();
      env.mems[0].cfg.wr_err_line.delete(dirty);
      check_mem_log($sformatf("write %s", code_name), ERR_MEM_WR, codes[i], set, 0, dirty);
      request(3, REQ_EVICT, evictor, 3);
      wait_trackers_idle();
    end
  endtask
endclass

// Start refusals, register contents, status bits and the done interrupt
class kl_test_mnt_regs extends kl_test_mnt_base;
  task expect_read(bit [15:0] addr, bit [31:0] want, string what);
    bit [31:0] value;
    env.apb.read_ok(addr, value);
    if (value != want) fail($sformatf("%s reads %h, expected %h", what, value, want));
  endtask

  virtual task run(kl_env env);
    bit ok;
    bit [31:0] status;
    longint lines[$];
    bit [LINE_BITS-1:0] value;
    longint writes_before;
    super.run(env);

    // Registers hold what is written, reserved bits read 0
    note("register contents");
    env.apb.write_ok(kl_mnt_seq::SETWAY_ADDR, 32'hFFFF_FFFF);
    expect_read(kl_mnt_seq::SETWAY_ADDR, 32'h070F_FFFF, "REG_MNT_SETWAY");
    env.apb.write_ok(kl_mnt_seq::START_LO_ADDR, 32'hFFFF_FFFF);
    expect_read(kl_mnt_seq::START_LO_ADDR, 32'hFFFF_FFC0, "REG_MNT_START_LO");
    env.apb.write_ok(kl_mnt_seq::START_HI_ADDR, 32'hFFFF_FFFF);
    expect_read(kl_mnt_seq::START_HI_ADDR, 32'h0000_0FFF, "REG_MNT_START_HI");
    env.apb.write_ok(kl_mnt_seq::END_LO_ADDR, 32'h1234_5678);
    expect_read(kl_mnt_seq::END_LO_ADDR, 32'h1234_5640, "REG_MNT_END_LO");
    env.apb.write_ok(kl_mnt_seq::END_HI_ADDR, 32'h0000_0ABC);
    expect_read(kl_mnt_seq::END_HI_ADDR, 32'h0000_0ABC, "REG_MNT_END_HI");
    expect_read(kl_mnt_seq::STATUS_ADDR, 0, "REG_MNT_STATUS");
    env.apb.write_ok(kl_mnt_seq::CTRL_ADDR, 32'h0000_000E);
    expect_read(kl_mnt_seq::CTRL_ADDR, 32'h0000_000E, "REG_MNT_CTRL without start");

    // Refused starts change nothing, the control word included
    note("refused starts");
    seq.start(0, kl_mnt_seq::SCOPE_ALL, 0, 0, 0, 0, 0, ok);
    seq.start(kl_mnt_seq::OP_CLEAN, 3, 0, 0, 0, 0, 0, ok);
    seq.start(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_SETWAY, env.num_slices, 0, 0, 0, 0, ok);
    seq.start(kl_mnt_seq::OP_INV, kl_mnt_seq::SCOPE_SETWAY, 0, env.num_sets, 0, 0, 0, ok);
    seq.start(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_SETWAY, 0, 0, env.num_ways, 0, 0, ok);
    seq.start(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, 'h1001, 'h1000, ok);
    expect_read(kl_mnt_seq::STATUS_ADDR, 0, "REG_MNT_STATUS after refusals");
    expect_read(kl_mnt_seq::CTRL_ADDR, 32'h0000_000E, "REG_MNT_CTRL after refusals");
    expect_read(kl_mnt_seq::IRQ_STATUS_ADDR, 1 << IRQ_INIT_DONE_BIT,
                "REG_IRQ_STATUS after refusals");
    env.apb.write_ok(kl_mnt_seq::IRQ_STATUS_ADDR, 1 << IRQ_INIT_DONE_BIT);

    // An accepted start on an empty way, and the control word read back
    note("set/way clean of an empty way");
    seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_SETWAY, env.num_slices - 1, env.num_sets - 1,
               env.num_ways - 1);
    expect_read(kl_mnt_seq::CTRL_ADDR, kl_mnt_seq::OP_CLEAN, "REG_MNT_CTRL after a start");

    // A start while busy is refused; memory holds write responses to keep it busy
    note("start while busy");
    same_set_lines(0, 9, 4, 'h300, lines);
    foreach (lines[i]) make_dirty(i % env.num_cores, lines[i], 0, value);
    wait_trackers_idle();
    writes_before = env.mems[0].writes;
    hold_write_responses(0);
    seq.start(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_ALL, 0, 0, 0, 0, 0, ok);
    seq.read_status(status);
    if (!status[kl_mnt_seq::BUSY_BIT] || status[kl_mnt_seq::DONE_BIT])
      fail($sformatf("status reads %h while an operation runs", status));
    seq.start(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_ALL, 0, 0, 0, 0, 0, ok);
    seq.start(kl_mnt_seq::OP_INV, kl_mnt_seq::SCOPE_SETWAY, 0, 0, 0, 0, 0, ok);
    wait_writes(0, writes_before + lines.size());
    env.wait_cycles(100);
    seq.read_status(status);
    if (!status[kl_mnt_seq::BUSY_BIT] || status[kl_mnt_seq::DONE_BIT] || !seq.running)
      fail($sformatf("status reads %h with write responses held back", status));
    release_write_responses(0);
    seq.wait_done();

    // A new start clears a done bit left set
    note("start with done left set");
    seq.start(kl_mnt_seq::OP_INV, kl_mnt_seq::SCOPE_SETWAY, 0, 1, 1, 0, 0, ok);
    env.wait_cycles(200);
    seq.read_status(status);
    if (status != (1 << kl_mnt_seq::DONE_BIT)) fail($sformatf("status reads %h after done", status));
    env.apb.write_ok(kl_mnt_seq::IRQ_STATUS_ADDR, 1 << kl_mnt_seq::IRQ_DONE_BIT);
    hold_write_responses(0);
    make_dirty(0, lines[0], 0, value);
    wait_trackers_idle();
    seq.start(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, lines[0], lines[0], ok);
    seq.read_status(status);
    if (status != (1 << kl_mnt_seq::BUSY_BIT))
      fail($sformatf("status reads %h after a start with done left set", status));
    release_write_responses(0);
    seq.wait_done();
    if (seq.accepted != 4 || seq.refused != 8)
      fail($sformatf("%0d starts accepted and %0d refused, expected 4 and 8", seq.accepted,
                     seq.refused));
  endtask
endclass

// Set/way flush of a way that a miss owns
class kl_test_mnt_sw_owned extends kl_test_mnt_base;
  virtual task run(kl_env env);
    int set;
    longint old_line;
    longint line;
    kl_cex_event admit;
    kl_cex_event result;
    longint fill_retired;
    longint started;
    bit ok;
    super.run(env);
    must_cover('{"SNP_INV in M"});
    env.mems[0].cfg.rd_latency = 300;
    set_way_mask(1, 'b1);
    env.cores[0].cfg.store_on_grant = 1;

    for (int trial = 0; trial < 2; trial++) begin
      int op;
      op = trial ? kl_mnt_seq::OP_CLEAN : kl_mnt_seq::OP_CLEAN_INV;
      set = 5 + trial;
      old_line = env.amap.make_line(0, set, 'h100 + trial);
      line = env.amap.make_line(0, set, 'h110 + trial);

      // Way 0 holds a clean line, which core 0's miss then replaces
      request(1, REQ_RD_SHARED, old_line, 1);
      request(1, REQ_EVICT, old_line, 1);
      wait_trackers_idle();
      started = env.cyc;
      env.cores[0].issue(REQ_RD_UNIQUE, line, 1);
      wait_admit(0, line, OP_RD_UNIQUE, started, admit);
      if (admit == null) return;
      env.wait_cycles(4);
      result = first_result(admit.trk, admit.cyc);
      if (result == null) fail($sformatf("core 0's read of %h has no result", line));
      else if (result.res != KIND_MISS || result.way != 0)
        fail($sformatf("core 0's read of %h gave kind %0d way %0d, expected a miss in way 0",
                       line, result.res, result.way));

      // Flush the owned way while the fill is in flight
      note($sformatf("set/way op %0d of set %0d way 0 while the fill of %h owns it", op, set, line));
      started = env.cyc;
      seq.start(op, kl_mnt_seq::SCOPE_SETWAY, 0, set, 0, 0, 0, ok);
      seq.wait_done();
      wait_core_idle(0);
      fill_retired = log.retire_cyc(admit);
      if (fill_retired < 0 || fill_retired > seq.done_cyc)
        fail("done came before the fill that owned the way retired");
      if (mnt_lookups_since(started, set) < 1) fail("no set/way lookup was seen");
      if (mnt_lookups_since(started, set) < 2)
        fail("the set/way operation never met the owned way and re-entered");

      // The operation acted on the line as the fill left it
      if (op == kl_mnt_seq::OP_CLEAN_INV) expect_state(0, line, LINE_I);
      else expect_state(0, line, LINE_S);
      expect_memory(line, env.sb.value_of(line), "flushed line");
      if (op == kl_mnt_seq::OP_CLEAN) request(0, REQ_EVICT, line, 1);
      wait_trackers_idle();
    end
  endtask
endclass

// Range flush meeting an in-flight miss to the same set
class kl_test_mnt_range_inflight extends kl_test_mnt_base;
  virtual task run(kl_env env);
    int set;
    longint line;
    longint resident[$];
    longint range[$];
    bit [LINE_BITS-1:0] value;
    kl_cex_event admit;
    longint started;
    bit chained;
    bit ok;
    super.run(env);
    env.mems[0].cfg.rd_latency = 300;
    env.cores[0].cfg.store_on_grant = 1;

    for (int trial = 0; trial < 2; trial++) begin
      int op;
      op = trial ? kl_mnt_seq::OP_CLEAN : kl_mnt_seq::OP_CLEAN_INV;
      set = 12 + trial;
      resident.delete();
      same_set_lines(0, set, 3, 'h200 + 'h10 * trial, resident);
      line = env.amap.make_line(0, set, 'h1F0 + 'h10 * trial);

      // Three lines of the set resident: shared, held M and dirty, the dirty
      // one last in the range and the missed line first, so that the walk
      // meets the miss while it is in flight
      request(3, REQ_RD_SHARED, resident[0]);
      request(1, REQ_RD_SHARED, resident[0]);
      make_modified(2, resident[1], 0, value);
      make_dirty(1, resident[2], 0, value);
      wait_trackers_idle();

      // Core 0's miss to the set is in flight when the range starts
      started = env.cyc;
      env.cores[0].issue(REQ_RD_UNIQUE, line);
      wait_admit(0, line, OP_RD_UNIQUE, started, admit);
      if (admit == null) return;
      env.wait_cycles(10);
      range = resident;
      range.push_back(line);
      note($sformatf("range op %0d from %h to %h with the miss of %h in flight", op, lowest(range),
                     highest(range), line));
      started = env.cyc;
      seq.start(op, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, lowest(range), highest(range), ok);
      seq.wait_done();
      wait_core_idle(0);

      // A line operation waited behind the fill, chained or for its way
      chained = 0;
      foreach (log.events[i])
      if (log.events[i].kind == CEX_RESULT && log.events[i].cyc > started &&
          log.events[i].cyc < log.retire_cyc(admit) && log.events[i].trk >= TRK_SNP_BASE &&
          (log.events[i].res == KIND_CHAIN || log.events[i].res == KIND_NO_WAY))
        chained = 1;
      if (!chained) fail("no line operation waited behind the in-flight miss");
      if (log.retire_cyc(admit) < 0 || log.retire_cyc(admit) > seq.done_cyc)
        fail("done came before the in-flight miss retired");

      // Every line of the set was flushed as the operation says
      foreach (range[i]) begin
        expect_memory(range[i], env.sb.value_of(range[i]), "line in range");
        if (op == kl_mnt_seq::OP_CLEAN_INV)
          for (int c = 0; c < env.num_cores; c++) expect_state(c, range[i], LINE_I);
      end
      if (op == kl_mnt_seq::OP_CLEAN) begin
        expect_state(0, line, LINE_S);
        expect_state(2, resident[1], LINE_S);
        expect_state(3, resident[0], LINE_S);
        foreach (env.cores[c]) foreach (range[i]) env.cores[c].drop(range[i]);
      end
      wait_trackers_idle();
    end
  endtask
endclass

// Clean of lines held M by cores, dirty in the array and shared
class kl_test_mnt_clean_m extends kl_test_mnt_base;
  virtual task run(kl_env env);
    longint held;
    longint dirty;
    longint shared_line;
    longint range[$];
    bit [LINE_BITS-1:0] held_value;
    bit [LINE_BITS-1:0] dirty_value;
    bit [LINE_BITS-1:0] value;
    longint writes_before;
    longint snoops_before;
    int way;
    super.run(env);
    must_cover('{"SNP_SHARED in M"});
    held = env.amap.make_line(0, 3, 'h40);
    dirty = env.amap.make_line(0, 4, 'h40);
    shared_line = env.amap.make_line(0, 5, 'h40);
    make_modified(0, held, 0, held_value);
    make_dirty(1, dirty, 0, dirty_value);
    request(1, REQ_RD_SHARED, shared_line);
    request(2, REQ_RD_SHARED, shared_line);
    wait_trackers_idle();

    // Range clean: one snoop, two writes, no change for the shared line
    range = '{held, dirty, shared_line};
    writes_before = env.mems[0].writes;
    snoops_before = env.cores[1].snoops_seen + env.cores[2].snoops_seen;
    note($sformatf("range clean from %h to %h", lowest(range), highest(range)));
    seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, lowest(range),
               highest(range));
    expect_state(0, held, LINE_S);
    expect_state(1, shared_line, LINE_S);
    expect_state(2, shared_line, LINE_S);
    expect_memory(held, held_value, "line held M");
    expect_memory(dirty, dirty_value, "dirty line");
    if (env.mems[0].writes - writes_before != 2)
      fail($sformatf("%0d memory writes, expected 2", env.mems[0].writes - writes_before));
    if (env.cores[1].snoops_seen + env.cores[2].snoops_seen != snoops_before)
      fail("a sharer of a clean line was snooped by the clean");

    // The lines stay valid: hits, with the old holder sharing
    request(3, REQ_RD_SHARED, held);
    if (env.probes[0].last_kind != KIND_HIT) fail("cleaned line no longer hits");
    request(3, REQ_RD_SHARED, dirty);
    if (env.probes[0].last_kind != KIND_HIT) fail("cleaned dirty line no longer hits");

    // A second clean finds nothing dirty
    writes_before = env.mems[0].writes;
    seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, lowest(range),
               highest(range));
    if (env.mems[0].writes != writes_before) fail("a second clean wrote memory");

    // Set/way clean of a line held M
    held = env.amap.make_line(0, 6, 'h41);
    make_modified(3, held, 0, held_value);
    way = env.probes[0].last_way;
    note($sformatf("set/way clean of set 6 way %0d, held M by core 3", way));
    seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_SETWAY, 0, 6, way);
    expect_state(3, held, LINE_S);
    expect_memory(held, held_value, "line held M, set/way clean");
    request(3, REQ_UPGRADE, held);
    expect_state(3, held, LINE_E);
  endtask
endclass

// Invalidate discards dirty data in the array and in cores
class kl_test_mnt_inv_dirty extends kl_test_mnt_base;
  // Counter words of slice 0 that the test follows
  task read_counters(output bit [31:0] values[int]);
    int words[8] = '{SREG_LOOKUPS, SREG_HITS, SREG_MISSES, SREG_FILLS, SREG_EVICTIONS,
                     SREG_WRITEBACKS, SREG_SNOOPS, SREG_OCC_BASE};
    foreach (words[i]) read_slice_reg(0, words[i], values[words[i]]);
  endtask

  function void expect_rise(string what, bit [31:0] first, bit [31:0] last, int rise);
    if (int'(last - first) != rise)
      fail($sformatf("%s rose by %0d over the invalidate, expected %0d", what, int'(last - first),
                     rise));
  endfunction

  virtual task run(kl_env env);
    longint held;
    longint dirty;
    longint shared_line;
    longint range[$];
    bit [LINE_BITS-1:0] value;
    bit [31:0] counts_before[int];
    bit [31:0] counts_after[int];
    longint writes_before;
    longint snoops_before;
    longint probes_before;
    longint started;
    int snoops;
    int results;
    int way;
    super.run(env);
    must_cover('{"SNP_INV in M", "SNP_INV in S"});
    held = env.amap.make_line(0, 3, 'h60);
    dirty = env.amap.make_line(0, 4, 'h60);
    shared_line = env.amap.make_line(0, 5, 'h60);
    make_modified(0, held, 0, value);
    make_dirty(1, dirty, 0, value);
    request(1, REQ_RD_SHARED, shared_line);
    request(2, REQ_RD_SHARED, shared_line);
    wait_trackers_idle();

    // Range invalidate writes nothing
    range = '{held, dirty, shared_line};
    writes_before = env.mems[0].writes;
    read_counters(counts_before);
    snoops_before = 0;
    foreach (env.cores[c]) snoops_before += env.cores[c].snoops_seen;
    probes_before = env.probes[0].probe_results;
    started = env.cyc;
    note($sformatf("range invalidate from %h to %h", lowest(range), highest(range)));
    seq.run_op(kl_mnt_seq::OP_INV, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, lowest(range),
               highest(range));
    if (env.mems[0].writes != writes_before)
      fail($sformatf("%0d memory writes by an invalidate", env.mems[0].writes - writes_before));

    // Lookups and snoops count, nothing else moves but the occupancy
    read_counters(counts_after);
    snoops = -snoops_before;
    foreach (env.cores[c]) snoops += env.cores[c].snoops_seen;
    results = env.probes[0].probe_results - probes_before;
    foreach (log.events[i])
    if (log.events[i].kind == CEX_RESULT && log.events[i].cyc >= started) results++;
    expect_rise("SREG_LOOKUPS", counts_before[SREG_LOOKUPS], counts_after[SREG_LOOKUPS], results);
    expect_rise("SREG_SNOOPS", counts_before[SREG_SNOOPS], counts_after[SREG_SNOOPS], snoops);
    expect_rise("SREG_HITS", counts_before[SREG_HITS], counts_after[SREG_HITS], 0);
    expect_rise("SREG_MISSES", counts_before[SREG_MISSES], counts_after[SREG_MISSES], 0);
    expect_rise("SREG_FILLS", counts_before[SREG_FILLS], counts_after[SREG_FILLS], 0);
    expect_rise("SREG_EVICTIONS", counts_before[SREG_EVICTIONS], counts_after[SREG_EVICTIONS], 0);
    expect_rise("SREG_WRITEBACKS", counts_before[SREG_WRITEBACKS], counts_after[SREG_WRITEBACKS], 0);
    expect_rise("SREG_OCC(0)", counts_before[SREG_OCC_BASE], counts_after[SREG_OCC_BASE], -3);
    foreach (range[i]) for (int c = 0; c < env.num_cores; c++) expect_state(c, range[i], LINE_I);

    // Reads miss and get what memory held before
    foreach (range[i]) begin
      request(3, REQ_RD_SHARED, range[i]);
      if (env.probes[0].last_kind != KIND_MISS) fail($sformatf("line %h still hits", range[i]));
      if (env.cores[3].get_data(range[i]) != kl_mem_init(range[i]))
        fail($sformatf("line %h does not read as memory held it", range[i]));
      request(3, REQ_EVICT, range[i]);
      wait_trackers_idle();
    end

    // Set/way invalidate of a dirty line
    dirty = env.amap.make_line(0, 7, 'h61);
    make_dirty(2, dirty, 0, value);
    way = env.probes[0].last_way;
    writes_before = env.mems[0].writes;
    seq.run_op(kl_mnt_seq::OP_INV, kl_mnt_seq::SCOPE_SETWAY, 0, 7, way);
    if (env.mems[0].writes != writes_before) fail("set/way invalidate wrote memory");
    request(3, REQ_RD_SHARED, dirty);
    if (env.cores[3].get_data(dirty) != kl_mem_init(dirty))
      fail("dirty line read back after a set/way invalidate differs from memory");
  endtask
endclass

// An all-lines invalidate, and a counter read while a miss waits for memory
class kl_test_mnt_inv_all extends kl_test_mnt_base;
  virtual task run(kl_env env);
    longint lines[3];
    bit [LINE_BITS-1:0] value;
    bit [31:0] misses_before;
    bit [31:0] misses;
    longint writes_before;
    super.run(env);
    must_cover('{"SNP_INV in M"});
    foreach (lines[i]) lines[i] = env.amap.make_line(0, 3 + i, 'h70);
    make_modified(0, lines[0], 0, value);
    make_dirty(1, lines[1], 0, value);
    wait_trackers_idle();

    // Read a counter while the miss of the third line is in flight
    read_slice_reg(0, SREG_MISSES, misses_before);
    env.cores[2].issue(REQ_RD_SHARED, lines[2], 0);
    env.wait_cycles(20);
    read_slice_reg(0, SREG_LOOKUPS, misses);
    if (env.active_trackers() == 0) fail("the miss was done before the counter read ended");
    wait_core_idle(2);
    wait_trackers_idle();
    read_slice_reg(0, SREG_MISSES, misses);
    if (misses != misses_before + 1)
      fail($sformatf("SREG_MISSES rose by %0d over one miss", int'(misses - misses_before)));

    // Invalidate everything, which writes nothing back
    writes_before = env.mems[0].writes;
    note("all-lines invalidate");
    seq.run_op(kl_mnt_seq::OP_INV, kl_mnt_seq::SCOPE_ALL);
    if (env.mems[0].writes != writes_before)
      fail($sformatf("%0d memory writes by an invalidate", env.mems[0].writes - writes_before));
    foreach (lines[i]) for (int c = 0; c < env.num_cores; c++) expect_state(c, lines[i], LINE_I);

    // Reads miss and get what memory held before
    foreach (lines[i]) begin
      request(3, REQ_RD_SHARED, lines[i]);
      if (env.probes[0].last_kind != KIND_MISS) fail($sformatf("line %h still hits", lines[i]));
      if (env.cores[3].get_data(lines[i]) != kl_mem_init(lines[i]))
        fail($sformatf("line %h does not read as memory held it", lines[i]));
    end
  endtask
endclass

// All-lines operations under random core traffic
class kl_test_mnt_all_random extends kl_test_random;
  kl_mnt_seq seq;
  kl_cex_log log;
  int gap = 2000;

  function int core_admits(longint from, longint to);
    int count;
    count = 0;
    foreach (log.events[i])
    if (log.events[i].kind == CEX_ADMIT && log.events[i].cyc >= from && log.events[i].cyc <= to &&
        log.events[i].op <= int'(OP_EVICT))
      count++;
    return count;
  endfunction

  virtual task run(kl_env env);
    int ops[3] = '{kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::OP_CLEAN, kl_mnt_seq::OP_INV};
    int admitted;
    this.env = env;
    start();
    seq = new(env, name);
    log = new(env, 0);
    fork
      seq.monitor();
      log.run();
    join_none
    seq.setup();
    must_cover('{"SNP_INV in M", "SNP_SHARED in M", "result HIT", "result MISS"});
    setup_registers();
    setup_pools();
    foreach (ops[i]) begin
      traffic(gap);
      note($sformatf("all-lines op %0d under random traffic", ops[i]));
      seq.run_op(ops[i], kl_mnt_seq::SCOPE_ALL);
      admitted = core_admits(seq.start_cyc, seq.done_cyc);
      note($sformatf("%0d core requests admitted in slice 0 during the %0d-cycle operation",
                     admitted, seq.done_cyc - seq.start_cyc));
      if (admitted == 0) fail("no core request was admitted during the operation");
    end
    traffic(gap);
  endtask
endclass

// Done waits for memory to answer every write
class kl_test_mnt_done_wait extends kl_test_mnt_base;
  virtual task run(kl_env env);
    longint lines[$];
    bit [LINE_BITS-1:0] value;
    bit [31:0] status;
    longint writes_before;
    bit ok;
    super.run(env);
    for (int trial = 0; trial < 2; trial++) begin
      int op;
      op = trial ? kl_mnt_seq::OP_CLEAN : kl_mnt_seq::OP_CLEAN_INV;
      lines.delete();
      spread_lines(6, 6, 'h300 + 'h10 * trial, lines);
      foreach (lines[i]) make_dirty(i % env.num_cores, lines[i], 0, value);
      wait_trackers_idle();

      // Every write reaches memory but no response comes back
      hold_write_responses(0);
      writes_before = env.mems[0].writes;
      seq.start(op, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, lowest(lines), highest(lines), ok);
      wait_writes(0, writes_before + lines.size());
      note($sformatf("%0d writes taken by memory, responses held back", lines.size()));
      env.wait_cycles(300);
      seq.read_status(status);
      if (!seq.running || status[kl_mnt_seq::DONE_BIT])
        fail($sformatf("done with every write response held back (status %h)", status));

      // Release the responses 20 cycles apart
      release_write_responses(0, 20);
      seq.wait_done();
      foreach (lines[i]) expect_memory(lines[i], env.sb.value_of(lines[i]), "flushed line");
    end
  endtask
endclass

// A dirty victim already in the eviction buffer when a set/way flush runs
class kl_test_mnt_evb_victim extends kl_test_mnt_base;
  virtual task run(kl_env env);
    int set;
    longint dirty;
    longint fill;
    bit [LINE_BITS-1:0] value;
    bit [31:0] status;
    longint writes_before;
    bit ok;
    super.run(env);
    set_way_mask(1, 'b1);
    for (int trial = 0; trial < 2; trial++) begin
      int op;
      op = trial ? kl_mnt_seq::OP_CLEAN_INV : kl_mnt_seq::OP_CLEAN;
      set = 8 + trial;
      dirty = env.amap.make_line(0, set, 'h400 + trial);
      fill = env.amap.make_line(0, set, 'h410 + trial);
      make_dirty(0, dirty, 1, value);
      wait_trackers_idle();

      // The fill evicts the dirty line, whose write waits for its response
      hold_write_responses(0);
      writes_before = env.mems[0].writes;
      request(1, REQ_RD_SHARED, fill, 1);
      request(1, REQ_EVICT, fill, 1);
      wait_writes(0, writes_before + 1);
      env.wait_cycles(20);

      // The flush finds only the clean fill in the way
      note($sformatf("set/way op %0d of set %0d way 0 with line %h still owed to memory", op, set,
                     dirty));
      seq.start(op, kl_mnt_seq::SCOPE_SETWAY, 0, set, 0, 0, 0, ok);
      env.wait_cycles(300);
      seq.read_status(status);
      if (!seq.running || status[kl_mnt_seq::DONE_BIT])
        fail($sformatf("done before memory answered the victim's write (status %h)", status));
      release_write_responses(0);
      seq.wait_done();
      expect_memory(dirty, value, "victim line");
    end
  endtask
endclass

// Starts during the sweep, reset in mid-flush and access right after reset
class kl_test_mnt_reset extends kl_test_mnt_base;
  task fill_dirty(int count, longint tag);
    longint lines[$];
    bit [LINE_BITS-1:0] value;
    spread_lines(count, env.num_sets, tag, lines);
    foreach (lines[i]) begin
      if (i % 4 == 3) make_modified(i % env.num_cores, lines[i], 0, value);
      else make_dirty(i % env.num_cores, lines[i], 0, value);
    end
    wait_trackers_idle();
  endtask

  // Starts refused during the sweep, then one taken at the first chance
  task after_reset(string when);
    bit ok;
    bit [31:0] status;
    seq.swept = 0;
    note($sformatf("start in the first cycle after %s", when));
    seq.start(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_ALL, 0, 0, 0, 0, 0, ok);
    seq.read_status(status);
    if (status != 0) fail($sformatf("status reads %h during the sweep", status));
    env.wait_ready();
    seq.setup();
    seq.run_op(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_SETWAY, 0, 0, 0);
  endtask

  virtual task run(kl_env env);
    longint line;
    bit ok;
    this.env = env;
    seq = new(env, name);
    log = new(env, 0);
    injector = new(env);
    fork
      seq.monitor();
      log.run();
    join_none
    env.reset();
    after_reset("the first reset");

    // Reset while an all-lines flush is working
    fill_dirty(32, 'h500);
    env.mems[0].cfg.wr_latency = 200;
    seq.start(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_ALL, 0, 0, 0, 0, 0, ok);
    while (mnt_lookups_since(seq.start_cyc) < 8 && seq.running && !env.hung) env.wait_cycles(1);
    if (!seq.running) fail("the flush finished before the reset could meet it");
    note($sformatf("reset with %0d line operations looked up in slice 0",
                   mnt_lookups_since(seq.start_cyc)));
    seq.swept = 0;
    env.reset();
    after_reset("a reset in mid-flush");

    // A core read in the first cycle it may send
    env.random_traffic(0);
    seq.swept = 0;
    env.reset();
    line = env.amap.make_line(0, 7, 'h77);
    env.cores[0].issue(REQ_RD_SHARED, line);
    env.wait_ready();
    seq.setup();
    wait_core_idle(0);
    if (env.cores[0].first_req_cyc != env.cores[0].first_req_credit_cyc + 1)
      fail("the first request did not go in the cycle after the first credit");
    expect_state(0, line, LINE_E);

    // The engine works again
    fill_dirty(16, 'h600);
    seq.run_op(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_ALL);
  endtask
endclass

// A double-bit error in a dirty line flushed by set and way
class kl_test_mnt_ded_flush extends kl_test_mnt_base;
  virtual task run(kl_env env);
    int set;
    longint line;
    int way;
    int word;
    int bits[$];
    int count;
    bit [LINE_BITS-1:0] stored;
    bit [LINE_BITS-1:0] expected;
    longint writes_before;
    super.run(env);
    set = 14;
    line = env.amap.make_line(0, set, 'h700);
    request(0, REQ_RD_UNIQUE, line);
    way = fill_way(line);
    env.cores[0].store(line);
    stored = env.cores[0].get_data(line);
    wait_trackers_idle();

    // Flip two bits as the write-back enters the array
    pick_bits(2, word, bits);
    note($sformatf("write-back of %h flips bits %0d and %0d of word %0d", line, bits[0], bits[1],
                   word));
    injector.arm(set, way, word, bits);
    request(0, REQ_WRITEBACK, line);
    wait_trackers_idle();
    if (!injector.fired) begin
      fail("the write-back never reached the array");
      return;
    end
    expected = stored ^ injector.line_mask;
    env.sb.corrupt_array(line, expected);

    // Clean and invalidate by set and way writes the line back unchanged
    writes_before = env.mems[0].writes;
    seq.run_op(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_SETWAY, 0, set, way);
    if (env.mems[0].writes - writes_before != 1)
      fail($sformatf("%0d memory writes, expected 1", env.mems[0].writes - writes_before));
    expect_memory(line, expected, "flushed line with a double-bit error");
    check_error_log("flush", ERR_DATA_UE, set, way, line, 1, 0);
    read_error_count(ERR_DATA_CE, count);
    if (count != 0) fail($sformatf("%0d corrected errors counted, expected 0", count));

    // Memory serves the line as it was flushed
    request(2, REQ_RD_SHARED, line);
    if (env.cores[2].get_data(line) != expected) fail("line read back differs from memory");
    if (env.cores[2].data_errors != 0) fail("line read back from memory has the error flag");
  endtask
endclass

// Patrol scrub over single- and double-bit errors
class kl_test_scrub_ecc extends kl_test_mnt_base;
  int interval = 3;

  // A step waits for the previous step's result, 6 cycles after its lookup
  localparam int RESULT_WAIT = 6;

  function int spacing();
    return (interval + 1 > RESULT_WAIT) ? interval + 1 : RESULT_WAIT;
  endfunction

  function int visits(int set, int way);
    longint first;
    return env.sb.scrub_visit_count(0, set, way, first);
  endfunction

  function longint first_visit(int set, int way);
    longint first;
    void'(env.sb.scrub_visit_count(0, set, way, first));
    return first;
  endfunction

  // Gaps between the scrub steps of slice 0
  task check_interval(longint after);
    longint last;
    int gaps;
    int exact;
    longint shortest;
    longint steps[$];
    int sets[$];
    last = -1;
    gaps = 0;
    exact = 0;
    shortest = 1 << 30;
    env.sb.scrub_steps(0, steps, sets);
    foreach (steps[i]) begin
      longint step;
      step = steps[i];
      if (step < after) continue;
      if (last >= 0) begin
        gaps++;
        if (step - last == spacing()) exact++;
        if (step - last < shortest) shortest = step - last;
      end
      last = step;
    end
    note($sformatf("%0d scrub gaps, %0d of exactly %0d cycles, shortest %0d", gaps, exact,
                   spacing(), shortest));
    if (gaps == 0) fail("scrub never looked up a line");
    else if (shortest < spacing())
      fail($sformatf("two scrub steps %0d cycles apart, interval %0d", shortest, interval));
    else if (exact * 10 < gaps * 9) fail("fewer than 90% of scrub gaps match the interval");
  endtask

  virtual task run(kl_env env);
    longint fixed;
    longint bad;
    int fixed_set;
    int bad_set;
    int fixed_way;
    int bad_way;
    int word;
    int bits[$];
    int ce_count;
    int ue_count;
    int ce_visits;
    int ue_visits;
    longint scrub_start;
    longint pass;
    bit [31:0] lookups_before;
    bit [31:0] lookups_after;
    longint lookups_seen;
    super.run(env);
    fixed_set = 10;
    bad_set = 40;
    fixed = env.amap.make_line(0, fixed_set, 'h800);
    bad = env.amap.make_line(0, bad_set, 'h810);

    // One clean line with a single-bit error and one with a double-bit error
    pick_bits(1, word, bits);
    injector.arm(fixed_set, -1, word, bits);
    request(0, REQ_RD_SHARED, fixed);
    fixed_way = fill_way(fixed);
    request(0, REQ_EVICT, fixed);
    wait_trackers_idle();
    pick_bits(2, word, bits);
    injector.arm(bad_set, -1, word, bits);
    request(0, REQ_RD_SHARED, bad);
    bad_way = fill_way(bad);
    request(0, REQ_EVICT, bad);
    wait_trackers_idle();
    if (!injector.fired) begin
      fail("an injection never reached the array");
      return;
    end
    env.sb.poison_array(bad);
    clear_error_log();

    // Two and a half passes over the slice
    read_slice_reg(0, SREG_LOOKUPS, lookups_before);
    lookups_seen = lookups_of(0);
    pass = env.num_sets * env.num_ways * spacing();
    scrub_start = env.cyc;
    seq.scrub(1, interval);
    env.wait_cycles(pass * 5 / 2);
    seq.scrub(0);
    env.wait_cycles(interval + 40);
    wait_trackers_idle();
    read_slice_reg(0, SREG_LOOKUPS, lookups_after);
    lookups_seen = lookups_of(0) - lookups_seen;
    check_interval(scrub_start);
    note($sformatf("SREG_LOOKUPS rose by %0d over %0d lookups seen", lookups_after - lookups_before,
                   lookups_seen));
    if (lookups_after - lookups_before != lookups_seen)
      fail("SREG_LOOKUPS does not count every scrub lookup");

    // The corrected line is counted once, the bad one on every visit
    ce_visits = visits(fixed_set, fixed_way);
    ue_visits = visits(bad_set, bad_way);
    read_error_count(ERR_DATA_CE, ce_count);
    read_error_count(ERR_DATA_UE, ue_count);
    note($sformatf("scrub visited the corrected line %0d times and the bad line %0d times",
                   ce_visits, ue_visits));
    if (ce_visits < 2 || ue_visits < 2) fail("scrub did not pass twice over both lines");
    if (ce_count != 1)
      fail($sformatf("%0d corrected errors counted, expected 1 for a corrected line", ce_count));
    if (ue_count != ue_visits)
      fail($sformatf("%0d uncorrectable errors counted over %0d visits", ue_count, ue_visits));

    // The first record is the line the walk met first
    if (first_visit(fixed_set, fixed_way) < first_visit(bad_set, bad_way))
      check_error_log("scrub", ERR_DATA_CE, fixed_set, fixed_way, fixed, 1, 1);
    else check_error_log("scrub", ERR_DATA_UE, bad_set, bad_way, bad, ue_count, 1);

    // The corrected line reads clean, the bad line still fails
    clear_error_log();
    request(1, REQ_RD_SHARED, fixed);
    if (env.cores[1].data_errors != 0) fail("the corrected line came with the error flag");
    read_error_count(ERR_DATA_CE, ce_count);
    if (ce_count != 0) fail("the line scrub corrected gave another corrected error on a hit");
    request(1, REQ_RD_SHARED, bad);
    if (env.cores[1].data_errors != 1) fail("the line scrub left bad read without the error flag");
    read_error_count(ERR_DATA_UE, ue_count);
    if (ue_count != 1) fail($sformatf("%0d uncorrectable errors after one read", ue_count));
  endtask
endclass

// Scrub meets a way that a fill owns
class kl_test_scrub_owned extends kl_test_mnt_base;
  virtual task run(kl_env env);
    int set;
    longint old_line;
    longint line;
    int word;
    int bits[$];
    int count;
    kl_cex_event admit;
    longint started;
    longint retired;
    longint steps[$];
    int sets[$];
    int met;
    super.run(env);
    set = 22;
    set_way_mask(1, 'b1);
    old_line = env.amap.make_line(0, set, 'h900);
    line = env.amap.make_line(0, set, 'h910);
    env.cores[0].cfg.store_on_grant = 1;

    // Way 0 holds a line with a single-bit error
    pick_bits(1, word, bits);
    injector.arm(set, 0, word, bits);
    request(1, REQ_RD_SHARED, old_line, 1);
    request(1, REQ_EVICT, old_line, 1);
    wait_trackers_idle();
    if (!injector.fired) begin
      fail("the injection never reached the array");
      return;
    end
    clear_error_log();

    // A slow fill replaces it, and scrub runs every cycle meanwhile
    env.mems[0].cfg.rd_latency = 1500;
    env.sb.set_env_limits(1600, 64, 16);
    started = env.cyc;
    env.cores[0].issue(REQ_RD_UNIQUE, line, 1);
    wait_admit(0, line, OP_RD_UNIQUE, started, admit);
    if (admit == null) return;
    env.wait_cycles(5);
    seq.scrub(1, 0);
    wait_core_idle(0, 5000);
    retired = log.retire_cyc(admit);
    env.wait_cycles(env.num_sets * env.num_ways + 100);
    seq.scrub(0);
    env.wait_cycles(20);

    // Scrub met the owned way and left it alone
    met = 0;
    env.sb.scrub_steps(0, steps, sets);
    foreach (steps[i])
    if (steps[i] > admit.cyc && (retired < 0 || steps[i] < retired) && sets[i] == set) met++;
    note($sformatf("%0d scrub lookups of set %0d while the fill owned way 0", met, set));
    if (met == 0) fail("scrub never met the set while the fill owned its way");
    read_error_count(ERR_DATA_CE, count);
    if (count != 0) fail($sformatf("%0d corrected errors logged for a line already replaced", count));

    // The fill's data survived the scrub
    request(0, REQ_WRITEBACK, line, 1);
    request(2, REQ_RD_SHARED, line, 1);
    if (env.cores[2].get_data(line) != env.sb.value_of(line)) fail("fill data lost to the scrub");
  endtask
endclass

// Cycles of a clean-and-invalidate of one full slice
class kl_test_mnt_flush_cycles extends kl_test_mnt_base;
  int held_tags = 2;
  int dirty_tags = 6;

  // Start the environment alone, for tests that run their own flushes.
  // Call it through super, because Verilator dispatches a class-scoped
  // call of a virtual task to the override, which would recurse here.
  task start_env(kl_env env);
    super.run(env);
  endtask

  // Every way of every set: half dirty, some of that held M by cores
  task fill_slice(longint tag_base);
    int core;
    longint line;
    foreach (env.cores[c]) env.cores[c].cfg.store_on_grant = 1;
    for (int tag = 0; tag < env.num_ways; tag++) begin
      for (int set = 0; set < env.num_sets; set++) begin
        line = env.amap.make_line(0, set, tag_base + tag);
        core = (set + tag) % env.num_cores;
        if (tag < held_tags + dirty_tags) env.cores[core].issue(REQ_RD_UNIQUE, line);
        else env.cores[core].issue(REQ_RD_SHARED, line);
      end
    end
    foreach (env.cores[c]) wait_core_idle(c, 200000);
    for (int tag = 0; tag < env.num_ways; tag++) begin
      for (int set = 0; set < env.num_sets; set++) begin
        line = env.amap.make_line(0, set, tag_base + tag);
        core = (set + tag) % env.num_cores;
        if (tag >= held_tags + dirty_tags) env.cores[core].drop(line);
        else if (tag >= held_tags) env.cores[core].issue(REQ_WRITEBACK, line);
      end
    end
    foreach (env.cores[c]) wait_core_idle(c, 200000);
    wait_trackers_idle();
    foreach (env.cores[c]) env.cores[c].cfg.store_on_grant = 0;
  endtask

  // One flush from the same filled state, with no other traffic, so that the
  // two flushes compare cycle for cycle
  task flush(int scope, longint first, longint last, output longint cycles, output int peak);
    seq.run_op(kl_mnt_seq::OP_CLEAN_INV, scope, 0, 0, 0, first, last, 500000);
    cycles = seq.done_cyc - seq.start_cyc;
    peak = env.sb.mnt_peak;
    wait_trackers_idle();
  endtask

  virtual task run(kl_env env);
    longint single;
    longint all_cycles;
    longint range_cycles;
    int all_peak;
    int range_peak;
    int lines;
    int peak;
    longint line;
    bit [LINE_BITS-1:0] value;
    super.run(env);
    lines = env.num_sets * env.num_ways;

    // One dirty line alone, for reference
    line = env.amap.make_line(0, 1, 'hF00);
    make_dirty(1, line, 0, value);
    wait_trackers_idle();
    seq.run_op(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line);
    single = seq.done_cyc - seq.start_cyc;
    note($sformatf("one dirty line: %0d cycles", single));

    // Whole-slice walk
    note($sformatf("filling %0d lines, %0d%% dirty", lines, 100 * (held_tags + dirty_tags) /
                   env.num_ways));
    fill_slice(0);
    flush(kl_mnt_seq::SCOPE_ALL, 0, 0, all_cycles, all_peak);

    // A range of sixteen times the slice capacity over the same lines
    fill_slice(0);
    flush(kl_mnt_seq::SCOPE_RANGE, 0, env.amap.make_line(0, env.num_sets - 1, 16 * env.num_ways - 1),
          range_cycles, range_peak);

    $display("[MNT] flush of %0d lines: all %0d cycles (%.2f lines per cycle, peak %0d line operations), range %0d cycles (peak %0d), one line %0d cycles, %0d cycles at one line at a time",
             lines, all_cycles, real'(lines) / real'(all_cycles), all_peak, range_cycles,
             range_peak, single, single * lines);
    if (all_peak < 2 || range_peak < 2) fail("the engine worked one line at a time");
    if (range_cycles > all_cycles)
      fail($sformatf("the range took %0d cycles, longer than the whole-slice walk of %0d",
                     range_cycles, all_cycles));
  endtask
endclass

// A whole-slice flush while patrol scrub runs at its shortest interval.
// Scrub takes no snoop-driven tracker while the flush runs, so the flush
// keeps two line operations in flight, and scrub goes on once it is done.
class kl_test_mnt_flush_scrub extends kl_test_mnt_flush_cycles;
  // A scrub lookup offered before the slice sees the start can still be
  // admitted in the first cycles after the start write, and done follows
  // the slice's finish by up to 4 cycles
  localparam int START_SLACK = 4;
  localparam int DONE_SLACK = 4;

  virtual task run(kl_env env);
    longint off_cycles;
    longint on_cycles;
    longint start;
    longint done;
    int off_peak;
    int on_peak;
    int during;
    int warm;
    int after;
    start_env(env);

    note("flush of the filled slice with scrub off");
    fill_slice(0);
    flush(kl_mnt_seq::SCOPE_ALL, 0, 0, off_cycles, off_peak);

    note("flush of the filled slice with scrub on");
    fill_slice(0);
    seq.scrub(1, 0);
    warm = scrub_trackers(0, env.cyc);
    while (scrub_trackers(0, env.cyc) < warm + 4 && !env.hung) env.wait_cycles(1);
    flush(kl_mnt_seq::SCOPE_ALL, 0, 0, on_cycles, on_peak);
    start = seq.start_cyc;
    done = seq.done_cyc;

    // Scrub goes on after the flush, over the lines filled again
    fill_slice(1);
    after = scrub_trackers(done, env.cyc);
    seq.scrub(0);

    during = scrub_trackers(start + START_SLACK, done - DONE_SLACK);
    note($sformatf(
         "flush of %0d lines: %0d cycles with scrub off (peak %0d), %0d with scrub on (peak %0d), %0d scrub trackers during it, %0d after",
         env.num_sets * env.num_ways,
         off_cycles,
         off_peak,
         on_cycles,
         on_peak,
         during,
         after
         ));
    if (scrub_trackers(0, start) == 0) fail("scrub took no tracker before the flush");
    if (during != 0)
      foreach (env.sb.scrub_trk_cyc[0][i])
      if (env.sb.scrub_trk_cyc[0][i] > start + START_SLACK &&
          env.sb.scrub_trk_cyc[0][i] <= done - DONE_SLACK)
        fail($sformatf(
             "scrub took a tracker at cycle %0d, %0d cycles into the flush",
             env.sb.scrub_trk_cyc[0][i],
             env.sb.scrub_trk_cyc[0][i] - start
             ));
    if (on_peak < 2) fail("the flush had fewer than two line operations in flight with scrub on");
    if (after == 0) fail("scrub took no tracker after the flush");
  endtask

  // Scrub trackers of slice 0 admitted after the first cycle and up to the last
  function int scrub_trackers(longint first, longint last);
    int count;
    count = 0;
    if (!env.sb.scrub_trk_cyc.exists(0)) return 0;
    foreach (env.sb.scrub_trk_cyc[0][i])
    if (env.sb.scrub_trk_cyc[0][i] > first && env.sb.scrub_trk_cyc[0][i] <= last) count++;
    return count;
  endfunction
endclass

// Done of a clean must not wait for dirty victims evicted after its last
// line operation retired
class kl_test_mnt_late_victim extends kl_test_mnt_base;
  // Completion follows the finish by at most 4 cycles. The status flops take
  // their value at the edge that closes the cycle, so irq is sampled high at
  // most one cycle later still.
  localparam int DONE_BOUND = 4;
  localparam int LATE_VICTIMS = 2;
  localparam int LATE_LIMIT = 2000;

  // Fail on a done later than the bound, or only report its distance
  bit check_bound = 0;
  longint status_cyc;
  longint worst_latency;

  // Poll the status from the answer on, to see done apart from irq
  bit polling;

  task poll_status();
    bit [31:0] status;
    status_cyc = -1;
    polling = 1;
    while (polling && status_cyc < 0 && !env.hung) begin
      seq.read_status(status);
      if (status[kl_mnt_seq::DONE_BIT]) status_cyc = env.cyc;
    end
    polling = 0;
  endtask

  // Trackers of maintenance line operations that have not retired
  function int mnt_trackers_active();
    int count;
    count = 0;
    foreach (env.sb.slices[s])
    foreach (env.sb.slices[s].trk[t])
    if (env.sb.slices[s].trk[t].state != KL_TS_IDLE && env.sb.is_mnt(env.sb.slices[s].trk[t].op))
      count++;
    return count;
  endfunction

  // Wait until the walk has decided every probe and its trackers have retired
  task wait_walk_retired(longint probes_before, int probes, output longint retired_cyc);
    longint start_cyc;
    int quiet;
    start_cyc = env.cyc;
    quiet = 0;
    retired_cyc = -1;
    while (quiet < 30 && !env.hung) begin
      env.wait_cycles(1);
      if (all_probes() - probes_before >= probes && env.sb.mnt_pending.size() == 0 &&
          mnt_trackers_active() == 0) begin
        if (quiet == 0) retired_cyc = env.cyc;
        quiet++;
      end else quiet = 0;
      if (env.cyc - start_cyc > 20000) begin
        fail("the walk's line operations did not retire within 20000 cycles");
        return;
      end
    end
  endtask

  // A dirty line in a one-way class set, evicted by a fill with its write
  // response held back
  task evict_held(int slice, int set, longint tag, output longint dirty);
    longint fill;
    longint writes_before;
    bit [LINE_BITS-1:0] value;
    dirty = env.amap.make_line(slice, set, tag);
    fill = env.amap.make_line(slice, set, tag + 'h1000);
    make_dirty(0, dirty, 1, value);
    env.mems[slice].cfg.hold_b_line[dirty] = 1;
    writes_before = env.mems[slice].writes;
    request(1, REQ_RD_SHARED, fill, 1);
    request(1, REQ_EVICT, fill, 1);
    wait_writes(slice, writes_before + 1);
    wait_trackers_idle();
  endtask

  // Probe decisions of every slice
  function longint all_probes();
    longint count;
    count = 0;
    foreach (env.probes[s]) count += env.probes[s].probe_results;
    return count;
  endfunction

  task trial(int op, int scope, int index);
    longint early;
    longint late[$];
    int late_slice[$];
    longint target;
    longint probes_before;
    longint retired_cyc;
    longint release_cyc;
    longint answer_cyc;
    longint latency;
    int target_set;
    int target_way;
    bit [31:0] status;
    bit ok;

    // Write a victim before the start, answered after the walk
    note($sformatf("trial %0d: op %0d scope %0d", index, op, scope));
    evict_held(0, 16 + index, 'h600 + index, early);

    // Hold the target in E, so that its line operation takes a tracker
    target_set = 48 + index;
    target = env.amap.make_line(0, target_set, 'h620 + index);
    request(2, REQ_RD_SHARED, target);
    target_way = fill_way(target);
    wait_trackers_idle();

    probes_before = all_probes();
    seq.start(op, scope, 0, target_set, target_way, 0, 0, ok);
    if (!ok) begin
      env.mems[0].cfg.hold_b_line.delete();
      return;
    end
    wait_walk_retired(probes_before, (scope == kl_mnt_seq::SCOPE_ALL) ?
                      env.num_slices * env.num_sets * env.num_ways : 1, retired_cyc);
    note($sformatf("last line operation retired by cycle %0d", retired_cyc));

    // Evict dirty lines after that retirement, in every slice there is
    for (int k = 0; k < LATE_VICTIMS; k++) begin
      longint line;
      evict_held(k % env.num_slices, 32 + 2 * index + k, 'h640 + 4 * index + k, line);
      late.push_back(line);
      late_slice.push_back(k % env.num_slices);
    end
    seq.read_status(status);
    if (!seq.running || status[kl_mnt_seq::DONE_BIT])
      fail($sformatf("done before memory answered the write of line %h (status %h)", early,
                     status));

    // Answer the early write alone
    release_cyc = env.cyc;
    fork
      poll_status();
    join_none
    env.mems[0].cfg.hold_b_line.delete(early);
    while (!(env.mems[0].b_cyc.exists(early) && env.mems[0].b_cyc[early] >= release_cyc) &&
           !env.hung) begin
      if (env.cyc - release_cyc > 200) begin
        fail($sformatf("memory did not answer the write of line %h", early));
        break;
      end
      env.wait_cycles(1);
    end
    answer_cyc = env.mems[0].b_cyc.exists(early) ? env.mems[0].b_cyc[early] : env.cyc;
    note($sformatf("write of line %h answered in cycle %0d, %0d later writes still held", early,
                   answer_cyc, late.size()));
    while ((seq.running || status_cyc < 0) && env.cyc - answer_cyc < LATE_LIMIT && !env.hung)
      env.wait_cycles(1);

    // Let a read in flight finish before the APB is used again
    if (polling) begin
      polling = 0;
      env.wait_cycles(4);
    end

    if (seq.running) begin
      fail($sformatf(
           "no done within %0d cycles of the answer of the last write owed at the last retirement, so it waits for writes that started later",
           LATE_LIMIT));
    end else begin
      latency = seq.done_cyc - answer_cyc;
      if (latency > worst_latency) worst_latency = latency;
      note($sformatf(
           "irq high %0d cycles after the answer of the last write owed, REG_MNT_STATUS read done %0d cycles after it",
           latency, status_cyc - answer_cyc));
      if (check_bound && latency > DONE_BOUND + 1)
        fail($sformatf("irq high %0d cycles after the slice finished, the bound is %0d cycles",
                       latency, DONE_BOUND));
      foreach (late[k])
      if (env.mems[late_slice[k]].b_cyc.exists(late[k]))
        fail($sformatf("the late write of line %h was answered before done", late[k]));
    end

    // Let the late writes go, then check the status and memory
    foreach (late[k]) env.mems[late_slice[k]].cfg.hold_b_line.delete(late[k]);
    seq.wait_done();
    wait_trackers_idle();
    expect_memory(early, env.sb.value_of(early), "early victim");
    foreach (late[k]) expect_memory(late[k], env.sb.value_of(late[k]), "late victim");
    if (op == kl_mnt_seq::OP_CLEAN_INV) expect_state(2, target, LINE_I);
    else expect_state(2, target, LINE_S);
    env.cores[2].drop(target);
  endtask

  virtual task run(kl_env env);
    super.run(env);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 24;
      env.mems[s].cfg.wr_latency = 24;
    end
    saved_wr_latency = 24;
    set_way_mask(1, 'b1);
    trial(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_SETWAY, 0);
    trial(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_SETWAY, 1);
    trial(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_ALL, 2);
    trial(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_ALL, 3);
    note($sformatf("longest distance from the finish to irq: %0d cycles", worst_latency));
  endtask
endclass

// The same trials, failing when done comes later than the bound
class kl_test_mnt_done_bound extends kl_test_mnt_late_victim;
  function new();
    check_bound = 1;
  endfunction
endclass

// Bit flips in tag entries of slice 0, made in the RAM between accesses
class kl_tag_injector;
  static virtual kl_fault_if vif;

  kl_env env;
  int errors;

  function new(kl_env env);
    this.env = env;
    errors = 0;
  endfunction

  function int entry_width();
    return vif.entry_w;
  endfunction

  function int tag_width();
    return vif.tag_w;
  endfunction

  // Flip one bit of the code word of a set and way, data bits first
  task flip(int set, int way, int position);
    int flips_before;
    flips_before = vif.flipped;
    vif.bank = set % vif.banks;
    vif.row = set / vif.banks;
    vif.pos = way * vif.entry_w + position;
    vif.flip_req++;
    #1;
    if (vif.flipped != flips_before + 1) begin
      errors++;
      env.errors++;
      $error("[TEST] no tag injection at this build (set %0d way %0d bit %0d)", set, way, position);
      return;
    end
    $display("[TEST] %0d: flipped bit %0d of the tag entry of set %0d way %0d", env.cyc, position,
             set, way);
  endtask

  // Hold one bit of the code word at the inverse of its present value
  task stick(int set, int way, int position);
    int flips_before;
    flips_before = vif.flipped;
    vif.bank = set % vif.banks;
    vif.row = set / vif.banks;
    vif.pos = way * vif.entry_w + position;
    vif.stick_req++;
    #1;
    if (vif.flipped != flips_before + 1) begin
      errors++;
      env.errors++;
      $error("[TEST] no tag injection at this build (set %0d way %0d bit %0d)", set, way, position);
      return;
    end
    $display("[TEST] %0d: bit %0d of the tag entry of set %0d way %0d stuck at %0d", env.cyc,
             position, set, way, vif.stuck_value);
  endtask

  function void unstick();
    vif.stuck = 0;
  endfunction
endclass

// Patrol scrub over single- and double-bit tag errors
class kl_test_scrub_tag extends kl_test_mnt_base;
  kl_tag_injector tags;

  // Scrub every way of slice 0 for some passes
  task scrub_passes(int passes);
    seq.scrub(1, 3);
    env.wait_cycles(passes * env.num_sets * env.num_ways * 6 + 100);
    seq.scrub(0);
    env.wait_cycles(50);
    wait_trackers_idle();
  endtask

  task expect_count(int err_type, int want, string what);
    int count;
    read_error_count(err_type, count);
    if (count != want)
      fail($sformatf("%s: %0d errors of type %0d counted, expected %0d", what, count, err_type,
                     want));
  endtask

  task read_occupancy(int cls, output int value);
    bit [31:0] word;
    read_slice_reg(0, SREG_OCC_BASE + cls, word);
    value = word[15:0];
  endtask

  virtual task run(kl_env env);
    longint fixed[2];
    int fixed_set[2];
    int fixed_way[2];
    longint lost;
    int lost_set;
    int lost_way;
    int position;
    int second;
    int occ_before;
    int occ_after;
    bit [31:0] info;
    bit [LINE_BITS-1:0] value;
    super.run(env);
    tags = new(env);
    fixed_set = '{10, 12};
    lost_set = 20;
    lost = env.amap.make_line(0, lost_set, 'hA10);

    // Place two clean lines and a dirty line, none held
    foreach (fixed[i]) begin
      fixed[i] = env.amap.make_line(0, fixed_set[i], 'hA00 + i);
      request(0, REQ_RD_SHARED, fixed[i]);
      fixed_way[i] = fill_way(fixed[i]);
      request(0, REQ_EVICT, fixed[i]);
      wait_trackers_idle();
    end
    request(1, REQ_RD_UNIQUE, lost);
    lost_way = fill_way(lost);
    env.cores[1].store(lost);
    value = env.cores[1].get_data(lost);
    request(1, REQ_WRITEBACK, lost);
    wait_trackers_idle();
    clear_error_log();

    // Flip one data bit and one check bit
    position = $urandom_range(tags.entry_width() - 8);
    tags.flip(fixed_set[0], fixed_way[0], position);
    position = tags.entry_width() - 1 - $urandom_range(6);
    tags.flip(fixed_set[1], fixed_way[1], position);
    scrub_passes(2);
    check_error_log("single-bit tag errors", ERR_TAG_CE, fixed_set[0], fixed_way[0], fixed[0], 2,
                    1);
    expect_count(ERR_TAG_HARD, 0, "single-bit tag errors");
    expect_count(ERR_TAG_UE, 0, "single-bit tag errors");

    // Read the corrected entries again
    foreach (fixed[i]) begin
      request(2, REQ_RD_SHARED, fixed[i]);
      if (env.probes[0].last_kind != KIND_HIT)
        fail($sformatf("line %h no longer hits after its tag was corrected", fixed[i]));
      request(2, REQ_EVICT, fixed[i]);
      wait_trackers_idle();
    end
    expect_count(ERR_TAG_CE, 2, "reads after the correction");

    // Flip two bits of the tag field, so that the raw entry still reads
    // valid and dirty
    clear_error_log();
    read_occupancy(0, occ_before);
    position = $urandom_range(tags.tag_width() - 1);
    do second = $urandom_range(tags.tag_width() - 1); while (second == position);
    note($sformatf("double-bit error in the tag entry of dirty line %h", lost));
    tags.flip(lost_set, lost_way, position);
    tags.flip(lost_set, lost_way, second);
    scrub_passes(2);
    expect_count(ERR_TAG_UE, 1, "double-bit tag error");
    expect_count(ERR_TAG_CE, 0, "double-bit tag error");
    read_slice_reg(0, SREG_ERR_INFO, info);
    note($sformatf("double-bit tag error logged as %h", info));
    if (info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W] != ERR_TAG_UE)
      fail($sformatf("first error logged with type %0d", info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W]));
    if (info[SREG_ERR_SYN_LSB+:7] == 0) fail("the double-bit tag error was logged with syndrome 0");
    if (!info[SREG_ERR_SYN_LSB+7]) fail("the lost dirty line is not marked in syndrome bit 7");
    if (info[SREG_ERR_OVERFLOW_BIT]) fail("overflow set after one error");
    check_location("double-bit tag error", lost_set, lost_way);
    read_occupancy(0, occ_after);
    if (occ_after != occ_before - 1)
      fail($sformatf("occupancy of class 0 went from %0d to %0d, expected one less", occ_before,
                     occ_after));

    // Read the lost line from memory
    env.sb.tag_lost(0, lost_set, lost_way);
    request(3, REQ_RD_SHARED, lost);
    if (env.probes[0].last_kind != KIND_MISS) fail("the line lost to a tag error still hits");
    if (env.cores[3].get_data(lost) != kl_mem_init(lost))
      fail("the line lost to a tag error does not read as memory holds it");
    if (env.cores[3].get_data(lost) == value) fail("the lost dirty data came back");
    expect_count(ERR_TAG_UE, 1, "read after the double-bit error");
  endtask

  // Set and way of the first error
  task check_location(string what, int set, int way);
    bit [31:0] location;
    read_slice_reg(0, SREG_ERR_LOC, location);
    if (location[SREG_ERR_SET_LSB+:16] != set || location[SREG_ERR_WAY_LSB+:4] != way)
      fail($sformatf("%s: logged set %0d way %0d, expected set %0d way %0d", what,
                     location[SREG_ERR_SET_LSB+:16], location[SREG_ERR_WAY_LSB+:4], set, way));
  endtask
endclass

// Tag errors met by core reads: replay, a stuck bit and a lost entry
class kl_test_tag_lookup extends kl_test_mnt_base;
  kl_tag_injector tags;

  task expect_count(int err_type, int want, string what);
    int count;
    read_error_count(err_type, count);
    if (count != want)
      fail($sformatf("%s: %0d errors of type %0d counted, expected %0d", what, count, err_type,
                     want));
  endtask

  // A clean line in way 0 of a set, held by no core
  task place_clean(int set, longint tag, output longint line, output int way);
    line = env.amap.make_line(0, set, tag);
    request(0, REQ_RD_SHARED, line);
    way = fill_way(line);
    request(0, REQ_EVICT, line);
    wait_trackers_idle();
  endtask

  // Results of the first lookup of a core's read and its re-entries
  task read_results(int core, longint line, output int kinds[$]);
    kl_cex_event admit;
    longint started;
    kinds.delete();
    started = env.cyc;
    env.cores[core].issue(REQ_RD_SHARED, line);
    wait_admit(core, line, OP_RD_SHARED, started, admit);
    wait_core_idle(core);
    wait_trackers_idle();
    if (admit == null) return;
    foreach (log.events[i])
    if (log.events[i].kind == CEX_RESULT && log.events[i].trk == admit.trk &&
        log.events[i].cyc > admit.cyc && log.events[i].cyc <= log.retire_cyc(admit))
      kinds.push_back(log.events[i].res);
    note($sformatf("core %0d's read of %h gave results %p", core, line, kinds));
  endtask

  virtual task run(kl_env env);
    longint line;
    int set;
    int way;
    int position;
    int second;
    int kinds[$];
    bit [31:0] info;
    super.run(env);
    tags = new(env);
    must_cover('{"result REPLAY"});

    // Read over a single-bit error
    set = 10;
    place_clean(set, 'hB00, line, way);
    clear_error_log();
    position = $urandom_range(tags.entry_width() - 1);
    tags.flip(set, way, position);
    read_results(2, line, kinds);
    if (kinds.size() != 2 || kinds[0] != KIND_REPLAY || kinds[1] != KIND_HIT)
      fail($sformatf("read over a single-bit tag error gave %p, expected a replay and a hit",
                     kinds));
    check_error_log("single-bit tag error", ERR_TAG_CE, set, way, line, 1, 0);
    expect_state(2, line, LINE_E);
    read_results(3, line, kinds);
    if (kinds.size() != 1 || kinds[0] != KIND_HIT)
      fail($sformatf("read after the correction gave %p, expected a hit", kinds));
    expect_count(ERR_TAG_CE, 1, "read after the correction");
    request(2, REQ_EVICT, line);
    request(3, REQ_EVICT, line);
    wait_trackers_idle();

    // Read over a stuck bit, which the replay meets again
    set = 12;
    place_clean(set, 'hB10, line, way);
    clear_error_log();
    position = $urandom_range(tags.entry_width() - 1);
    tags.stick(set, way, position);
    read_results(2, line, kinds);
    tags.unstick();
    if (kinds.size() != 2 || kinds[0] != KIND_REPLAY || kinds[1] != KIND_HIT)
      fail($sformatf("read over a stuck tag bit gave %p, expected one replay and a hit", kinds));
    check_error_log("stuck tag bit", ERR_TAG_CE, set, way, line, 1, 1);
    expect_count(ERR_TAG_HARD, 1, "stuck tag bit");
    expect_state(2, line, LINE_E);

    // Read over a double-bit error in a clean entry
    set = 14;
    place_clean(set, 'hB20, line, way);
    clear_error_log();
    position = $urandom_range(tags.tag_width() - 1);
    do second = $urandom_range(tags.tag_width() - 1); while (second == position);
    tags.flip(set, way, position);
    tags.flip(set, way, second);
    env.sb.tag_lost(0, set, way);
    read_results(3, line, kinds);
    if (kinds.size() != 1 || kinds[0] != KIND_MISS)
      fail($sformatf("read over a double-bit tag error gave %p, expected a miss", kinds));
    expect_count(ERR_TAG_UE, 1, "double-bit tag error");
    read_slice_reg(0, SREG_ERR_INFO, info);
    note($sformatf("double-bit tag error logged as %h", info));
    if (info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W] != ERR_TAG_UE)
      fail($sformatf("error logged with type %0d", info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W]));
    if (info[SREG_ERR_SYN_LSB+:7] == 0) fail("the double-bit tag error was logged with syndrome 0");
    if (info[SREG_ERR_SYN_LSB+7]) fail("a clean entry is marked as a lost dirty line");
    if (env.cores[3].get_data(line) != env.sb.value_of(line))
      fail("the read over a double-bit tag error returned other data than memory's");
    expect_state(3, line, LINE_E);
  endtask
endclass

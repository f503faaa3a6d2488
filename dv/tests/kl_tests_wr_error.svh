// Memory write errors and later reads

// A clean, a victim write-back and a flush whose writes memory refuses
class kl_test_clean_write_error extends kl_test_mnt_base;
  localparam int PRESS_CLASS = 3;
  localparam int FIRST_SET = 40;

  virtual task run(kl_env env);
    super.run(env);
    foreach (env.mems[s]) env.mems[s].cfg.wr_latency = 60;

    // Class 3 has way 0 alone, so one of its misses evicts way 0 of a set
    set_way_mask(PRESS_CLASS, 'b1);

    clean_case(AXI_SLVERR, 0);
    clean_case(AXI_DECERR, 1);
    victim_case(AXI_SLVERR);
    flush_case(AXI_SLVERR, 0);
    flush_case(AXI_DECERR, 1);
    if (env.sb.refused_kept != 2)
      fail($sformatf(
           "the model kept %0d refused lines in the array, expected 2", env.sb.refused_kept));
  endtask

  // Make a line dirty in class 3, in the array or held M by core 0
  task dirty_line(longint line, bit held, output int way, output bit [LINE_BITS-1:0] value);
    wait_trackers_idle();
    request(0, REQ_RD_UNIQUE, line, PRESS_CLASS);
    way = fill_way(line);
    env.cores[0].store(line);
    value = env.cores[0].get_data(line);
    if (!held) request(0, REQ_WRITEBACK, line, PRESS_CLASS);
    wait_trackers_idle();
  endtask

  // Wait until memory has answered every write
  task wait_memory_quiet(int limit = 5000);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!env.quiet() && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("memory still busy after %0d cycles", limit));
        return;
      end
      env.wait_cycles(1);
    end
    env.wait_cycles(4);
  endtask

  // Read a line with a core and compare the result kind and data
  task read_back(int core, longint line, int kind, bit [LINE_BITS-1:0] want, string what);
    wait_trackers_idle();
    request(core, REQ_RD_SHARED, line, 0);
    if (env.probes[0].last_kind != kind)
      fail($sformatf(
           "%s: read of line %h had result kind %0d, expected %0d",
           what,
           line,
           env.probes[0].last_kind,
           kind
           ));
    if (env.cores[core].get_state(line) == LINE_I)
      fail($sformatf("%s: core %0d got no copy of line %h", what, core, line));
    else if (env.cores[core].get_data(line) != want)
      fail($sformatf(
           "%s: core %0d read line %h with bits%s differing",
           what,
           core,
           line,
           diff_text(
               env.cores[core].get_data(line) ^ want
           )
           ));
    else note($sformatf("%s: core %0d read line %h as expected", what, core, line));
  endtask

  // Clean with a refused write: the line stays, and is lost once evicted
  task clean_case(int resp, bit held);
    longint line;
    longint evictor;
    int set;
    int way;
    longint writes_before;
    bit [LINE_BITS-1:0] older;
    bit [LINE_BITS-1:0] value;
    string what;
    set = FIRST_SET + held;
    line = env.amap.make_line(0, set, 'h700 + held);
    evictor = env.amap.make_line(0, set, 'h710 + held);
    what = held ? "set/way clean of a line held in M" : "range clean of a dirty line";
    older = env.store.read(line);

    // Memory refuses the clean's write
    dirty_line(line, held, way, value);
    clear_error_log();
    env.mems[0].cfg.wr_err_line[line] = resp;
    note($sformatf("%s: line %h in way %0d, memory answers %0d", what, line, way, resp));
    if (held) seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_SETWAY, 0, set, way);
    else seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line);
    env.mems[0].cfg.wr_err_line.delete(line);
    wait_trackers_idle();
    check_mem_log(what, ERR_MEM_WR, resp, set, way, line);
    expect_memory(line, older, {what, ", memory after the refused write"});
    if (held && env.cores[0].get_state(line) != LINE_I && env.cores[0].get_data(line) != value)
      fail($sformatf("%s: core 0 kept line %h with other data", what, line));

    // Reads hit the clean line and return the data memory refused
    read_back(1, line, KIND_HIT, value, {what, ", read while the line stays"});

    // Set pressure evicts the line, which is not written again
    writes_before = env.mems[0].writes;
    request(2, REQ_RD_SHARED, evictor, PRESS_CLASS);
    wait_trackers_idle();
    if (env.probes[0].last_kind != KIND_MISS || env.probes[0].last_way != way)
      fail($sformatf("%s: line %h was not evicted from way %0d", what, evictor, way));
    expect_state(1, line, LINE_I);
    if (env.mems[0].writes != writes_before)
      fail($sformatf(
           "%s: memory took %0d writes when the clean line was evicted",
           what,
           env.mems[0].writes - writes_before
           ));
    expect_memory(line, older, {what, ", memory after the eviction"});

    // Reads now miss and return memory's older copy
    read_back(3, line, KIND_MISS, older, {what, ", read after the eviction"});
    request(3, REQ_EVICT, line);
    request(2, REQ_EVICT, evictor);
  endtask

  // Victim write-back with a refused write: the line has left the cache
  task victim_case(int resp);
    longint line;
    longint evictor;
    int set;
    int way;
    bit [LINE_BITS-1:0] older;
    bit [LINE_BITS-1:0] value;
    set = FIRST_SET + 2;
    line = env.amap.make_line(0, set, 'h720);
    evictor = env.amap.make_line(0, set, 'h721);
    older = env.store.read(line);
    dirty_line(line, 0, way, value);
    clear_error_log();
    env.mems[0].cfg.wr_err_line[line] = resp;
    note($sformatf("victim write-back of line %h, memory answers %0d", line, resp));
    request(2, REQ_RD_SHARED, evictor, PRESS_CLASS);
    wait_memory_quiet();
    env.mems[0].cfg.wr_err_line.delete(line);
    if (env.probes[0].last_kind != KIND_MISS || env.probes[0].last_way != way)
      fail($sformatf("line %h did not take way %0d as victim", evictor, way));
    check_mem_log("victim write-back", ERR_MEM_WR, resp, set, way, line);
    expect_memory(line, older, "victim write-back, memory after the refused write");
    read_back(1, line, KIND_MISS, older, "victim write-back, read after the refused write");
    request(1, REQ_EVICT, line);
    request(2, REQ_EVICT, evictor);
  endtask

  // Clean and invalidate of every line: the refused line is lost and the
  // others reach memory
  task flush_case(int resp, bit held);
    longint line;
    longint other;
    int set;
    int way;
    int other_way;
    bit [LINE_BITS-1:0] older;
    bit [LINE_BITS-1:0] value;
    bit [LINE_BITS-1:0] other_value;
    string what;
    set   = FIRST_SET + 3 + 2 * held;
    line  = env.amap.make_line(0, set, 'h730 + held);
    other = env.amap.make_line(0, set + 1, 'h740 + held);
    what  = held ? "flush of a line held in M" : "flush of a dirty line";
    older = env.store.read(line);
    dirty_line(line, held, way, value);
    dirty_line(other, held, other_way, other_value);
    clear_error_log();
    env.mems[0].cfg.wr_err_line[line] = resp;
    note($sformatf("%s: line %h refused, line %h accepted", what, line, other));
    seq.run_op(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_ALL);
    env.mems[0].cfg.wr_err_line.delete(line);
    wait_trackers_idle();
    check_mem_log(what, ERR_MEM_WR, resp, set, way, line);
    expect_state(0, line, LINE_I);
    expect_state(0, other, LINE_I);
    expect_memory(line, older, {what, ", memory after the refused write"});
    expect_memory(other, other_value, {what, ", memory after the accepted write"});
    read_back(1, line, KIND_MISS, older, {what, ", read of the refused line"});
    read_back(1, other, KIND_MISS, other_value, {what, ", read of the accepted line"});
    request(1, REQ_EVICT, line);
    request(1, REQ_EVICT, other);
  endtask
endclass

// Device writes and reads around refused memory writes
class kl_test_device_write_error extends kl_test_stash_base;
  localparam int PRESS_CLASS = 3;
  kl_mnt_seq mnt;

  virtual task run(kl_env env);
    super.run(env);
    mnt = new(env, name);
    fork
      mnt.monitor();
    join_none
    mnt.setup();
    foreach (env.mems[s]) env.mems[s].cfg.wr_latency = 60;
    set_way_mask(PRESS_CLASS, 'b1);
    noalloc_case(0, '1);
    noalloc_case(1, {$urandom(), $urandom()});
    clean_case();
    stash_summary();
  endtask

  task clear_log();
    env.apb.write_ok(slice_reg(0, SREG_ERR_CLEAR), 1);
    env.apb.write_ok(REG_IRQ_STATUS, 1 << IRQ_ERR_BIT);
  endtask

  // One memory write error logged by slice 0 for a line
  task check_log(string what, int resp, longint line);
    bit [31:0] value;
    bit [31:0] line_hi;
    read_slice_reg(0, SREG_ERR_CNT_BASE + ERR_MEM_WR - 1, value);
    if (value != 1) fail($sformatf("%s: %0d memory write errors counted, expected 1", what, value));
    read_slice_reg(0, SREG_ERR_INFO, value);
    if (value[SREG_ERR_TYPE_LSB+:4] != ERR_MEM_WR || value[SREG_ERR_SYN_LSB+:2] != resp)
      fail($sformatf(
           "%s: error info %h, expected type %0d response %0d", what, value, ERR_MEM_WR, resp));
    read_slice_reg(0, SREG_ERR_LINE_LO, value);
    read_slice_reg(0, SREG_ERR_LINE_HI, line_hi);
    if ({line_hi[5:0], value} != line)
      fail($sformatf("%s: logged line %h, expected %h", what, {line_hi[5:0], value}, line));
  endtask

  task wait_quiet(int limit = 20000);
    longint start_cyc;
    start_cyc = env.cyc;
    while ((env.active_trackers() != 0 || !env.quiet()) && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail("trackers or memory still busy");
        return;
      end
      env.wait_cycles(1);
    end
    env.wait_cycles(4);
  endtask

  // Device read of a line, compared with what it must return
  task device_read(longint line, bit [511:0] want, string what);
    bit [511:0] got;
    int resp[2];
    read_line(3, line, got, resp);
    if (resp[0] != AXI_OKAY || resp[1] != AXI_OKAY)
      fail($sformatf("%s: device read of line %h answered %0d and %0d", what, line, resp[0], resp[1]
           ));
    else if (got != want)
      fail($sformatf("%s: device read line %h as %h, expected %h", what, line, got, want));
    else note($sformatf("%s: device read line %h as expected", what, line));
  endtask

  // A write without the hint to a line that is not resident. It is
  // performed once in the eviction buffer, so BRESP comes before memory's
  // answer and only the log reports the loss.
  task noalloc_case(int index, bit [63:0] strb);
    longint line;
    bit [511:0] older;
    bit [511:0] dev_data;
    string what;
    line = env.amap.make_line(0, 20 + index, 'hA00 + index);
    what = (strb == '1) ? "whole-line write without hint" : "partial write without hint";
    older = env.store.read(line);
    dev_data = random_line();
    clear_log();
    env.mems[0].cfg.wr_err_line[line] = AXI_SLVERR;
    note($sformatf("%s to line %h, memory answers SLVERR", what, line));
    write_and_wait(6, line, dev_data, strb, 0, AXI_OKAY);
    env.mems[0].cfg.wr_err_line.delete(line);
    wait_quiet();
    check_log(what, AXI_SLVERR, line);
    if (env.store.read(line) != older) fail($sformatf("%s: memory changed", what));
    device_read(line, older, what);
    wait_quiet();
    request(0, REQ_RD_SHARED, line);
    if (env.probes[0].last_kind != KIND_MISS) fail($sformatf("%s: the line was allocated", what));
    expect_line(0, line, older, {what, ", core read"});
    request(0, REQ_EVICT, line);
  endtask

  // A clean with a refused write, then device reads and a device write of
  // the kept line
  task clean_case();
    longint line;
    longint evictor;
    bit [511:0] older;
    bit [511:0] value;
    bit [511:0] dev_data;
    bit [63:0] strb;
    line = env.amap.make_line(0, 24, 'hA10);
    evictor = env.amap.make_line(0, 24, 'hA11);
    older = env.store.read(line);

    // Dirty line in way 0 of class 3, cleaned with a refused write
    request(0, REQ_RD_UNIQUE, line, PRESS_CLASS);
    env.cores[0].store(line);
    value = env.cores[0].get_data(line);
    request(0, REQ_WRITEBACK, line, PRESS_CLASS);
    wait_quiet();
    clear_log();
    env.mems[0].cfg.wr_err_line[line] = AXI_SLVERR;
    note($sformatf("clean of line %h, memory answers SLVERR", line));
    mnt.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line);
    env.mems[0].cfg.wr_err_line.delete(line);
    wait_quiet();
    check_log("clean", AXI_SLVERR, line);
    device_read(line, value, "clean, read while the line stays");

    // A partial device write makes the kept line dirty again, and its next
    // write to memory carries the whole line
    dev_data = random_line();
    strb = {$urandom(), $urandom()};
    write_and_wait(5, line, dev_data, strb, 0);
    value = merge(value, dev_data, strb);
    device_read(line, value, "clean, read after a partial device write");
    mnt.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line);
    wait_quiet();
    if (env.store.read(line) != value)
      fail("memory after the second clean is not the kept line under the device's bytes");

    // Refused again, then evicted: device reads return memory's older copy
    older = env.store.read(line);
    dev_data = random_line();
    write_and_wait(5, line, dev_data, '1, 0);
    clear_log();
    env.mems[0].cfg.wr_err_line[line] = AXI_SLVERR;
    mnt.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line);
    env.mems[0].cfg.wr_err_line.delete(line);
    wait_quiet();
    check_log("second refused clean", AXI_SLVERR, line);
    device_read(line, dev_data, "second refused clean, read while the line stays");
    request(1, REQ_RD_SHARED, evictor, PRESS_CLASS);
    wait_quiet();
    device_read(line, older, "second refused clean, read after the eviction");
    request(1, REQ_EVICT, evictor);
  endtask
endclass

// Random traffic with maintenance operations and memory read and write errors
class kl_test_mnt_mem_error extends kl_test_random;
  kl_mnt_seq seq;
  int rounds = 8;
  int gap = 1500;

  virtual task run(kl_env env);
    int ops[4] = '{
        kl_mnt_seq::OP_CLEAN,
        kl_mnt_seq::OP_CLEAN_INV,
        kl_mnt_seq::OP_CLEAN,
        kl_mnt_seq::OP_INV
    };
    longint read_errors;
    longint write_errors;
    longint flagged;
    this.env = env;
    start();
    seq = new(env, name);
    fork
      seq.monitor();
    join_none
    seq.setup();
    setup_registers();
    setup_pools();
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 40;
      env.mems[s].cfg.wr_latency = 40;
      env.mems[s].seq.rd_err_pct = 4;
      env.mems[s].seq.wr_err_pct = 10;
      env.mems[s].seq.err_resp   = (s % 2) ? AXI_DECERR : AXI_SLVERR;
    end
    foreach (env.cores[c]) env.cores[c].cfg.store_on_grant = 1;
    note($sformatf(
         "random traffic from %0d cores with %0d maintenance operations", env.num_cores, rounds));
    for (int round = 0; round < rounds && !env.hung; round++) begin
      traffic(gap);
      note($sformatf("all-lines op %0d under random traffic", ops[round%4]));
      seq.run_op(ops[round%4], kl_mnt_seq::SCOPE_ALL);
    end
    traffic(gap);
    env.drain();

    read_errors = 0;
    write_errors = 0;
    flagged = 0;
    foreach (env.mems[s]) begin
      read_errors += env.mems[s].read_errors;
      write_errors += env.mems[s].write_errors;
    end
    foreach (env.cores[c]) flagged += env.cores[c].data_errors;
    note($sformatf(
         "%0d read and %0d write errors injected, %0d lines flagged at the cores, %0d refused lines kept by a clean and read %0d times there, %0d of them left the array since",
         read_errors,
         write_errors,
         flagged,
         env.sb.refused_kept,
         env.sb.refused_hits,
         env.sb.refused_left
         ));
    if (read_errors == 0 || write_errors == 0) fail("no error was injected");
    if (flagged == 0) fail("no core saw an error flag");
    if (env.sb.refused_kept == 0) fail("no clean kept a line whose write memory refused");
    if (env.sb.refused_hits == 0) fail("no core read a kept line while it stayed in the array");

    // Each slice logs its memory's own response code
    foreach (env.mems[s]) begin
      bit [31:0] info;
      if (env.mems[s].read_errors == 0 && env.mems[s].write_errors == 0) continue;
      read_slice_reg(s, SREG_ERR_INFO, info);
      if (info[SREG_ERR_TYPE_LSB+:4] != ERR_MEM_RD && info[SREG_ERR_TYPE_LSB+:4] != ERR_MEM_WR)
        fail($sformatf(
             "slice %0d logged type %0d, expected a memory error", s, info[SREG_ERR_TYPE_LSB+:4]));
      else if (info[SREG_ERR_SYN_LSB+:2] != env.mems[s].seq.err_resp)
        fail($sformatf(
             "slice %0d logged response %0d, memory answered %0d",
             s,
             info[SREG_ERR_SYN_LSB+:2],
             env.mems[s].seq.err_resp
             ));
    end
  endtask
endclass

// Stash port tests

// Random device bursts over a pool of lines
class kl_dev_seq;
  kl_env env;
  kl_dev_burst proto;
  longint lines[$];
  int num_ids = 4;
  int max_outstanding = 8;
  int write_pct = 60;
  int hint_pct = 60;
  int full_pct = 50;
  int max_len = 7;
  int max_gap = 8;
  bit allow_illegal = 0;
  bit wrap_on = 1;
  int cold_first = -1;
  int cold_pct = 0;
  int hot_lines = 0;
  int hot_pct = 0;
  int cold_drawn;
  kl_dev_burst drawn[$];
  longint sent;
  bit stop;

  function new(kl_env env);
    this.env = env;
    proto = new();
    sent = 0;
    stop = 0;
    cold_drawn = 0;
  endfunction

  // Draw every burst ahead of the traffic, because randomize() is slow
  function void draw(int count);
    for (int i = 0; i < count; i++) begin
      kl_dev_burst b;
      b = new();
      b.num_ids = num_ids;
      b.num_lines = lines.size();
      b.max_len = max_len;
      b.hint_pct = hint_pct;
      b.full_pct = full_pct;
      b.max_gap = max_gap;
      b.allow_illegal = allow_illegal;
      b.cold_first = (cold_first < 0) ? lines.size() : cold_first;
      b.cold_pct = (cold_first < 0) ? 0 : cold_pct;
      b.hot_lines = hot_lines;
      b.hot_pct = (hot_lines > 0) ? hot_pct : 0;
      if (!b.randomize() with {
            write dist {1 := write_pct, 0 := 100 - write_pct};
            if (!wrap_on) kind != AXI_WRAP;
          }) begin
        $error("[SEQ] burst %0d could not be drawn", i);
        continue;
      end
      place(b);
      if (b.cold) cold_drawn++;
      if (b.write) b.fill_payload();
      drawn.push_back(b);
    end
  endfunction

  // Address of the drawn line, kept inside one 4 KB page
  function void place(kl_dev_burst b);
    longint base;
    longint window;
    longint bytes;
    base = lines[b.line_index] << 6;
    if (b.kind == AXI_WRAP) begin
      window = 32 * (longint'(b.len) + 1);
      b.addr = base - (base % window) + 32 * b.start_beat;
    end else begin
      bytes  = 32 * (longint'(b.len) + 1);
      b.addr = base + 32 * b.start_beat;
      if ((b.addr & 'hFFF) + bytes > 'h1000) b.addr = (b.addr | 'hFFF) + 1 - bytes;
    end
  endfunction

  // Feed the agent, holding a burst back while it would meet another one
  task run(int limit_cycles);
    longint start;
    start = env.cyc;
    while (drawn.size() != 0 && !stop && !env.hung && env.cyc - start < limit_cycles) begin
      if (env.dev.outstanding() < max_outstanding && !env.dev.conflicts(drawn[0])) begin
        env.dev.send(drawn.pop_front());
        sent++;
      end else env.wait_cycles(1);
    end
  endtask
endclass

// Steps shared by the stash tests
class kl_test_stash_base extends kl_test_random;
  int stash_class = 0;

  virtual task run(kl_env env);
    this.env = env;
    env.dev.enabled = 1;
    start();
  endtask

  task set_stash_class(int cls);
    bit err;
    env.apb.write(REG_STASH_CLASS, cls, err);
    if (err) fail($sformatf("stash class %0d refused", cls));
    else begin
      stash_class = cls;
      env.sb.stash.set_stash_class(cls, env.cyc);
    end
  endtask

  function kl_dev_burst make_burst(bit write, int id, longint addr, int len, int kind = AXI_INCR,
                                   bit hint = 0, int size = 5);
    kl_dev_burst b;
    b = new();
    b.write = write;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.kind = kind;
    b.size = size;
    b.hint = hint;
    b.gap = 0;
    return b;
  endfunction

  // A write of one whole or partial line
  function kl_dev_burst line_write(int id, longint line, bit [511:0] data, bit [63:0] strb,
                                   bit hint);
    kl_dev_burst b;
    b = make_burst(1, id, line << 6, 1, AXI_INCR, hint);
    b.wdata = '{data[255:0], data[511:256]};
    b.wstrb = '{strb[31:0], strb[63:32]};
    return b;
  endfunction

  function kl_dev_burst line_read(int id, longint line);
    return make_burst(0, id, line << 6, 1);
  endfunction

  function bit [511:0] random_line();
    bit [511:0] value;
    for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function bit [511:0] merge(bit [511:0] base, bit [511:0] data, bit [63:0] strb);
    for (int b = 0; b < 64; b++) if (strb[b]) base[b*8+:8] = data[b*8+:8];
    return base;
  endfunction

  task wait_burst(kl_dev_burst b, int limit = 20000);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!b.done && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("device %s not answered after %0d cycles", b.describe(), limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_device_idle(int limit = 50000);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!env.dev.idle() && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("device still busy after %0d cycles", limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Write a line and wait for its BRESP
  task write_and_wait(int id, longint line, bit [511:0] data, bit [63:0] strb, bit hint,
                      int expect_resp = AXI_OKAY);
    kl_dev_burst b;
    b = line_write(id, line, data, strb, hint);
    env.dev.send(b);
    wait_burst(b);
    if (b.done && b.bresp != expect_resp)
      fail($sformatf("BRESP %0d for the write of line %h, expected %0d", b.bresp, line, expect_resp
           ));
  endtask

  // Read a line through the port
  task read_line(int id, longint line, output bit [511:0] value, output int resp[2]);
    kl_dev_burst b;
    b = line_read(id, line);
    env.dev.send(b);
    wait_burst(b);
    value = '0;
    resp  = '{-1, -1};
    for (int beat = 0; beat < b.rdata.size() && beat < 2; beat++) begin
      value[beat*256+:256] = b.rdata[beat];
      resp[beat] = b.rresp[beat];
    end
  endtask

  function void expect_line(int core, longint line, bit [511:0] want, string what);
    if (env.cores[core].get_data(line) != want)
      fail($sformatf("%s: core %0d holds %h, expected %h", what, core,
                     env.cores[core].get_data(line), want));
  endfunction

  // Lines the cores share, and core 0's own, for device bursts
  function void device_pool(ref longint lines[$]);
    kl_core_seq core_seq;
    core_seq = env.cores[0].seq;
    lines.delete();
    for (int i = 0; i < core_seq.shared_lines; i++)
      lines.push_back(core_seq.pool_line(i, core_seq.shared_span, core_seq.shared_set_base,
                                         core_seq.shared_tag_base));
    core_seq.own_pool(lines);
  endfunction

  function void stash_summary();
    kl_stash_sb st;
    st = env.sb.stash;
    note($sformatf(
         "device: %0d writes, %0d reads, %0d W beats, %0d R beats, %0d BRESP errors, %0d RRESP errors",
         env.dev.writes_accepted,
         env.dev.reads_accepted,
         env.dev.w_beats,
         env.dev.r_beats,
         env.dev.b_errors,
         env.dev.r_errors
         ));
    note($sformatf("model: %0d line operations, at most %0d in flight over %0d IDs and %0d slices",
                   st.ops_admitted, st.max_in_flight, st.max_ids_in_flight,
                   st.max_slices_in_flight));
    note($sformatf("model: %0d writes beside another ID's write of their line, %0d reads beside another read of theirs, %0d read results swapped",
                   st.shared_line_writes, st.shared_line_reads, st.read_swaps));
  endfunction
endclass

// Line A then flag F with one AWID while cores hold A
class kl_test_stash_flag extends kl_test_stash_base;
  int trials = 6;

  virtual task run(kl_env env);
    super.run(env);
    for (int trial = 0; trial < trials && !env.hung; trial++) one_trial(trial);
    stash_summary();
  endtask

  task one_trial(int trial);
    longint line_a;
    longint line_f;
    bit [511:0] value_a;
    bit [511:0] flag;
    bit [511:0] old_flag;
    kl_dev_burst burst_a;
    kl_dev_burst burst_f;
    int polls;
    bit seen;
    line_a = env.amap.make_line(trial % env.num_slices, 8 + trial, 'h300 + trial);
    line_f = env.amap.make_line((trial + 1) % env.num_slices, 20 + trial, 'h380 + trial);

    // Cores take A: core 1 in M, in E or both cores in S
    case (trial % 3)
      0: begin
        request(1, REQ_RD_UNIQUE, line_a);
        env.cores[1].store(line_a);
      end
      1: request(1, REQ_RD_UNIQUE, line_a);
      default: begin
        request(1, REQ_RD_SHARED, line_a);
        request(2, REQ_RD_SHARED, line_a);
      end
    endcase
    request(3, REQ_RD_SHARED, line_f);
    old_flag = env.cores[3].get_data(line_f);
    request(3, REQ_EVICT, line_f);

    // Device: A in full, then one flag byte of F, one ID
    value_a = random_line();
    flag = '0;
    flag[7:0] = 8'h5A ^ old_flag[7:0];
    burst_a = line_write(7, line_a, value_a, '1, trial % 2);
    burst_f = line_write(7, line_f, flag, 64'h1, trial % 2);
    note($sformatf("trial %0d: A %h held by cores, F %h, hint %0d", trial, line_a, line_f,
                   trial % 2));
    env.dev.send(burst_a);
    env.dev.send(burst_f);

    // Core 3 polls F; once it sees the flag it must see the new A
    seen  = 0;
    polls = 0;
    while (!seen && polls < 200 && !env.hung) begin
      request(3, REQ_RD_SHARED, line_f);
      polls++;
      if (env.cores[3].get_data(line_f)[7:0] == flag[7:0]) seen = 1;
      request(3, REQ_EVICT, line_f);
    end
    if (!seen) fail($sformatf("trial %0d: the flag never reached core 3", trial));
    request(3, REQ_RD_SHARED, line_a);
    expect_line(3, line_a, value_a, "A after the flag");
    expect_state(1, line_a, LINE_I);
    wait_burst(burst_f);
    if (!burst_a.done || burst_a.bresp != AXI_OKAY || burst_f.bresp != AXI_OKAY)
      fail($sformatf("trial %0d: BRESP %0d and %0d", trial, burst_a.bresp, burst_f.bresp));
    note($sformatf("trial %0d: flag seen after %0d polls", trial, polls));
    request(3, REQ_EVICT, line_a);
  endtask
endclass

// Partial writes to lines that cores hold
class kl_test_stash_partial extends kl_test_stash_base;
  virtual task run(kl_env env);
    super.run(env);
    for (int trial = 0; trial < 8 && !env.hung; trial++) one_trial(trial);
    stash_summary();
  endtask

  task one_trial(int trial);
    longint line;
    bit [511:0] held;
    bit [511:0] dev_data;
    bit [63:0] strb;
    bit [511:0] want;
    bit hint;
    line = env.amap.make_line(trial % env.num_slices, 30 + trial, 'h500 + trial);
    hint = trial[0];

    // Core 0 in M or E, or cores 0 and 1 in S
    case (trial / 2 % 4)
      0, 1: begin
        request(0, REQ_RD_UNIQUE, line);
        env.cores[0].store(line);
      end
      2: request(0, REQ_RD_UNIQUE, line);
      default: begin
        request(0, REQ_RD_SHARED, line);
        request(1, REQ_RD_SHARED, line);
      end
    endcase
    held = env.cores[0].get_data(line);
    dev_data = random_line();
    strb = {$urandom(), $urandom()};
    note($sformatf("trial %0d: partial write of line %h held as %s, hint %0d, strobes %h", trial,
                   line, env.cores[0].get_state(line).name(), hint, strb));
    write_and_wait(3, line, dev_data, strb, hint);

    // No copy is left, and the merged line reaches the next reader
    expect_state(0, line, LINE_I);
    expect_state(1, line, LINE_I);
    want = merge(held, dev_data, strb);
    request(2, REQ_RD_SHARED, line);
    expect_line(2, line, want, "merged line");
    request(2, REQ_EVICT, line);
  endtask
endclass

// A partial write over a double-bit error, then a core read
class kl_test_stash_poison extends kl_test_stash_base;
  kl_ded_injector injector;

  virtual task run(kl_env env);
    super.run(env);
    injector = new(env);
    set_stash_class(2);
    one_case(0, 40, 1);
    one_case(1, 44, 0);
    stash_summary();
  endtask

  // A dirty line in slice 0 with two bits of one word flipped on its way
  // into the array. A clean line would be fetched again by the merge.
  task fill_with_error(longint line, output int word);
    int bits[$];
    int set;
    bit [511:0] stored;
    set  = kl_line_set(line, env.num_slices, env.num_sets);
    word = $urandom_range(7);
    bits.delete();
    bits.push_back($urandom_range(31));
    bits.push_back(32 + $urandom_range(31));
    request(0, REQ_RD_UNIQUE, line);
    env.cores[0].store(line);
    stored = env.cores[0].get_data(line);
    injector.arm(set, -1, word, bits);
    request(0, REQ_WRITEBACK, line);
    for (int wait_cyc = 0; wait_cyc < 200 && !injector.fired; wait_cyc++) env.wait_cycles(1);
    if (!injector.fired) fail($sformatf("no array write of line %h to corrupt", line));
    env.sb.corrupt_array_word(line, stored ^ injector.line_mask, word);
  endtask

  task one_case(int index, int set, bit leave_partial);
    longint line;
    int word;
    bit [511:0] dev_data;
    bit [63:0] strb;
    bit [511:0] value;
    int resp[2];
    int flagged_before;
    line = env.amap.make_line(0, set, 'h600 + index);
    fill_with_error(line, word);
    dev_data = random_line();

    // Either leave one byte of the bad word, or cover it and nothing else
    if (leave_partial) begin
      strb = {$urandom(), $urandom()};
      strb[word*8+:8] = 8'hFF;
      strb[word*8+($urandom_range(7))] = 1'b0;
    end else begin
      strb = '0;
      strb[word*8+:8] = 8'hFF;
    end
    note($sformatf("line %h: word %0d uncorrectable, device strobes %h", line, word, strb));
    write_and_wait(4, line, dev_data, strb, 1);

    // Device read: the error is found per line, so both beats answer SLVERR
    read_line(5, line, value, resp);
    note($sformatf("device read of line %h: RRESP %0d %0d", line, resp[0], resp[1]));
    if (leave_partial && (resp[0] != AXI_SLVERR || resp[1] != AXI_SLVERR))
      fail($sformatf("the poisoned line answered RRESP %0d %0d", resp[0], resp[1]));
    if (!leave_partial && (resp[0] != AXI_OKAY || resp[1] != AXI_OKAY))
      fail("a fully overwritten word still reads as an error");

    // Core read: error flag and I when poisoned, else the merged line
    flagged_before = env.cores[1].data_errors;
    request(1, REQ_RD_SHARED, line);
    if (leave_partial) begin
      if (env.cores[1].data_errors != flagged_before + 1)
        fail($sformatf("core read of poisoned line %h had no error flag", line));
      expect_state(1, line, LINE_I);
    end else begin
      if (env.cores[1].data_errors != flagged_before)
        fail($sformatf("core read of line %h had the error flag", line));
      expect_state(1, line, LINE_E);
      request(1, REQ_EVICT, line);
    end
  endtask
endclass

// A merge read that memory answers with SLVERR
class kl_test_stash_merge_fail extends kl_test_stash_base;
  virtual task run(kl_env env);
    longint line;
    bit [511:0] dev_data;
    bit [63:0] strb;
    bit [511:0] want;
    int slice;
    super.run(env);
    set_stash_class(1);
    for (int trial = 0; trial < 4 && !env.hung; trial++) begin
      slice = trial % env.num_slices;
      line = env.amap.make_line(slice, 12 + trial, 'h700 + trial);
      env.mems[slice].cfg.rd_err_line[line] = AXI_SLVERR;
      if (trial >= 2) env.mems[slice].cfg.wr_err_line[line] = AXI_SLVERR;
      dev_data = random_line();
      strb = {$urandom(), $urandom()};
      strb[0] = 1'b0;
      note($sformatf("trial %0d: hinted partial write of line %h, merge read fails%s", trial, line,
                     (trial >= 2) ? ", memory write fails too" : ""));
      write_and_wait(2, line, dev_data, strb, 1, (trial >= 2) ? AXI_SLVERR : AXI_OKAY);

      // Memory holds the device's bytes over its old line, or nothing new
      want = (trial >= 2) ? kl_mem_init(line) : merge(kl_mem_init(line), dev_data, strb);
      env.wait_cycles(4);
      if (env.store.read(line) != want)
        fail($sformatf("memory holds %h for line %h, expected %h", env.store.read(line), line, want));
      env.mems[slice].cfg.rd_err_line.delete(line);
      env.mems[slice].cfg.wr_err_line.delete(line);
      request(0, REQ_RD_SHARED, line);
      expect_line(0, line, want, "line after the failed merge");
      request(0, REQ_EVICT, line);
    end
    stash_summary();
  endtask
endclass

// Device reads of a missing line whose memory read fails
class kl_test_stash_read_fail extends kl_test_stash_base;
  virtual task run(kl_env env);
    longint line;
    bit [511:0] value;
    int resp[2];
    int slice;
    super.run(env);
    for (int trial = 0; trial < 2 && !env.hung; trial++) begin
      slice = trial % env.num_slices;
      line = env.amap.make_line(slice, 14 + trial, 'h740 + trial);
      env.mems[slice].cfg.rd_err_line[line] = AXI_SLVERR;
      note($sformatf("trial %0d: device read of line %h, memory read fails", trial, line));
      read_line(3, line, value, resp);
      if (resp[0] != AXI_SLVERR && resp[1] != AXI_SLVERR)
        fail($sformatf("RRESP %0d %0d for a line whose memory read failed", resp[0], resp[1]));

      // The line reads as memory holds it once memory answers again
      env.mems[slice].cfg.rd_err_line.delete(line);
      read_line(3, line, value, resp);
      if (resp[0] != AXI_OKAY || resp[1] != AXI_OKAY)
        fail($sformatf("RRESP %0d %0d for the read again", resp[0], resp[1]));
      if (value != kl_mem_init(line))
        fail($sformatf("line %h reads %h, memory holds %h", line, value, kl_mem_init(line)));
    end
    stash_summary();
  endtask
endclass

// FIXED bursts and wrong sizes answer SLVERR and perform nothing
class kl_test_stash_bad_burst extends kl_test_stash_base;
  virtual task run(kl_env env);
    kl_dev_burst bursts[$];
    longint line;
    longint lookups_before;
    super.run(env);
    line = env.amap.make_line(0, 9, 'h800);
    lookups_before = 0;
    foreach (env.probes[s]) lookups_before += env.probes[s].lookups;
    bursts.push_back(make_burst(1, 1, line << 6, 1, AXI_FIXED, 1));
    bursts.push_back(make_burst(1, 2, line << 6, 1, AXI_INCR, 1, 4));
    bursts.push_back(make_burst(1, 3, line << 6, 3, AXI_INCR, 0, 6));
    bursts.push_back(make_burst(0, 1, line << 6, 1, AXI_FIXED));
    bursts.push_back(make_burst(0, 2, line << 6, 2, AXI_INCR, 0, 3));
    bursts.push_back(make_burst(1, 4, line << 6, 2, AXI_WRAP, 1));
    foreach (bursts[i]) begin
      if (bursts[i].write) begin
        bursts[i].full_strobes = 1;
        bursts[i].fill_payload();
      end
      note($sformatf("offering %s", bursts[i].describe()));
      env.dev.send(bursts[i]);
    end
    foreach (bursts[i]) begin
      wait_burst(bursts[i]);
      if (bursts[i].write && bursts[i].bresp != AXI_SLVERR)
        fail($sformatf("BRESP %0d for %s", bursts[i].bresp, bursts[i].describe()));
      if (!bursts[i].write) begin
        if (bursts[i].rresp.size() != bursts[i].len + 1)
          fail($sformatf("%0d beats for %s", bursts[i].rresp.size(), bursts[i].describe()));
        foreach (bursts[i].rresp[beat])
        if (bursts[i].rresp[beat] != AXI_SLVERR)
          fail($sformatf("RRESP %0d on beat %0d of %s", bursts[i].rresp[beat], beat,
                         bursts[i].describe()));
      end
    end
    env.wait_cycles(20);
    foreach (env.probes[s]) lookups_before -= env.probes[s].lookups;
    if (lookups_before != 0) fail($sformatf("%0d lookups followed refused bursts", -lookups_before));
    if (env.store.read(line) != kl_mem_init(line)) fail("a refused write reached memory");

    // A legal write afterwards still works
    write_and_wait(1, line, random_line(), '1, 1);
    stash_summary();
  endtask
endclass

// Writes without the hint to lines that are not resident, and to one that is
class kl_test_stash_noalloc extends kl_test_stash_base;
  virtual task run(kl_env env);
    longint line;
    bit [511:0] dev_data;
    bit [63:0] strb;
    bit [511:0] want;
    bit [511:0] held;
    longint noalloc_before;
    super.run(env);
    for (int trial = 0; trial < 4 && !env.hung; trial++) begin
      int slice;
      slice = trial % env.num_slices;
      line = env.amap.make_line(slice, 16 + trial, 'h900 + trial);
      dev_data = random_line();
      strb = trial[0] ? {$urandom(), $urandom()} : '1;
      noalloc_before = env.probes[slice].kinds.exists(KIND_NOALLOC_MISS) ?
          env.probes[slice].kinds[KIND_NOALLOC_MISS] : 0;
      note($sformatf("trial %0d: write without hint to line %h, strobes %h", trial, line, strb));
      write_and_wait(6, line, dev_data, strb, 0);
      if (!env.probes[slice].kinds.exists(KIND_NOALLOC_MISS) ||
          env.probes[slice].kinds[KIND_NOALLOC_MISS] != noalloc_before + 1)
        fail("the write did not end as a miss without allocation");
      want = merge(kl_mem_init(line), dev_data, strb);
      wait_trackers_idle();
      if (env.store.read(line) != want) fail($sformatf("memory holds %h, expected %h",
                                                      env.store.read(line), want));

      // The next read misses and gets the line from memory
      request(0, REQ_RD_SHARED, line);
      if (env.probes[slice].last_kind != KIND_MISS) fail("the line was allocated by the write");
      expect_line(0, line, want, "line after the write");

      // A second write without hint updates the resident line
      held = want;
      dev_data = random_line();
      strb = {$urandom(), $urandom()};
      write_and_wait(6, line, dev_data, strb, 0);
      expect_state(0, line, LINE_I);
      request(1, REQ_RD_SHARED, line);
      if (env.probes[slice].last_kind != KIND_HIT) fail("the resident line was not updated in place");
      expect_line(1, line, merge(held, dev_data, strb), "resident line after the write");
      request(1, REQ_EVICT, line);
    end
    stash_summary();
  endtask

  task wait_trackers_idle(int limit = 20000);
    longint start_cyc;
    start_cyc = env.cyc;
    while ((env.active_trackers() != 0 || !env.quiet()) && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail("trackers or memory still busy");
        return;
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// Hinted writes into a class whose way mask holds one way
class kl_test_stash_one_way extends kl_test_stash_base;
  virtual task run(kl_env env);
    longint lines[$];
    bit [511:0] values[$];
    int way;
    super.run(env);
    set_stash_class(5);
    way = env.num_ways - 2;
    set_way_mask(5, 1 << way);
    set_quota(5, 1);
    same_set_lines(0, 7, 5, 'hA00, lines);

    // Every write takes the one way and writes back the line before it
    foreach (lines[i]) begin
      values.push_back(random_line());
      write_and_wait(i % 4, lines[i], values[i], (i % 2) ? 64'hFFFF_0000_FFFF_0000 : '1, 1);
      if (env.probes[0].last_kind != KIND_MISS || env.probes[0].last_way != way)
        fail($sformatf("write %0d: result kind %0d way %0d, expected a miss into way %0d", i,
                       env.probes[0].last_kind, env.probes[0].last_way, way));
    end

    // Several IDs at once under a quota of one
    lines.delete();
    same_set_lines(0, 11, 6, 'hB00, lines);
    foreach (lines[i]) env.dev.send(line_write(i, lines[i], random_line(), '1, 1));
    wait_device_idle();

    // The first line went to memory and comes back from there
    lines.delete();
    same_set_lines(0, 7, 1, 'hA00, lines);
    request(1, REQ_RD_SHARED, lines[0]);
    expect_line(1, lines[0], values[0], "first stash line after its eviction");
    stash_summary();
  endtask
endclass

// A device write and a core RD_UNIQUE to one line in the same cycles
class kl_test_stash_race extends kl_test_stash_base;
  virtual task run(kl_env env);
    longint line;
    bit [511:0] dev_data;
    bit [63:0] strb;
    bit [511:0] old_value;
    int core_first;
    int device_first;
    super.run(env);
    core_first   = 0;
    device_first = 0;
    // The device path to the slice is a few cycles longer than the core's, so
    // the sweep starts well before zero and runs past it until the read wins
    for (int skew = -8; skew <= 10 && !env.hung; skew++) begin
      kl_dev_burst b;
      line = env.amap.make_line((skew + 8) % env.num_slices, 40 + skew, 'hC00);
      request(1, REQ_RD_SHARED, line);
      old_value = env.cores[1].get_data(line);
      request(1, REQ_EVICT, line);
      dev_data = random_line();
      strb = {$urandom(), $urandom()};
      b = line_write(2, line, dev_data, strb, skew[0]);
      if (skew < 0) begin
        env.dev.send(b);
        env.wait_cycles(-skew);
        env.cores[0].issue(REQ_RD_UNIQUE, line);
      end else begin
        env.cores[0].issue(REQ_RD_UNIQUE, line);
        env.wait_cycles(skew);
        env.dev.send(b);
      end
      wait_burst(b);
      wait_core_idle(0);

      // Either order is legal; the core holds the new line or none
      if (env.cores[0].get_state(line) == LINE_E) begin
        device_first++;
        note($sformatf("skew %0d: the write was performed first", skew));
        expect_line(0, line, merge(old_value, dev_data, strb), "RD_UNIQUE after the write");
        request(0, REQ_EVICT, line);
      end else begin
        core_first++;
        note($sformatf("skew %0d: the read was served first", skew));
      end
      request(3, REQ_RD_SHARED, line);
      expect_line(3, line, merge(old_value, dev_data, strb), "line after the race");
      request(3, REQ_EVICT, line);
    end
    note($sformatf("%0d trials with the core first, %0d with the device first", core_first,
                   device_first));
    if (core_first == 0 || device_first == 0) fail("the sweep did not reach both orders");
    stash_summary();
  endtask
endclass

// Random device bursts beside random core traffic
class kl_test_stash_random extends kl_test_stash_base;
  kl_dev_seq seq;
  int bursts = 200;

  function new();
    cycles = 8000;
  endfunction

  virtual function void configure_device();
  endfunction

  virtual task run(kl_env env);
    super.run(env);
    setup_registers();
    setup_pools();
    configure();
    set_stash_class($urandom_range(3));
    seq = new(env);
    device_pool(seq.lines);
    seq.hot_lines = 1;
    seq.hot_pct = 30;
    configure_device();
    seq.draw(bursts);
    note($sformatf("%0d device bursts drawn over %0d lines, stash class %0d", seq.drawn.size(),
                   seq.lines.size(), stash_class));
    fork
      seq.run(cycles * 8);
      traffic(cycles);
    join
    env.random_traffic(0);
    wait_device_idle();
    note($sformatf("%0d device bursts sent", seq.sent));
    if (seq.drawn.size() != 0) fail($sformatf("%0d bursts never sent", seq.drawn.size()));
    stash_summary();
    if (env.sb.stash.max_ids_in_flight < 2) fail("no two IDs had line operations in flight at once");
    if (env.num_slices > 1 && env.sb.stash.max_slices_in_flight < 2)
      fail("no two slices had device line operations in flight at once");
    if (env.sb.stash.shared_line_writes == 0)
      fail("no two IDs had writes of one line in the slices at once");
    if (env.sb.stash.shared_line_reads == 0)
      fail("no two reads of one line were in the slices at once");
  endtask
endclass

// B and R held back by the device, memory backpressure beside it
class kl_test_stash_backpressure extends kl_test_stash_random;
  function new();
    bursts = 200;
    cycles = 6000;
  endfunction

  virtual function void configure_device();
    env.dev.cfg.bready_pct = 25;
    env.dev.cfg.rready_pct = 25;
    env.dev.cfg.hold_max = 30;
    seq.write_pct = 50;
    seq.hot_pct = 50;
    foreach (env.mems[s]) begin
      env.mems[s].seq.set_backpressure(60);
      env.mems[s].cfg.rd_latency = 40;
      env.mems[s].cfg.wr_latency = 40;
    end
  endfunction
endclass

// Memory read and write errors under device and core traffic
class kl_test_stash_mem_error extends kl_test_stash_random;
  int cold_lines = 8;

  function new();
    cycles = 6000;
  endfunction

  // Add lines that only the device writes, half of them unreadable in memory
  virtual function void configure_device();
    seq.full_pct = 30;
    seq.hot_pct = 50;
    seq.cold_first = seq.lines.size();
    seq.cold_pct = 25;
    foreach (env.mems[s]) begin
      env.mems[s].seq.rd_err_pct = 4;
      env.mems[s].seq.wr_err_pct = 4;
      env.mems[s].seq.err_resp   = (s % 2) ? AXI_DECERR : AXI_SLVERR;
    end
    for (int i = 0; i < cold_lines * env.num_slices; i++) begin
      int slice;
      longint line;
      slice = i % env.num_slices;
      line  = env.amap.make_line(slice, 16 + (i / env.num_slices) % 8, 'h600 + i / env.num_slices);
      seq.lines.push_back(line);
      if (i / env.num_slices % 2 == 0)
        env.mems[slice].cfg.rd_err_line[line] = (slice % 2) ? AXI_DECERR : AXI_SLVERR;
    end
    note($sformatf("%0d device-only lines from pool index %0d, %0d%% of bursts go to them",
                   seq.lines.size() - seq.cold_first, seq.cold_first, seq.cold_pct));
  endfunction

  virtual task run(kl_env env);
    super.run(env);
    note($sformatf("%0d of the bursts went to device-only lines", seq.cold_drawn));
    note($sformatf("%0d failed merge reads, %0d BRESP and %0d RRESP errors at the device",
                   env.sb.stash.merge_failures, env.dev.b_errors, env.dev.r_errors));
    if (env.sb.stash.merge_failures == 0) fail("no merge read failed");
    if (env.dev.r_errors == 0) fail("no device read saw a memory error");
  endtask
endclass

// Reset in mid-traffic, with bursts offered through the reset
class kl_test_stash_reset extends kl_test_stash_random;
  virtual task run(kl_env env);
    kl_dev_burst first;
    longint line;
    bit [511:0] value;
    bit [511:0] got;
    int resp[2];
    super.run(env);

    // Traffic again, then a reset with the device busy
    seq.draw(60);
    env.random_traffic(1);
    fork
      seq.run(4000);
    join_none
    env.wait_cycles(300);
    note($sformatf("reset with %0d device bursts outstanding", env.dev.outstanding()));
    env.random_traffic(0);
    seq.stop = 1;
    fork
      env.reset();
      begin
        env.wait_cycles(2);
        line  = env.amap.make_line(0, 5, 'hD00);
        value = random_line();
        first = line_write(9, line, value, '1, 1);
        env.dev.send(first);
        env.dev.prime();
      end
    join
    env.sb.stash.set_stash_class(0);
    stash_class = 0;
    wait_burst(first);
    note($sformatf("port ready at cycle %0d, first core credit at %0d, write accepted at %0d",
                   env.dev.first_ready_cyc, env.cores[0].first_req_credit_cyc,
                   env.dev.first_aw_cyc));
    if (env.dev.first_ready_cyc < env.cores[0].first_req_credit_cyc)
      fail("the port was ready before the initialization sweep ended");
    if (env.dev.first_aw_cyc != env.dev.first_ready_cyc)
      fail("the write offered through reset was not taken in the first ready cycle");
    if (first.bresp != AXI_OKAY) fail($sformatf("BRESP %0d after reset", first.bresp));
    read_line(9, line, got, resp);
    if (got != value || resp[0] != AXI_OKAY || resp[1] != AXI_OKAY)
      fail("the line written in the first cycle reads back wrong");

    // Traffic again after the reset
    setup_pools();
    seq = new(env);
    device_pool(seq.lines);
    seq.draw(100);
    fork
      seq.run(cycles * 2);
      traffic(cycles / 2);
    join
    env.random_traffic(0);
    wait_device_idle();
    stash_summary();
  endtask
endclass

// Stash work for the other slices while one slice cannot take its own
class kl_test_stash_hol extends kl_test_stash_base;
  int stall_cycles = 2500;
  int stalled_ids = 4;
  int free_bursts = 24;

  virtual task run(kl_env env);
    longint held_line;
    kl_dev_burst stalled[$];
    kl_dev_burst others[$];
    longint done_cyc[$];
    longint sent_cyc;
    longint release_cyc;
    longint worst;
    int answered;
    int early;
    super.run(env);
    if (env.num_slices < 2) begin
      fail("needs at least two slices");
      return;
    end

    // Hold slice 0 with a quota of one taken by a slow core miss
    env.sb.set_env_limits(stall_cycles + 256, 64, 16);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = (s == 0) ? stall_cycles : 16;
      env.mems[s].cfg.wr_latency = 16;
    end
    set_stash_class(5);
    set_quota(5, 1);
    held_line = env.amap.make_line(0, 3, 'hE00);
    env.cores[0].issue(REQ_RD_SHARED, held_line, 5);
    env.wait_cycles(40);
    note($sformatf("core 0 miss of line %h holds the one class-5 tracker of slice 0", held_line));

    // Queue hinted writes for slice 0, one per ID, behind that miss
    for (int i = 0; i < stalled_ids; i++) begin
      kl_dev_burst b;
      b = line_write(i, env.amap.make_line(0, 8 + i, 'hE10), random_line(), '1, 1);
      stalled.push_back(b);
      env.dev.send(b);
    end
    env.wait_cycles(40);

    // Writes and reads for the other slices, over other IDs
    for (int i = 0; i < free_bursts; i++) begin
      kl_dev_burst b;
      longint line;
      line = env.amap.make_line(1 + i % (env.num_slices - 1), 8 + i / 4, 'hE40 + i % 4);
      case (i % 4)
        0: b = line_write(stalled_ids + i % 8, line, random_line(), '1, 1);
        1: b = line_write(stalled_ids + i % 8, line, random_line(), {$urandom(), $urandom()}, 1);
        2: b = line_write(stalled_ids + i % 8, line, random_line(), {$urandom(), $urandom()}, 0);
        default: b = line_read(stalled_ids + i % 8, line);
      endcase
      others.push_back(b);
      done_cyc.push_back(-1);
    end
    sent_cyc = env.cyc;
    foreach (others[i]) env.dev.send(others[i]);
    note($sformatf("%0d bursts for slices 1 to %0d sent behind %0d stalled writes for slice 0",
                   others.size(), env.num_slices - 1, stalled.size()));

    // Every other burst must be answered while slice 0 is still held
    answered = 0;
    release_cyc = -1;
    while (answered < others.size() && !env.hung && env.cyc - sent_cyc < stall_cycles * 2) begin
      env.wait_cycles(1);
      foreach (others[i]) begin
        if (done_cyc[i] < 0 && others[i].done) begin
          done_cyc[i] = env.cyc;
          answered++;
        end
      end
      if (release_cyc < 0 && env.cores[0].idle()) release_cyc = env.cyc;
    end
    worst = 0;
    early = 0;
    foreach (done_cyc[i]) begin
      if (done_cyc[i] - sent_cyc > worst) worst = done_cyc[i] - sent_cyc;
      if (done_cyc[i] >= 0 && (release_cyc < 0 || done_cyc[i] < release_cyc)) early++;
    end
    note($sformatf("%0d of %0d bursts answered, %0d of them while slice 0 was held, the last %0d cycles after sending; slice 0 %s",
                   answered, others.size(), early, worst,
                   (release_cyc < 0) ? "still held" : $sformatf(
                   "released at cycle %0d", release_cyc)));
    if (answered < others.size())
      fail($sformatf("%0d bursts for other slices never answered", others.size() - answered));
    else if (release_cyc >= 0)
      fail($sformatf("bursts for other slices were answered only after slice 0 was released at cycle %0d",
                     release_cyc));
    if (release_cyc < 0 && stalled[0].done)
      fail("the first write for slice 0 was answered before the miss ahead of it, so the test never held slice 0");

    // Let slice 0 go and finish
    wait_core_idle(0, stall_cycles * 2);
    wait_device_idle();
    foreach (stalled[i])
      if (stalled[i].bresp != AXI_OKAY) fail($sformatf("BRESP %0d for stalled write %0d", stalled[i].bresp, i));
    stash_summary();
  endtask
endclass

// Whole-line hinted writes over 16 IDs, lines per cycle
class kl_test_stash_throughput extends kl_test_stash_base;
  int bursts = 256;
  int num_ids = 16;

  // One W beat per cycle is half a line per cycle
  real target_lines = 0.5;

  virtual task run(kl_env env);
    real short_rate;
    real mixed_rate;
    super.run(env);
    set_stash_class(3);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 8;
      env.mems[s].cfg.wr_latency = 8;
    end
    measure("bursts of 2 lines", 2, 'h10_0000, short_rate);
    measure("bursts of 2, 4 and 8 lines", 0, 'h20_0000, mixed_rate);
    stash_summary();
    if (env.sb.stash.max_ids_in_flight < 2) fail("IDs did not overlap");
  endtask

  // Stream whole lines, each once, and time the first W beat to the last
  task measure(string label, int lines_per_burst, longint base, output real lines_per_cycle);
    kl_dev_burst list[$];
    longint start_cyc;
    longint end_cyc;
    longint beats_before;
    longint stalls_before;
    longint lines_sent;
    longint in_flight_sum;
    longint latency_before;
    longint performed_before;
    lines_sent = 0;
    for (int i = 0; i < bursts; i++) begin
      kl_dev_burst b;
      int lines;
      lines = (lines_per_burst != 0) ? lines_per_burst : 2 << (i % 3);
      b = make_burst(1, i % num_ids, (base + longint'(i) * 8) << 6, 2 * lines - 1, AXI_INCR, 1);
      b.full_strobes = 1;
      b.fill_payload();
      lines_sent += lines;
      list.push_back(b);
    end
    note($sformatf("%s: %0d bursts, %0d whole lines over %0d IDs", label, bursts, lines_sent,
                   num_ids));
    beats_before = env.dev.w_beats;
    stalls_before = env.dev.w_stalls;
    latency_before = env.sb.stash.perform_latency;
    performed_before = env.sb.stash.ops_performed;
    foreach (list[i]) env.dev.send(list[i]);
    while (env.dev.w_beats == beats_before && !env.hung) env.wait_cycles(1);
    start_cyc = env.cyc;
    in_flight_sum = 0;
    while (env.dev.aw_q.size() + env.dev.w_q.size() != 0 && !env.hung) begin
      env.wait_cycles(1);
      in_flight_sum += env.sb.stash.in_flight;
    end
    end_cyc = env.cyc;
    wait_device_idle();
    lines_per_cycle = real'(env.dev.w_beats - beats_before) / 2.0 / real'(end_cyc - start_cyc + 1);
    $display("[TEST] stash throughput, %s: %0d lines in %0d cycles, %.3f lines per cycle (target %.2f)",
             label, (env.dev.w_beats - beats_before) / 2, end_cyc - start_cyc + 1, lines_per_cycle,
             target_lines);
    note($sformatf("%s: W offered and not taken in %0d cycles, %.1f line operations in the slices on average, %.1f cycles from admission to performed",
                   label, env.dev.w_stalls - stalls_before,
                   real'(in_flight_sum) / real'(end_cyc - start_cyc + 1),
                   real'(env.sb.stash.perform_latency - latency_before) /
                   real'(env.sb.stash.ops_performed - performed_before)));
    if (lines_per_cycle < target_lines)
      fail($sformatf("%s: %.3f lines per cycle is below %.2f", label, lines_per_cycle, target_lines));
  endtask
endclass

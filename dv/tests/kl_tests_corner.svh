// Directed corner tests

// Epoch ends while a leader-set fill waits for its memory data
class kl_test_epoch_fill extends kl_test_base;
  int epoch_size;
  int follower_sets[$];
  longint next_tag;
  int offsets[4] = '{0, 1, 3, 7};
  int rounds_met;

  function bit is_leader(int set);
    foreach (KL_LEADER_SLOT[p]) if (set % 64 == KL_LEADER_SLOT[p]) return 1;
    return 0;
  endfunction

  function longint fresh_line(int set);
    next_tag++;
    return env.amap.make_line(0, set, next_tag);
  endfunction

  task wait_all_idle(int limit = 20000);
    foreach (env.cores[c]) wait_core_idle(c, limit);
    while (env.active_trackers() != 0 && !env.hung) env.wait_cycles(1);
  endtask

  // Allocations of slice 0 in the current epoch, as the model counts them
  function longint fills();
    return env.sb.slices[0].repl.epoch_fills;
  endfunction

  function longint epochs();
    return env.sb.slices[0].repl.epochs_done;
  endfunction

  // Misses to lines never used, spread over the follower sets and over
  // every core but core 0, which holds the leader fill
  task fill_followers(int count);
    for (int i = 0; i < count; i++)
      env.cores[1+i%(env.num_cores-1)].issue(REQ_RD_SHARED, fresh_line(
                                             follower_sets[i%follower_sets.size()]));
    env.wait_cycles(1);
    for (int c = 1; c < env.num_cores; c++) wait_core_idle(c);
  endtask

  // Bring the epoch count to a value with nothing in flight
  task fill_to(longint target);
    longint need;
    need = target - fills();
    if (need < 0) need += epoch_size;
    fill_followers(need);
    wait_all_idle();
    if (fills() != target)
      fail($sformatf("epoch holds %0d allocations, expected %0d", fills(), target));
  endtask

  task one_round(int round, int leader_set, int offset);
    longint held;
    longint epochs_before;
    longint resident[$];
    longint start_cyc;

    // Lines of the leader set that later reads hit
    for (int w = 0; w < 3; w++) begin
      longint line;
      line = fresh_line(leader_set);
      request(2, REQ_RD_SHARED, line);
      resident.push_back(line);
    end

    // The leader fill takes allocation number epoch_size - offset
    fill_to(epoch_size - 1 - offset);
    held = fresh_line(leader_set);
    env.mems[0].cfg.hold_r_line[held] = 1;
    epochs_before = epochs();
    note($sformatf(
         "round %0d: set %0d, fill of %h held, epoch ends %0d allocations later",
         round,
         leader_set,
         held,
         offset
         ));
    env.cores[0].issue(REQ_RD_SHARED, held);
    start_cyc = env.cyc;
    while (fills() != (epoch_size - offset) % epoch_size && !env.hung) begin
      if (env.cyc - start_cyc > 2000) begin
        fail("the held fill was not allocated");
        break;
      end
      env.wait_cycles(1);
    end

    // Finish the epoch with follower misses while the fill waits
    fill_followers(offset);
    if (epochs() != epochs_before + 1)
      fail($sformatf("round %0d: %0d epochs ended, expected 1", round, epochs() - epochs_before));
    if (env.cores[0].idle()) fail($sformatf("round %0d: the held fill finished early", round));
    else rounds_met++;

    // Hits and new victims in the set while the fill still owns its way. A
    // read of the held fill's victim line is chained behind it, so the
    // cores are not waited for until the data is released.
    foreach (resident[i]) env.cores[2].issue(REQ_RD_SHARED, resident[i]);
    for (int i = 0; i < 2; i++) env.cores[3].issue(REQ_RD_SHARED, fresh_line(leader_set));
    env.wait_cycles(150);

    // Release the data, then replace every way of the set one miss at a time
    env.mems[0].cfg.hold_r_line.delete(held);
    wait_all_idle();
    for (int w = 0; w < env.num_ways + 2; w++) request(3, REQ_RD_SHARED, fresh_line(leader_set));
    wait_all_idle();
  endtask

  virtual task run(kl_env env);
    int round;
    super.run(env);
    epoch_size = 1 << EPOCH_LOG2_MIN;
    next_tag   = 'h1000;
    rounds_met = 0;
    set_epoch_log2(EPOCH_LOG2_MIN);
    for (int s = 0; s < env.num_sets; s++) if (!is_leader(s)) follower_sets.push_back(s);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 20;
      env.mems[s].cfg.wr_latency = 20;
      env.mems[s].cfg.rd_reorder = 1;
    end
    foreach (env.cores[c]) env.cores[c].cfg.drop_after_read = 1;

    round = 0;
    foreach (KL_LEADER_SLOT[p]) begin
      foreach (offsets[i]) begin
        one_round(round, KL_LEADER_SLOT[p] % env.num_sets, offsets[(i+p)%4]);
        round++;
      end
    end
    note($sformatf(
         "%0d of %0d rounds ended an epoch while the leader fill waited", rounds_met, round));
  endtask
endclass

// Device reads and writes of a line whose dirty victim write waits for its
// memory response
class kl_test_evb_device extends kl_test_stash_base;
  localparam int CASE_READ = 0;
  localparam int CASE_HINT_PARTIAL = 1;
  localparam int CASE_PLAIN_PARTIAL = 2;
  localparam int CASE_HINT_FULL = 3;
  localparam int CASE_PLAIN_FULL = 4;
  localparam int NUM_CASES = 5;
  localparam int HOLD_CYCLES = 200;

  longint next_tag;

  function string case_name(int kind);
    case (kind)
      CASE_READ: return "device read";
      CASE_HINT_PARTIAL: return "partial write with the hint";
      CASE_PLAIN_PARTIAL: return "partial write without the hint";
      CASE_HINT_FULL: return "whole-line write with the hint";
      default: return "whole-line write without the hint";
    endcase
  endfunction

  // Make a line dirty in the array and return its value
  task make_dirty(longint line, output bit [511:0] value);
    request(0, REQ_RD_UNIQUE, line);
    env.cores[0].store(line);
    value = env.cores[0].get_data(line);
    request(0, REQ_WRITEBACK, line);
  endtask

  // Miss in the line's set until its victim write has reached memory
  task evict(int slice, int set, longint line, bit [511:0] value);
    longint start_writes;
    for (int i = 0; i < 3 * env.num_ways && env.store.read(line) != value && !env.hung; i++) begin
      next_tag++;
      request(1, REQ_RD_SHARED, env.amap.make_line(slice, set, next_tag));
      env.cores[1].drop(env.amap.make_line(slice, set, next_tag));
      env.wait_cycles(20);
    end
    if (env.store.read(line) != value) fail($sformatf("line %h was never written back", line));
  endtask

  task one_case(int kind, int slice);
    longint line;
    int set;
    bit [511:0] dirty;
    bit [511:0] data;
    bit [511:0] expected;
    bit [511:0] got;
    bit [63:0] strb;
    kl_dev_burst b;

    set  = 4 + kind;
    line = env.amap.make_line(slice, set, 'h500 + kind);
    make_dirty(line, dirty);

    // Hold the victim write's response once it is issued
    env.mems[slice].cfg.hold_b_line[line] = 1;
    evict(slice, set, line, dirty);
    note($sformatf("%s of line %h while its victim write waits for memory", case_name(kind), line));

    data = random_line();
    strb = (kind == CASE_HINT_FULL || kind == CASE_PLAIN_FULL) ? '1 : {$urandom(), $urandom()};
    expected = (kind == CASE_READ) ? dirty : merge(dirty, data, strb);
    if (kind == CASE_READ) b = line_read(kind, line);
    else
      b = line_write(kind, line, data, strb, kind == CASE_HINT_PARTIAL || kind == CASE_HINT_FULL);
    env.dev.send(b);

    // Nothing may finish before memory answers the victim write
    env.wait_cycles(HOLD_CYCLES);
    if (b.done)
      fail($sformatf("%s finished before memory answered the victim write", case_name(kind)));
    env.mems[slice].cfg.hold_b_line.delete(line);
    wait_burst(b);

    if (kind == CASE_READ) begin
      got = {b.rdata[1], b.rdata[0]};
      if (b.rresp[0] != AXI_OKAY || b.rresp[1] != AXI_OKAY)
        fail($sformatf("device read answered %0d and %0d", b.rresp[0], b.rresp[1]));
      if (got != dirty) fail("device read did not return the dirty victim data");
    end else if (b.bresp != AXI_OKAY) fail($sformatf("device write answered %0d", b.bresp));

    // A core reads the line back
    request(2, REQ_RD_SHARED, line);
    got = env.cores[2].get_data(line);
    if (got != expected)
      fail($sformatf("core read of line %h after the %s returned other data", line, case_name(kind)
           ));
    request(2, REQ_EVICT, line);
  endtask

  virtual task run(kl_env env);
    super.run(env);
    next_tag = 'h900;
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 30;
      env.mems[s].cfg.wr_latency = 30;
    end
    for (int round = 0; round < 2; round++)
      for (int kind = 0; kind < NUM_CASES; kind++) one_case(kind, (kind + round) % env.num_slices);
    wait_device_idle();
    env.drain();
  endtask
endclass

// Range maintenance reaching a line whose read is chained behind the
// tracker that evicts it
class kl_test_mnt_range_chained extends kl_test_base;
  localparam int CORE_EVICT = 0;
  localparam int CORE_HOLDER = 1;
  localparam int CORE_READER = 2;
  localparam int CORE_OTHER = 3;
  localparam int SNOOP_HOLD = 300;

  kl_mnt_seq mnt;

  // The evicting tracker stays active on a late snoop answer (mode 0) or
  // on its own fill data, held after the snoop is answered (mode 1). In
  // mode 2 the evicting read is first chained behind a tracker evicting its
  // own line and evicts the line on its re-entry. The range starts a number
  // of cycles after the read is chained.
  task one_case(int round, int op, int mode, int delay);
    longint line;
    longint other;
    longint start_cyc;
    longint snoops_before;
    bit ok;
    bit [LINE_BITS-1:0] stored;
    bit [LINE_BITS-1:0] old_memory;
    int set;

    set   = 10 + round;
    line  = env.amap.make_line(0, set, 'h700 + round);
    other = env.amap.make_line(0, set, 'h780 + round);

    // The holder takes the line into the one way of class 1
    request(CORE_HOLDER, REQ_RD_SHARED, line, 1);
    env.cores[CORE_HOLDER].drop(line);
    old_memory = env.store.read(line);

    // A class 1 miss evicts it while the holder or memory answers late
    if (mode == 0) env.cores[CORE_HOLDER].cfg.snoop_hold[line] = SNOOP_HOLD + delay;
    else if (mode == 1) env.mems[0].cfg.hold_r_line[other] = 1;
    if (mode == 2) begin
      // The other line sits in the one way of class 2, and a class 2 miss
      // evicts it while its holder answers late
      request(CORE_OTHER, REQ_RD_SHARED, other, 2);
      env.mems[0].cfg.hold_r_line[other] = 1;
      env.cores[CORE_OTHER].cfg.snoop_hold[other] = 100;
      snoops_before = env.cores[CORE_OTHER].snoops_seen;
      env.cores[CORE_HOLDER].issue(REQ_RD_SHARED, env.amap.make_line(0, set, 'h7c0 + round), 2);
      start_cyc = env.cyc;
      while (env.cores[CORE_OTHER].snoops_seen == snoops_before && !env.hung) begin
        if (env.cyc - start_cyc > 1000) begin
          fail("the other line was never back-invalidated");
          return;
        end
        env.wait_cycles(1);
      end
      env.cores[CORE_EVICT].issue(REQ_RD_SHARED, other, 1);
      start_cyc = env.cyc;
      while (env.sb.slices[0].where.exists(
          line
      ) && !env.hung) begin
        if (env.cyc - start_cyc > 1000) begin
          fail($sformatf("line %h was never evicted", line));
          return;
        end
        env.wait_cycles(1);
      end
      env.cores[CORE_OTHER].cfg.snoop_hold.delete(other);
    end else begin
      snoops_before = env.cores[CORE_HOLDER].snoops_seen;
      env.cores[CORE_EVICT].issue(REQ_RD_SHARED, other, 1);
      start_cyc = env.cyc;
      while (env.cores[CORE_HOLDER].snoops_seen == snoops_before && !env.hung) begin
        if (env.cyc - start_cyc > 1000) begin
          fail("the victim line was never back-invalidated");
          return;
        end
        env.wait_cycles(1);
      end
    end

    // The reader's request is chained behind the evicting tracker
    env.cores[CORE_READER].issue(REQ_RD_UNIQUE, line, 0);
    env.wait_cycles(delay);
    note($sformatf(
         "round %0d: op %0d over line %h %0d cycles after its read was chained behind its eviction (%s)",
         round,
         op,
         line,
         delay,
         (mode == 0) ? "snoop answer held" : ((mode == 1) ? "fill data held" : "after a chain")
         ));
    mnt.start(op, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line, ok);
    if (!ok) return;
    if (mode != 0) begin
      env.wait_cycles(SNOOP_HOLD);
      env.mems[0].cfg.hold_r_line.delete(other);
    end
    mnt.wait_done();
    wait_core_idle(CORE_READER);
    wait_core_idle(CORE_EVICT);
    env.cores[CORE_HOLDER].cfg.snoop_hold.delete(line);

    // The reader stored into the line, and the operation acted on it after
    stored = env.cores[CORE_READER].get_data(line);
    case (op)
      kl_mnt_seq::OP_CLEAN: begin
        expect_state(CORE_READER, line, LINE_S);
        if (env.store.read(line) != stored)
          fail($sformatf("clean left line %h out of memory", line));
      end
      kl_mnt_seq::OP_INV: begin
        expect_state(CORE_READER, line, LINE_I);
        if (env.store.read(line) != old_memory)
          fail($sformatf("invalidate wrote line %h to memory", line));
      end
      default: begin
        expect_state(CORE_READER, line, LINE_I);
        if (env.store.read(line) == old_memory)
          fail($sformatf("clean and invalidate left line %h out of memory", line));
      end
    endcase
    env.drain();
  endtask

  virtual task run(kl_env env);
    int ops[3] = '{kl_mnt_seq::OP_INV, kl_mnt_seq::OP_CLEAN, kl_mnt_seq::OP_CLEAN_INV};
    super.run(env);
    mnt = new(env, name);
    fork
      mnt.monitor();
    join_none
    mnt.setup();
    set_way_mask(1, 'b01);
    set_way_mask(2, 'b10);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 30;
      env.mems[s].cfg.wr_latency = 30;
    end
    env.cores[CORE_READER].cfg.store_on_grant = 1;
    foreach (env.mems[s]) env.mems[s].cfg.rd_reorder = 1;
    for (int round = 0; round < 24; round++)
      one_case(round, ops[round%3], (round < 18) ? round / 3 % 2 : 2, 20 + 100 * (round / 6 % 3));
  endtask
endclass

// A read of a line that an active tracker evicts, after another request of
// the line waited for its write to memory and retired
class kl_test_victim_chain extends kl_test_base;
  localparam int CORE_READER = 0;
  localparam int CORE_EVICT = 1;
  localparam int CORE_SLOW = 2;
  localparam int CORE_DROP = 3;
  localparam int SNOOP_HOLD = 600;

  kl_mnt_seq mnt;
  int granted_early;

  // Wait until a core has seen one more snoop
  task wait_snoop(int core, longint seen_before);
    longint start_cyc;
    start_cyc = env.cyc;
    while (env.cores[core].snoops_seen == seen_before && !env.hung) begin
      if (env.cyc - start_cyc > 2000) begin
        fail($sformatf("core %0d was never snooped", core));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Without the EVICT the line has no other tracker, which the evicting
  // tracker's own chain is known to cover
  task one_case(int round, bit with_evict);
    longint line;
    longint other;
    longint seen_before;
    int set;
    int way;
    bit ok;

    set   = 20 + round;
    line  = env.amap.make_line(0, set, 'h900 + round);
    other = env.amap.make_line(0, set, 'h980 + round);

    // The line is dirty in the array, then shared by two cores
    request(CORE_READER, REQ_RD_UNIQUE, line);
    env.cores[CORE_READER].store(line);
    request(CORE_READER, REQ_WRITEBACK, line);
    request(CORE_SLOW, REQ_RD_SHARED, line);
    request(CORE_DROP, REQ_RD_SHARED, line);
    way = env.sb.slices[0].where[line] % env.num_ways;

    // A clean writes it to memory and leaves it valid, the write unanswered
    env.mems[0].cfg.hold_b_line[line] = 1;
    mnt.start(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, line, line, ok);
    while (env.sb.slices[0].evb_owed.exists(
        line
    ) && env.sb.slices[0].evb_owed[line] > 0 && !env.hung)
      env.wait_cycles(1);
    env.wait_cycles(20);

    // An EVICT of the line waits for that write
    if (with_evict) env.cores[CORE_DROP].issue(REQ_EVICT, line);
    env.wait_cycles(20);

    // A miss confined to the line's way evicts it, and one holder answers late
    set_way_mask(1, 1 << way);
    env.cores[CORE_SLOW].cfg.snoop_hold[line] = SNOOP_HOLD;
    seen_before = env.cores[CORE_SLOW].snoops_seen;
    env.cores[CORE_EVICT].issue(REQ_RD_SHARED, other, 1);
    wait_snoop(CORE_SLOW, seen_before);

    // The write is answered and the EVICT retires, then the line is read
    env.mems[0].cfg.hold_b_line.delete(line);
    env.wait_cycles(100);
    note($sformatf(
         "round %0d: core %0d reads line %h while core %0d still owes its snoop answer, %s EVICT",
         round,
         CORE_READER,
         line,
         CORE_SLOW,
         with_evict ? "after an" : "without an"
         ));
    env.cores[CORE_READER].issue(REQ_RD_UNIQUE, line);
    while (!env.cores[CORE_READER].idle() && !env.hung) begin
      if (env.cores[CORE_SLOW].snoop_pending.exists(
              line
          ) && env.cores[CORE_READER].get_state(
              line
          ) == LINE_E) begin
        fail($sformatf(
             "line %h granted E to core %0d while core %0d has not answered its SNP_INV",
             line,
             CORE_READER,
             CORE_SLOW
             ));
        granted_early++;
        break;
      end
      env.wait_cycles(1);
    end
    wait_core_idle(CORE_READER);
    wait_core_idle(CORE_EVICT);
    mnt.wait_done();
    env.cores[CORE_SLOW].cfg.snoop_hold.delete(line);
    set_way_mask(1, (1 << env.num_ways) - 1);
    env.drain();
  endtask

  virtual task run(kl_env env);
    super.run(env);
    mnt = new(env, name);
    fork
      mnt.monitor();
    join_none
    mnt.setup();
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 30;
      env.mems[s].cfg.wr_latency = 30;
    end
    granted_early = 0;
    for (int round = 0; round < 6; round++) one_case(round, round < 4);
    note($sformatf(
         "%0d of 6 reads were granted before the back-invalidation was answered", granted_early));
  endtask
endclass

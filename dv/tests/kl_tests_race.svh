// Directed races on one set or one line

// Two-way class mask with three misses to one set in flight together
class kl_test_narrow_mask extends kl_test_base;
  virtual task run(kl_env env);
    longint lines[$];
    bit [31:0] value;
    bit err;
    int holders;
    super.run(env);
    must_cover('{"result NO_WAY"});
    set_way_mask(1, 'b11);

    // A zero mask is refused and the old mask stays
    env.apb.write(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * 1, 0, err);
    if (!err) fail("zero way mask accepted");
    env.apb.read_ok(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * 1, value);
    if (value != 'b11) fail($sformatf("way mask of class 1 reads %h after a refused write", value));

    same_set_lines(0, 9, 3, 'h33, lines);
    note("three cores miss in one set of a two-way class");
    for (int c = 0; c < 3; c++) env.cores[c].issue(REQ_RD_UNIQUE, lines[c], 1);
    env.wait_cycles(1);
    for (int c = 0; c < 3; c++) wait_core_idle(c, 20000);

    // One of the first two lines was replaced and its holder invalidated
    holders = 0;
    for (int c = 0; c < 3; c++) if (env.cores[c].get_state(lines[c]) != LINE_I) holders++;
    if (holders != 2) fail($sformatf("%0d cores still hold their line, expected 2", holders));
    if (!env.probes[0].kinds.exists(KIND_NO_WAY)) fail("the third miss never waited for a way");
    read_slice_reg(0, SREG_OCC_BASE + 1, value);
    note($sformatf("class 1 holds %0d lines in slice 0", value[15:0]));
    if (value[15:0] != 2) fail($sformatf("class 1 occupancy %0d, expected 2", value[15:0]));
  endtask
endclass

// A miss picks a way whose line is being written back, upgraded or read
class kl_test_same_set_race extends kl_test_base;
  virtual task run(kl_env env);
    int scenario;
    super.run(env);
    must_cover('{"snoop meets write-back buffer", "WB_STALE", "result CHAIN", "re-entry"});
    set_way_mask(2, 'b1);
    scenario = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int gap = 1; gap <= 4; gap++) begin
        race(kind, gap, scenario);
        scenario++;
      end
    end
  endtask

  // kind 0 WRITEBACK, 1 UPGRADE, 2 read of the victim line
  task race(int kind, int gap, int scenario);
    longint victim;
    longint missed;
    bit [LINE_BITS-1:0] stored;
    int slice;
    int set;
    string label;
    slice = scenario % env.num_slices;
    set = 8 + scenario;
    victim = env.amap.make_line(slice, set, 'h300 + scenario);
    missed = env.amap.make_line(slice, set, 'h380 + scenario);
    case (kind)
      0: label = "WRITEBACK";
      1: label = "UPGRADE";
      default: label = "read";
    endcase
    note($sformatf(
         "%s of the victim %0d cycles after a miss in slice %0d set %0d", label, gap, slice, set));

    // Place the victim line in the class's only way
    if (kind == 1) begin
      request(0, REQ_RD_SHARED, victim, 2);
      request(1, REQ_RD_SHARED, victim, 2);
      expect_state(0, victim, LINE_S);
    end else begin
      request(0, REQ_RD_UNIQUE, victim, 2);
      env.cores[0].store(victim);
    end
    stored = env.cores[0].get_data(victim);

    // Let the trackers of the setup retire first, so that the miss takes the
    // way at its first lookup and the racing request meets the miss
    env.wait_cycles(16);

    // The miss, then the racing request
    env.cores[3].issue(REQ_RD_SHARED, missed, 2);
    env.wait_cycles(gap);
    case (kind)
      0: env.cores[0].issue(REQ_WRITEBACK, victim, 2);
      1: env.cores[0].issue(REQ_UPGRADE, victim, 2);
      default: env.cores[2].issue(REQ_RD_SHARED, victim, 2);
    endcase
    env.wait_cycles(1);
    for (int c = 0; c < 4; c++) wait_core_idle(c, 20000);

    // A read of the victim line sees the store made before the race
    if (kind == 2 && env.cores[2].get_state(
            victim
        ) != LINE_I && env.cores[2].get_data(
            victim
        ) != stored)
      fail("read of the victim line returned stale data");

    // Give every copy back, then read the line once more
    if (kind == 1 && env.cores[0].get_state(victim) == LINE_E) env.cores[0].store(victim);
    for (int c = 0; c < 4; c++) begin
      if (env.cores[c].get_state(victim) == LINE_M) begin
        stored = env.cores[c].get_data(victim);
        request(c, REQ_WRITEBACK, victim, 2);
      end else env.cores[c].drop(victim);
    end
    request(1, REQ_RD_SHARED, victim, 2);
    if (env.cores[1].get_data(victim) != stored)
      fail($sformatf("line %h does not hold its latest value after the race", victim));
    env.cores[1].drop(victim);
    env.cores[3].drop(missed);
  endtask
endclass

// Several cores upgrade one shared line at once
class kl_test_upgrade_race extends kl_test_base;
  int trials = 8;

  virtual task run(kl_env env);
    int racers;
    super.run(env);
    racers = (env.num_cores < 4) ? env.num_cores : 4;
    must_cover('{"COMP", "DATA_E for UPGRADE", "snoop meets own UPGRADE"});
    for (int c = 0; c < racers; c++) env.cores[c].cfg.store_on_grant = 1;
    for (int trial = 0; trial < trials; trial++) begin
      longint line;
      longint comps_before;
      longint comps_after;
      int modified;
      line = env.amap.make_line(trial % env.num_slices, 20 + trial, 'h500 + trial);

      // Every racer takes a shared copy
      for (int c = 0; c < racers; c++) request(c, REQ_RD_SHARED, line);
      for (int c = 0; c < racers; c++) expect_state(c, line, LINE_S);

      // Upgrades leave with a small skew that grows over the trials
      note($sformatf("%0d cores upgrade line %h, skew %0d", racers, line, trial / 2));
      comps_before = 0;
      for (int c = 0; c < racers; c++) comps_before += env.cores[c].comps;
      for (int c = 0; c < racers; c++) begin
        env.cores[c].issue(REQ_UPGRADE, line);
        if (trial / 2 > 0) env.wait_cycles(trial / 2);
      end
      env.wait_cycles(1);
      for (int c = 0; c < racers; c++) wait_core_idle(c, 20000);

      // One winner gets COMP, the rest are served with data, one core ends in M
      comps_after = 0;
      for (int c = 0; c < racers; c++) comps_after += env.cores[c].comps;
      if (comps_after - comps_before != 1)
        fail($sformatf("%0d upgrades granted with COMP, expected 1", comps_after - comps_before));
      modified = 0;
      for (int c = 0; c < racers; c++) if (env.cores[c].get_state(line) == LINE_M) modified++;
      if (modified != 1) fail($sformatf("%0d cores hold line %h in M", modified, line));
    end
  endtask
endclass

// Back-invalidation of a line whose upgrade from the same core is in flight
class kl_test_backinv_upgrade extends kl_test_base;
  virtual task run(kl_env env);
    longint races;
    super.run(env);
    must_cover('{"DATA_E for UPGRADE"});
    set_way_mask(3, 'b1);
    for (int offset = -2; offset <= 4; offset++) begin
      longint line;
      longint missed;
      int trial;
      trial  = offset + 2;
      line   = env.amap.make_line(0, 28 + trial, 'h600 + trial);
      missed = env.amap.make_line(0, 28 + trial, 'h680 + trial);

      // Cores 0 and 1 share the line in the class's only way
      request(0, REQ_RD_SHARED, line, 3);
      request(1, REQ_RD_SHARED, line, 3);

      // Core 2 misses in the set while core 0 upgrades
      note($sformatf("upgrade %0d cycles after the miss that evicts its line", offset));
      if (offset < 0) begin
        env.cores[0].issue(REQ_UPGRADE, line, 3);
        env.wait_cycles(-offset);
        env.cores[2].issue(REQ_RD_SHARED, missed, 3);
      end else begin
        env.cores[2].issue(REQ_RD_SHARED, missed, 3);
        if (offset > 0) env.wait_cycles(offset);
        env.cores[0].issue(REQ_UPGRADE, line, 3);
      end
      env.wait_cycles(1);
      for (int c = 0; c < 3; c++) wait_core_idle(c, 20000);
      if (env.cores[0].get_state(line) == LINE_S)
        fail("core 0 still holds the line in S after its upgrade");
      for (int c = 0; c < 3; c++) begin
        env.cores[c].drop(line);
        env.cores[c].drop(missed);
      end
    end
    races = env.cores[0].upgrade_snoops;
    note($sformatf("%0d snoops met an upgrade in flight", races));
    if (races == 0) fail("no back-invalidation met the upgrade in flight");
  endtask
endclass

// Fill with a memory error, then another core asks for the line
class kl_test_fill_error extends kl_test_base;
  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"DATA_E for RD_SHARED with error"});
    for (int trial = 0; trial < 2; trial++) begin
      longint line;
      int slice;
      longint snoops_before;
      slice = trial % env.num_slices;
      line = env.amap.make_line(slice, 12 + trial, 'h700 + trial);

      // The fill fails and core 0 stays in I
      env.mems[slice].cfg.rd_err_line[line] = (trial == 0) ? AXI_SLVERR : AXI_DECERR;
      note($sformatf("core 0 reads line %h and memory answers with an error", line));
      request(0, REQ_RD_SHARED, line);
      expect_state(0, line, LINE_I);
      if (env.cores[0].data_errors != trial + 1) fail("the failed fill was not flagged");
      env.mems[slice].cfg.rd_err_line.delete(line);

      // Core 1 gets the line from memory, and core 0 is not snooped
      snoops_before = env.cores[0].snoops_seen;
      request(1, REQ_RD_UNIQUE, line);
      expect_state(1, line, LINE_E);
      if (env.cores[1].get_data(line) != kl_mem_init(line))
        fail("read after the failed fill returned wrong data");
      if (env.cores[0].snoops_seen != snoops_before)
        fail("core 0 was snooped although its fill failed");
    end
  endtask
endclass

// A class's way mask shrinks while it holds lines outside the new mask
class kl_test_mask_shrink extends kl_test_base;
  virtual task run(kl_env env);
    longint old_lines[$];
    longint new_lines[$];
    longint hits_before;
    bit [31:0] value;
    super.run(env);
    same_set_lines(0, 11, env.num_ways, 'hA0, old_lines);
    same_set_lines(0, 11, 4, 'hC0, new_lines);

    // Fill every way of the set in class 4
    note("class 4 fills every way of one set");
    foreach (old_lines[i]) begin
      request(0, REQ_RD_SHARED, old_lines[i], 4);
      env.cores[0].drop(old_lines[i]);
    end
    set_way_mask(4, 'b11);

    // Lines outside the new mask still hit
    hits_before = env.probes[0].hits;
    for (int i = 2; i < old_lines.size(); i++) begin
      request(0, REQ_RD_SHARED, old_lines[i], 4);
      env.cores[0].drop(old_lines[i]);
    end
    if (env.probes[0].hits != hits_before + old_lines.size() - 2)
      fail("a line outside the shrunk mask stopped hitting");

    // New fills only replace ways inside the mask
    note("class 4 misses after its mask shrank to two ways");
    foreach (new_lines[i]) begin
      request(0, REQ_RD_SHARED, new_lines[i], 4);
      env.cores[0].drop(new_lines[i]);
      if (env.probes[0].last_kind != KIND_MISS || env.probes[0].last_way > 1)
        fail($sformatf(
             "miss after the shrink took way %0d (result kind %0d)",
             env.probes[0].last_way,
             env.probes[0].last_kind
             ));
    end
    hits_before = env.probes[0].hits;
    for (int i = 2; i < old_lines.size(); i++) begin
      request(0, REQ_RD_SHARED, old_lines[i], 4);
      env.cores[0].drop(old_lines[i]);
    end
    if (env.probes[0].hits != hits_before + old_lines.size() - 2)
      fail("fills inside the mask replaced a line outside it");
    read_slice_reg(0, SREG_OCC_BASE + 4, value);
    if (value[15:0] != env.num_ways)
      fail($sformatf("class 4 occupancy %0d, expected %0d", value[15:0], env.num_ways));
  endtask
endclass

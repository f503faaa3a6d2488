// Miss-path tests: fill forwarding, retirement and tracker pools

// Event kinds of the miss-path log
localparam int MISS_R_FIRST = 0;
localparam int MISS_DATA_FIRST = 1;
localparam int MISS_COMP_ACK = 2;
localparam int MISS_ADMIT = 3;
localparam int MISS_RETIRE = 4;
localparam int MISS_BRESP = 5;
localparam int MISS_R_LAST = 6;

class kl_miss_event;
  longint cyc;
  int kind;
  int slice;
  int core;
  int trk;
  int op;
  longint line;
endclass

// Port and probe events of the miss path with their cycles
class kl_miss_log;
  kl_env env;
  kl_miss_event events[$];
  bit r_open[int];

  function new(kl_env env);
    this.env = env;
  endfunction

  // Sample one time unit after the environment, when its cycle count is current
  task run();
    forever begin
      @(posedge env.sys.clk);
      #(SAMPLE_DELAY + 1);
      if (env.in_reset) r_open.delete();
      else sample (env.cyc);
    end
  endtask

  function kl_miss_event add(longint cyc, int kind, int slice, int core, int trk);
    kl_miss_event e;
    e = new();
    e.cyc = cyc;
    e.kind = kind;
    e.slice = slice;
    e.core = core;
    e.trk = trk;
    e.op = -1;
    e.line = -1;
    events.push_back(e);
    return e;
  endfunction

  function void sample (longint cyc);
    kl_miss_event e;
    for (int s = 0; s < env.num_slices; s++) begin
      virtual kl_mem_if   mem;
      virtual kl_probe_if probe;
      mem   = env.mems[s].vif;
      probe = env.probes[s].vif;

      // First R beat of each burst
      if (mem.rvalid === 1'b1 && mem.rready === 1'b1) begin
        if (!r_open.exists(s * 64 + mem.rid)) void'(add(cyc, MISS_R_FIRST, s, -1, mem.rid));
        if (mem.rlast === 1'b1) begin
          r_open.delete(s * 64 + mem.rid);
          void'(add(cyc, MISS_R_LAST, s, -1, mem.rid));
        end else r_open[s*64+mem.rid] = 1;
      end
      if (mem.bvalid === 1'b1 && mem.bready === 1'b1) void'(add(cyc, MISS_BRESP, s, -1, mem.bid));
      if (probe.adm_valid === 1'b1 && probe.adm_reent !== 1'b1) begin
        e = add(cyc, MISS_ADMIT, s, probe.adm_core, probe.adm_trk);
        e.op = probe.adm_op;
        e.line = probe.adm_line;
      end
      if (probe.retire_valid === 1'b1) void'(add(cyc, MISS_RETIRE, s, -1, probe.retire_trk));
    end
    for (int c = 0; c < env.num_cores; c++) begin
      virtual kl_core_if port;
      port = env.cores[c].vif;
      if (port.ddat_valid === 1'b1) begin
        kl_ddat_msg_t d;
        d = kl_unpack_ddat(port.ddat_flit);
        if (d.beat == 0) void'(add(cyc, MISS_DATA_FIRST, d.slice, c, d.trk));
      end
      if (port.ursp_valid === 1'b1 && port.ursp_flit[URSP_OP_LSB+:URSP_OP_W] == URSP_COMP_ACK)
        void'(add(
            cyc,
            MISS_COMP_ACK,
            port.ursp_flit[URSP_SLICE_LSB+:MSG_SLICE_W],
            c,
            port.ursp_flit[URSP_TRK_LSB+:MSG_TRK_W]
        ));
    end
  endfunction

  // First new lookup of a core's request for a line at or after a cycle
  function kl_miss_event admit_of(int core, longint line, longint after);
    foreach (events[i])
    if (events[i].kind == MISS_ADMIT && events[i].cyc >= after && events[i].core == core &&
        events[i].line == line)
      return events[i];
    return null;
  endfunction

  // First event of a kind for a slice and tracker after a cycle
  function kl_miss_event next_of(int kind, int slice, int trk, longint after);
    foreach (events[i])
    if (events[i].kind == kind && events[i].cyc > after && events[i].slice == slice &&
        events[i].trk == trk)
      return events[i];
    return null;
  endfunction
endclass

// Steps shared by the miss-path tests
class kl_test_miss_base extends kl_test_base;
  kl_miss_log miss_log;
  kl_mnt_seq  seq;

  virtual task run(kl_env env);
    super.run(env);
    miss_log = new(env);
    seq = new(env, name);
    fork
      miss_log.run();
      seq.monitor();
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

  // Wait for the COMP_ACK that a core drives next; return 0 on a time-out
  task wait_comp_ack(int core, int limit, output bit seen);
    longint start_cyc;
    start_cyc = env.cyc;
    seen = 0;
    while (!env.hung && env.cyc - start_cyc <= limit) begin
      env.wait_cycles(1);
      if (env.cores[core].out_ursp_valid && env.cores[core].out_ursp.op == URSP_COMP_ACK) begin
        seen = 1;
        return;
      end
    end
  endtask

  task wait_all_idle(int limit = 20000);
    for (int c = 0; c < env.num_cores; c++) wait_core_idle(c, limit);
  endtask

  // An EVICT leaves its core idle before its lookup, so callers give it
  // time to reach the slice first
  task wait_trackers_idle(int limit = 20000);
    longint start_cyc;
    start_cyc = env.cyc;
    while (env.active_trackers() != 0 && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("%0d trackers still busy after %0d cycles", env.active_trackers(), limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  function int general_in_use(int slice);
    int n;
    n = 0;
    for (int t = 0; t < TRK_GEN_NUM; t++) if (env.sb.slices[slice].trk[t].state != KL_TS_IDLE) n++;
    return n;
  endfunction
endclass

// A fill that reaches its core while the write of its dirty victim waits for
// its response
class kl_test_miss_fwd_victim extends kl_test_miss_base;
  virtual task run(kl_env env);
    int forwarded;
    super.run(env);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 40;
      env.mems[s].cfg.wr_latency = 40;
    end
    set_way_mask(1, 'b1);
    forwarded = 0;
    for (int scenario = 0; scenario < 4; scenario++) begin
      int one;
      race(scenario, one);
      forwarded += one;
    end
    note($sformatf("%0d of 4 fills reached their core while the victim write was held", forwarded));
    if (forwarded != 4) fail("a fill waited for the write response of its victim");
  endtask

  // Even scenarios evict a line dirty in the array, odd ones a line held M
  function bit write_pending(longint line);
    foreach (env.mems[0].b_q[i]) if ((env.mems[0].b_q[i].addr >> 6) == line) return 1;
    return 0;
  endfunction

  task automatic race(int scenario, output int forwarded);
    longint victim;
    longint missed;
    longint start_cyc;
    bit [LINE_BITS-1:0] value;
    int set;
    set = 3 + scenario;
    victim = env.amap.make_line(0, set, 'h510 + scenario);
    missed = env.amap.make_line(0, set, 'h590 + scenario);
    forwarded = 0;
    if (scenario % 2 == 0) make_dirty(0, victim, 1, value);
    else make_modified(2, victim, 1, value);
    note($sformatf(
         "miss to set %0d evicts line %h %s, its write held",
         set,
         victim,
         (scenario % 2 == 0) ? "dirty in the array" : "held M by core 2"
         ));

    // Hold the victim's write response while the fill comes back
    env.mems[0].cfg.hold_b_line[victim] = 1;
    env.cores[1].issue(REQ_RD_SHARED, missed, 1);
    env.wait_cycles(1);
    start_cyc = env.cyc;
    while (!env.hung && env.cyc - start_cyc < 1500) begin
      if (env.cores[1].idle() && env.cores[1].get_state(missed) != LINE_I) break;
      env.wait_cycles(1);
    end
    if (env.cores[1].get_state(missed) == LINE_I)
      note("the fill did not arrive with the write held");
    else if (!write_pending(victim)) note("the victim was not written to memory while held");
    else begin
      forwarded = 1;
      note($sformatf("fill of %h at core 1 with the write of %h unanswered", missed, victim));
    end

    // Release the write and read the victim back
    env.mems[0].cfg.hold_b_line.delete(victim);
    wait_all_idle();
    request(3, REQ_RD_SHARED, victim, 1);
    if (env.cores[3].get_data(victim) != value)
      fail($sformatf("line %h read back after its eviction lost its last store", victim));
    env.cores[3].drop(victim);
    env.cores[1].drop(missed);
  endtask
endclass

// A request for a line in the cycles right after the line's tracker has had
// its COMP_ACK, while the tracker's directory write may still be queued
class kl_test_miss_retire_gap extends kl_test_miss_base;
  int offsets[int];
  int retire_delays[int];

  virtual task run(kl_env env);
    int scenario;
    super.run(env);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 24;
    scenario = 0;
    for (int kind = 0; kind < 6; kind++) begin
      for (int gap = 0; gap <= 8; gap++) begin
        race(kind, gap, scenario);
        scenario++;
      end
    end
    foreach (offsets[o])
      note($sformatf(
           "second request admitted %0d cycles after the retirement: %0d times", o, offsets[o]));
    foreach (retire_delays[d])
      note($sformatf(
           "first tracker retired %0d cycles after its COMP_ACK: %0d times", d, retire_delays[d]));
    if (!offsets.exists(1)) fail("no request was admitted in the cycle after the retirement");
  endtask

  // kind 0 and 1: another core reads a line held E or M by core 0
  // kind 2 and 3: another core takes a line held E or M with RD_UNIQUE
  // kind 4: core 0 writes back the line it has just stored to
  // kind 5: core 0 evicts the line it has just read
  task race(int kind, int gap, int scenario);
    longint line;
    bit seen;
    int second_core;
    int second_op;
    bit store;
    kl_miss_event first;
    kl_miss_event second;
    kl_miss_event retired;
    longint mark;
    line = env.amap.make_line(0, scenario % env.num_sets, 'h700 + scenario);
    store = (kind == 1 || kind == 3 || kind == 4);
    second_core = (kind >= 4) ? 0 : 1;
    case (kind)
      0, 1: second_op = REQ_RD_SHARED;
      2, 3: second_op = REQ_RD_UNIQUE;
      4: second_op = REQ_WRITEBACK;
      default: second_op = REQ_EVICT;
    endcase
    note($sformatf(
         "%s from core %0d %0d cycles after the COMP_ACK of a miss%s",
         kl_req_name(
             second_op
         ),
         second_core,
         gap,
         store ? " that was stored to" : ""
         ));

    // The miss, acknowledged as soon as the line is installed
    mark = env.cyc;
    env.cores[0].cfg.store_on_grant = store;
    env.cores[0].issue(REQ_RD_UNIQUE, line);
    wait_comp_ack(0, 5000, seen);
    env.cores[0].cfg.store_on_grant = 0;
    if (!seen) begin
      fail($sformatf("no COMP_ACK for line %h", line));
      return;
    end
    repeat (gap) env.wait_cycles(1);
    env.cores[second_core].issue(second_op, line);
    env.wait_cycles(1);
    wait_all_idle();
    env.wait_cycles(30);
    wait_trackers_idle();

    // Offset of the second lookup from the first tracker's retirement
    first = miss_log.admit_of(0, line, mark);
    if (first != null) second = miss_log.admit_of(second_core, line, first.cyc + 1);
    if (first != null) retired = miss_log.next_of(MISS_RETIRE, 0, first.trk, first.cyc);
    if (first == null || second == null || retired == null)
      fail($sformatf("lookups of line %h not seen at the probes", line));
    else begin
      kl_miss_event ack;
      offsets[int'(second.cyc-retired.cyc)]++;
      ack = miss_log.next_of(MISS_COMP_ACK, 0, first.trk, first.cyc);
      if (ack != null && ack.cyc <= retired.cyc) retire_delays[int'(retired.cyc-ack.cyc)]++;
    end

    // Drop every copy for the next scenario
    for (int c = 0; c < env.num_cores; c++) begin
      if (env.cores[c].get_state(line) == LINE_M) request(c, REQ_WRITEBACK, line);
      else env.cores[c].drop(line);
    end
  endtask
endclass

// A back-invalidation of a line whose own tracker is retiring
class kl_test_miss_backinv_retire extends kl_test_miss_base;
  virtual task run(kl_env env);
    int scenario;
    super.run(env);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 24;
    set_way_mask(1, 'b1);
    scenario = 0;
    for (int kind = 0; kind < 2; kind++) begin
      for (int gap = 0; gap <= 5; gap++) begin
        race(kind, gap, scenario);
        scenario++;
      end
    end
    must_cover('{"SNP_INV in E", "SNP_INV in M"});
  endtask

  // kind 0: the victim is held E by core 0, kind 1: held M
  task race(int kind, int gap, int scenario);
    longint victim;
    longint missed;
    bit seen;
    bit [LINE_BITS-1:0] value;
    int set;
    set = scenario % env.num_sets;
    victim = env.amap.make_line(0, set, 'h800 + scenario);
    missed = env.amap.make_line(0, set, 'h880 + scenario);
    note($sformatf(
         "miss in set %0d %0d cycles after the COMP_ACK of its %s victim",
         set,
         gap,
         (kind == 0) ? "clean" : "stored"
         ));
    env.cores[0].cfg.store_on_grant = (kind == 1);
    env.cores[0].issue(REQ_RD_UNIQUE, victim, 1);
    wait_comp_ack(0, 5000, seen);
    env.cores[0].cfg.store_on_grant = 0;
    if (!seen) begin
      fail($sformatf("no COMP_ACK for line %h", victim));
      return;
    end
    repeat (gap) env.wait_cycles(1);
    env.cores[1].issue(REQ_RD_SHARED, missed, 1);
    env.wait_cycles(1);
    wait_all_idle();
    if (env.cores[0].get_state(victim) != LINE_I)
      fail($sformatf("core 0 still holds victim %h after the miss", victim));
    value = env.sb.value_of(victim);

    // The victim reads back with its last value
    request(2, REQ_RD_SHARED, victim, 1);
    if (env.cores[2].get_data(victim) != value)
      fail($sformatf("victim %h read back without its last value", victim));
    env.cores[2].drop(victim);
    env.cores[1].drop(missed);
  endtask
endclass

// Every general tracker in use while write-backs and maintenance go on
class kl_test_miss_pool_full extends kl_test_miss_base;
  localparam int FILL_LATENCY = 900;

  virtual task run(kl_env env);
    longint lines[$];
    longint dirty_lines[$];
    longint flushed;
    bit [LINE_BITS-1:0] value;
    bit ok;
    longint start_cyc;
    int in_use;
    int peak;
    super.run(env);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 24;
      env.mems[s].cfg.wr_latency = 20;
    end

    // Lines that core 3 holds M and a dirty line for the clean
    for (int i = 0; i < 6; i++) begin
      dirty_lines.push_back(env.amap.make_line(0, 56 + i, 'h900 + i));
      make_modified(3, dirty_lines[i], 0, value);
    end
    flushed = env.amap.make_line(0, 62, 'h980);
    make_dirty(2, flushed, 0, value);

    // Fill the general pool with misses whose data stays out
    env.sb.set_env_limits(FILL_LATENCY + 200, 64, 16);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = FILL_LATENCY;
    for (int i = 0; i < TRK_GEN_NUM + 4; i++)
      lines.push_back(env.amap.make_line(0, i % 56, 'hA00 + i));
    foreach (lines[i]) env.cores[i%3].issue(REQ_RD_SHARED, lines[i]);
    start_cyc = env.cyc;
    peak = 0;
    while (!env.hung && env.cyc - start_cyc < 600) begin
      in_use = general_in_use(0);
      if (in_use > peak) peak = in_use;
      if (in_use == TRK_GEN_NUM) break;
      env.wait_cycles(1);
    end
    note($sformatf("%0d of %0d general trackers in use", peak, TRK_GEN_NUM));
    if (peak != TRK_GEN_NUM) fail("the misses never took every general tracker");

    // Write-backs and a clean by range while the pool stays full
    foreach (dirty_lines[i]) env.cores[3].issue(REQ_WRITEBACK, dirty_lines[i]);
    seq.start(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, flushed, flushed, ok);
    start_cyc = env.cyc;
    while (!env.hung && env.cyc - start_cyc < FILL_LATENCY - 200) begin
      if (env.cores[3].idle() && !seq.running) break;
      env.wait_cycles(1);
    end
    in_use = general_in_use(0);
    note($sformatf(
         "write-backs %s and clean %s after %0d cycles, %0d general trackers in use",
         env.cores[3].idle() ? "done" : "pending",
         seq.running ? "running" : "done",
         env.cyc - start_cyc,
         in_use
         ));
    if (!env.cores[3].idle()) fail("write-backs made no progress while the general pool was full");
    if (!ok || seq.running) fail("the clean made no progress while the general pool was full");
    if (in_use != TRK_GEN_NUM)
      fail("the general pool emptied before the check, so it proves nothing");
    foreach (dirty_lines[i])
      if (env.cores[3].get_state(dirty_lines[i]) != LINE_I)
        fail($sformatf("line %h still held after its write-back", dirty_lines[i]));
    if (ok) seq.wait_done();
    if (env.store.read(flushed) != value) fail("the clean did not write its line to memory");
    wait_all_idle(20000);
  endtask
endclass

// Four cycles from the first R beat of a fill to its first DATA beat at the
// core, with the data-out path idle
class kl_test_miss_fwd_bound extends kl_test_miss_base;
  localparam int BOUND = 4;

  virtual task run(kl_env env);
    longint lines[$];
    longint mark;
    int worst;
    int measured;
    super.run(env);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 30;
    spread_lines(8 * env.num_slices, 16, 'hB00, lines);
    worst = 0;
    measured = 0;
    foreach (lines[i]) begin
      kl_miss_event admit;
      kl_miss_event beat;
      kl_miss_event data;
      int core;
      int op;
      core = i % env.num_cores;
      op   = (i % 2 == 0) ? REQ_RD_SHARED : REQ_RD_UNIQUE;
      mark = env.cyc;
      request(core, op, lines[i]);
      admit = miss_log.admit_of(core, lines[i], mark);
      if (admit == null) begin
        fail($sformatf("lookup of line %h not seen", lines[i]));
        continue;
      end
      beat = miss_log.next_of(MISS_R_FIRST, admit.slice, admit.trk, admit.cyc);
      data = miss_log.next_of(MISS_DATA_FIRST, admit.slice, admit.trk, admit.cyc);
      if (beat == null || data == null) begin
        fail($sformatf("fill of line %h not seen at the ports", lines[i]));
        continue;
      end
      measured++;
      if (data.cyc - beat.cyc > worst) worst = data.cyc - beat.cyc;
      note($sformatf(
           "line %h slice %0d tracker %0d: R beat at %0d, first DATA beat at %0d (%0d)",
           lines[i],
           admit.slice,
           admit.trk,
           beat.cyc,
           data.cyc,
           data.cyc - beat.cyc
           ));
      if (data.cyc - beat.cyc > BOUND)
        fail($sformatf(
             "first DATA beat of line %h %0d cycles after its first R beat, bound %0d",
             lines[i],
             data.cyc - beat.cyc,
             BOUND
             ));
      env.cores[core].drop(lines[i]);
    end
    note($sformatf(
         "fill forwarding over %0d misses: worst %0d cycles, bound %0d", measured, worst, BOUND));
  endtask
endclass

// Fills whose two R beats come several cycles apart. The data-out request
// posted with the first beat then finds no line, and the first DATA beat
// must still reach the core within 4 cycles of the second R beat.
class kl_test_miss_fwd_gap extends kl_test_miss_base;
  localparam int BOUND = 4;
  localparam int GAP = 6;

  virtual task run(kl_env env);
    longint lines[$];
    longint mark;
    int worst;
    int measured;
    super.run(env);
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 30;
      env.mems[s].cfg.r_beat_gap = GAP;
    end
    spread_lines(8 * env.num_slices, 16, 'hB40, lines);
    worst = 0;
    measured = 0;
    foreach (lines[i]) begin
      kl_miss_event admit;
      kl_miss_event first;
      kl_miss_event last;
      kl_miss_event data;
      int core;
      core = i % env.num_cores;
      mark = env.cyc;
      request(core, (i % 2 == 0) ? REQ_RD_SHARED : REQ_RD_UNIQUE, lines[i], -1, 2000);
      admit = miss_log.admit_of(core, lines[i], mark);
      if (admit == null) begin
        fail($sformatf("lookup of line %h not seen", lines[i]));
        continue;
      end
      first = miss_log.next_of(MISS_R_FIRST, admit.slice, admit.trk, admit.cyc);
      last  = miss_log.next_of(MISS_R_LAST, admit.slice, admit.trk, admit.cyc);
      data  = miss_log.next_of(MISS_DATA_FIRST, admit.slice, admit.trk, admit.cyc);
      if (first == null || last == null || data == null) begin
        fail($sformatf("fill of line %h not seen at the ports", lines[i]));
        continue;
      end
      measured++;
      note($sformatf(
           "line %h slice %0d tracker %0d: R beats at %0d and %0d, first DATA beat at %0d (%0d)",
           lines[i],
           admit.slice,
           admit.trk,
           first.cyc,
           last.cyc,
           data.cyc,
           data.cyc - last.cyc
           ));
      if (last.cyc - first.cyc <= GAP)
        fail($sformatf("R beats of line %h only %0d cycles apart", lines[i], last.cyc - first.cyc));
      if (data.cyc <= last.cyc || data.cyc - last.cyc > BOUND)
        fail($sformatf(
             "first DATA beat of line %h %0d cycles after its second R beat, bound %0d",
             lines[i],
             data.cyc - last.cyc,
             BOUND
             ));
      if (data.cyc - last.cyc > worst) worst = data.cyc - last.cyc;
      env.cores[core].drop(lines[i]);
    end
    if (measured != lines.size())
      fail($sformatf("%0d of %0d fills measured", measured, lines.size()));
    note($sformatf(
         "fills with R beats %0d cycles apart over %0d misses: worst %0d cycles, bound %0d",
         GAP + 1,
         measured,
         worst,
         BOUND
         ));
  endtask
endclass

// Misses of one core while the other cores saturate data out with read
// hits. Data out then often has no free entry, the fill waits in the
// tracker buffer, and data out holds off new hits until it takes the line.
class kl_test_miss_fwd_saturated extends kl_test_perf_base;
  localparam int MISSES = 24;
  localparam int BUSY_PCT = 90;

  virtual task run(kl_env env);
    kl_miss_log miss_log;
    longint lines[$];
    longint mark;
    longint window_start;
    int bound;
    int worst;
    int measured;
    int refused;
    real lowest;
    this.env = env;
    foreach (env.cores[c]) env.cores[c].cfg.credits_ddat = 15;
    start();
    miss_log = new(env);
    fork
      miss_log.run();
    join_none
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 30;

    // Data-out term of the retirement bound, with the core model's credit delay
    bound = 2 * TRK_NUM + 2 * env.num_slices + env.cores[0].credit_seq.delay_max + 1;

    note("warming a private pool for every core but core 0");
    for (int c = 1; c < env.num_cores; c++) begin
      hit_reader(c, 16);
      warm(c);
    end
    settle(1, env.num_cores - 1);

    note("cores 1 and up stream read hits");
    for (int c = 1; c < env.num_cores; c++) env.cores[c].cfg.random_on = 1;
    env.wait_cycles(500);
    env.stats.start_window(env.cyc);
    window_start = env.cyc;

    note($sformatf("core 0 sends %0d misses, one at a time", MISSES));
    spread_lines(MISSES, 8, 'hC40, lines);
    worst = 0;
    measured = 0;
    refused = 0;
    foreach (lines[i]) begin
      kl_miss_event admit;
      kl_miss_event last;
      kl_miss_event data;
      mark = env.cyc;
      request(0, REQ_RD_SHARED, lines[i], -1, 4000);
      admit = miss_log.admit_of(0, lines[i], mark);
      if (admit == null) begin
        fail($sformatf("lookup of line %h not seen", lines[i]));
        continue;
      end
      last = miss_log.next_of(MISS_R_LAST, admit.slice, admit.trk, admit.cyc);
      data = miss_log.next_of(MISS_DATA_FIRST, admit.slice, admit.trk, admit.cyc);
      if (last == null || data == null) begin
        fail($sformatf("fill of line %h not seen at the ports", lines[i]));
        continue;
      end
      measured++;
      if (data.cyc - last.cyc > 4) refused++;
      if (data.cyc - last.cyc > worst) worst = data.cyc - last.cyc;
      note($sformatf(
           "line %h slice %0d tracker %0d: last R beat at %0d, first DATA beat at %0d (%0d)",
           lines[i],
           admit.slice,
           admit.trk,
           last.cyc,
           data.cyc,
           data.cyc - last.cyc
           ));
      if (data.cyc - last.cyc > bound)
        fail($sformatf(
             "first DATA beat of line %h %0d cycles after its last R beat, bound %0d",
             lines[i],
             data.cyc - last.cyc,
             bound
             ));
      env.cores[0].drop(lines[i]);
    end
    env.stats.stop_window(env.cyc);
    env.random_traffic(0);

    // The case only arises with data out saturated
    lowest = 100.0;
    for (int s = 0; s < env.num_slices; s++) begin
      real busy;
      busy = env.stats.busy_pct(s);
      note($sformatf(
           "slice %0d data-out busy %0.1f%% over %0d cycles", s, busy, env.cyc - window_start));
      if (busy < lowest) lowest = busy;
    end
    if (lowest < BUSY_PCT)
      fail($sformatf("data out only %0.1f%% busy, so the misses did not meet saturation", lowest));
    if (measured != MISSES) fail($sformatf("%0d of %0d fills measured", measured, MISSES));
    if (refused == 0) fail("every fill was forwarded at once, so none waited for data out");
    note($sformatf(
         "fills under saturating hits over %0d misses: %0d waited for data out, worst %0d cycles, bound %0d",
         measured,
         refused,
         worst,
         bound
         ));
  endtask
endclass

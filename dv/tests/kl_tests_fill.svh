// Fill and write-back hazards with a chained reader

// Victim kinds of a one-way class
localparam int VICTIM_NONE = 0;
localparam int VICTIM_CLEAN = 1;
localparam int VICTIM_DIRTY = 2;

// Steps shared by the fill hazard tests
class kl_test_fill_base extends kl_test_miss_base;
  bit hammer_on;
  longint hammer_lines[$];

  function string victim_name(int kind);
    case (kind)
      VICTIM_NONE:  return "an invalid way";
      VICTIM_CLEAN: return "a clean victim";
      default:      return "a dirty victim";
    endcase
  endfunction

  // Place a victim of the given kind in the single way of class 1
  task place_victim(int slice, int set, int kind, int trial);
    longint victim;
    bit [LINE_BITS-1:0] value;
    victim = env.amap.make_line(slice, set, 'hD00 + trial);
    if (kind == VICTIM_CLEAN) begin
      request(3, REQ_RD_SHARED, victim, 1);
      env.cores[3].drop(victim);
    end else if (kind == VICTIM_DIRTY) make_dirty(3, victim, 1, value);
  endtask

  function bit [LINE_BITS-1:0] memory_of(longint line);
    return env.mems[env.amap.slice_of(line)].store.read(line);
  endfunction

  // Check a reader's copy against memory, or its error flag
  function void expect_memory_or_error(int core, longint line, longint errors_before, string what);
    if (env.cores[core].get_state(line) == LINE_I) begin
      if (env.cores[core].data_errors == errors_before)
        fail($sformatf("%s: core %0d left in I without the error flag", what, core));
    end else if (env.cores[core].get_data(line) != memory_of(line))
      fail($sformatf("%s: core %0d got data of line %h that is not memory's", what, core, line));
  endfunction

  // Keep a core's request queue full of reads of lines it already holds
  task automatic hammer(int core);
    int next;
    next = 5 * core;
    while (hammer_on && !env.hung) begin
      while (env.cores[core].directed_q.size() < 8) begin
        env.cores[core].issue(REQ_RD_SHARED, hammer_lines[next%hammer_lines.size()]);
        next++;
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// A fill that gets OKAY on its first R beat and SLVERR on its last, with a
// second reader chained behind it
class kl_test_fill_beat_error extends kl_test_fill_base;
  virtual task run(kl_env env);
    int gaps[] = '{0, 1, 3, 8, 40};
    int trial;
    int chained;
    super.run(env);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 60;
    set_way_mask(1, 'b1);
    trial = 0;
    chained = 0;
    for (int kind = VICTIM_NONE; kind <= VICTIM_DIRTY; kind++)
    foreach (gaps[g]) begin
      bit one;
      race(trial, kind, gaps[g], one);
      chained += one;
      trial++;
    end
    wait_all_idle();
    note($sformatf("%0d of %0d second readers arrived before the first reader's data", chained, trial));
    if (chained < trial - 3) fail("too few second readers met the fill in flight");
  endtask

  task automatic race(int trial, int kind, int gap, output bit chained);
    kl_miss_event first;
    kl_miss_event second;
    kl_miss_event data;
    longint mark;
    longint line;
    longint errors0;
    longint errors1;
    int slice;
    int set;
    slice = trial % env.num_slices;
    set = 16 + trial;
    line = env.amap.make_line(slice, set, 'hE00 + trial);
    place_victim(slice, set, kind, trial);
    note($sformatf(
         "line %h in set %0d over %s, second reader %0d cycles later",
         line,
         set,
         victim_name(kind),
         gap
         ));

    // Fail the last beat of the fill, chain core 1 behind core 0
    env.mems[slice].cfg.rd_err_last_line[line] = AXI_SLVERR;
    errors0 = env.cores[0].data_errors;
    errors1 = env.cores[1].data_errors;
    mark = env.cyc;
    env.cores[0].issue(REQ_RD_SHARED, line, 1);
    if (gap > 0) env.wait_cycles(gap);
    env.cores[1].issue(REQ_RD_SHARED, line, 1);
    env.wait_cycles(1);
    wait_core_idle(0);
    wait_core_idle(1);

    // Count the second reader as chained when it arrived before the first one's data
    chained = 0;
    first = miss_log.admit_of(0, line, mark);
    second = miss_log.admit_of(1, line, mark);
    if (first != null && second != null) begin
      if (first.cyc > second.cyc) begin
        kl_miss_event swap;
        swap = first;
        first = second;
        second = swap;
      end
      data = miss_log.next_of(MISS_DATA_FIRST, first.slice, first.trk, first.cyc);
      chained = data != null && second.cyc < data.cyc;
    end
    if (env.cores[0].data_errors == errors0 && env.cores[1].data_errors == errors1)
      fail($sformatf("no reader of line %h saw the failed fill", line));
    expect_memory_or_error(0, line, errors0, "first reader");
    expect_memory_or_error(1, line, errors1, "chained reader");

    // Read the line again once memory answers
    env.mems[slice].cfg.rd_err_last_line.delete(line);
    request(2, REQ_RD_SHARED, line, 1);
    if (env.cores[2].get_state(line) == LINE_I) fail($sformatf("third read of line %h failed", line));
    else if (env.cores[2].get_data(line) != memory_of(line))
      fail($sformatf("third read of line %h did not return memory's data", line));
    for (int c = 0; c < 3; c++) env.cores[c].drop(line);
  endtask
endclass

// A fill or a write-back of a line, with a chained reader, while hits to the
// other sets of its data bank take the bank every cycle
class kl_test_fill_bank_busy extends kl_test_fill_base;
  virtual task run(kl_env env);
    int trial;
    super.run(env);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 40;
    set_way_mask(1, 'b1);
    trial = 0;
    for (int kind = 0; kind < 3; kind++)
    for (int gap = 0; gap < 12; gap += 5) begin
      race(trial, kind, gap);
      trial++;
    end
  endtask

  // Report the share of cycles with a lookup of another set of the bank
  function void bank_share(int slice, int set, longint from, longint to);
    int busy;
    busy = 0;
    foreach (miss_log.events[i]) begin
      kl_miss_event e;
      e = miss_log.events[i];
      if (e.kind == MISS_ADMIT && e.slice == slice && e.cyc >= from && e.cyc < to &&
          env.amap.set_of(e.line) % 4 == set % 4 && env.amap.set_of(e.line) != set)
        busy++;
    end
    note($sformatf("bank of set %0d looked up in %0d of %0d cycles", set, busy, to - from));

    // Data out carries one line every two cycles, so a third is near its limit
    if (busy * 3 < to - from) fail("the hits left the bank idle in most cycles");
  endfunction

  // Kinds: fill into an invalid way, fill over a clean victim, write-back
  task automatic race(int trial, int kind, int gap);
    longint line;
    longint errors1;
    bit [LINE_BITS-1:0] value;
    bit [LINE_BITS-1:0] want;
    longint mark;
    int slice;
    int set;
    slice = trial % env.num_slices;
    set = 5 * trial;
    line = env.amap.make_line(slice, set, 'hF00 + trial);

    // Load hit lines in every other set of the bank, and in all other sets
    hammer_lines.delete();
    for (int s = 0; s < env.num_sets; s++)
    if (s != set) hammer_lines.push_back(env.amap.make_line(slice, s, 'hC00));
    for (int c = 0; c < env.num_cores; c++) begin
      env.cores[c].cfg.drop_after_read = 1;
    end
    foreach (hammer_lines[i]) env.cores[i%env.num_cores].issue(REQ_RD_SHARED, hammer_lines[i]);
    wait_all_idle();
    hammer_lines.delete();
    for (int s = set % 4; s < env.num_sets; s += 4)
    if (s != set) hammer_lines.push_back(env.amap.make_line(slice, s, 'hC00));

    // Prepare the line and its victim
    if (kind == 1) place_victim(slice, set, VICTIM_CLEAN, trial);
    if (kind == 2) begin
      env.cores[0].cfg.drop_after_read = 0;
      make_modified(0, line, 1, value);
      env.cores[0].cfg.drop_after_read = 1;
    end
    note($sformatf(
         "%s of line %h in set %0d with the bank's other sets hit, reader %0d cycles later",
         (kind == 2) ? "write-back" : (kind == 1) ? "fill over a clean victim" : "fill",
         line,
         set,
         gap
         ));

    // Start the hits, then the access and its chained reader
    hammer_on = 1;
    fork
      hammer(2);
      hammer(3);
    join_none
    env.wait_cycles(20);
    mark = env.cyc;
    env.cores[0].issue((kind == 2) ? REQ_WRITEBACK : REQ_RD_SHARED, line, 1);
    fork
      hammer(0);
    join_none
    if (gap > 0) env.wait_cycles(gap);
    errors1 = env.cores[1].data_errors;
    env.cores[1].cfg.drop_after_read = 0;
    env.cores[1].issue(REQ_RD_SHARED, line, 1);
    env.wait_cycles(1);
    wait_core_idle(1);
    hammer_on = 0;
    bank_share(slice, set, mark, env.cyc);
    wait_all_idle();

    // The chained reader gets the new data
    want = (kind == 2) ? value : memory_of(line);
    if (env.cores[1].get_state(line) == LINE_I)
      fail($sformatf("chained read of line %h failed", line));
    else if (env.cores[1].get_data(line) != want)
      fail($sformatf("chained read of line %h returned the bank's old data", line));
    env.cores[1].drop(line);
    env.cores[1].cfg.drop_after_read = 1;
  endtask
endclass

// Misses into invalid ways mixed with misses over dirty victims, while hits
// keep data out busy toward the same cores
class kl_test_fill_fwd_refused extends kl_test_fill_base;
  localparam int DIRTY_SETS = 8;
  localparam int ROUNDS = 8;
  localparam int FORWARD_BOUND = 4;
  localparam int MIN_LATENCY = 12;
  localparam int LATENCY_SPAN = 20;
  localparam int LATENCY_STEP = 7;

  virtual task run(kl_env env);
    longint dirty[$];
    longint misses[$];
    longint hits[$];
    int issued[];
    longint done_before[];
    longint mark;
    int late;
    int round_late;
    int sets_per_slice;
    int latency_offset[];
    super.run(env);
    latency_offset = new[env.num_slices];
    foreach (env.mems[s]) begin
      latency_offset[s] = $urandom_range(LATENCY_SPAN - 1);
      env.mems[s].cfg.rd_latency = MIN_LATENCY + latency_offset[s];
      env.mems[s].cfg.wr_latency = 24;
    end
    sets_per_slice = env.num_sets;
    issued = new[env.num_cores];
    late = 0;
    done_before = new[env.num_cores];

    // Fill the first sets with dirty lines, keep a few sets of hit lines
    note("filling sets with dirty lines");
    for (int s = 0; s < env.num_slices; s++)
    for (int set = 0; set < DIRTY_SETS; set++) same_set_lines(s, set, env.num_ways, 'h100, dirty);
    foreach (dirty[i]) env.cores[i%env.num_cores].issue(REQ_RD_UNIQUE, dirty[i]);
    wait_all_idle();
    foreach (dirty[i]) env.cores[i%env.num_cores].store(dirty[i]);
    foreach (dirty[i]) env.cores[i%env.num_cores].issue(REQ_WRITEBACK, dirty[i]);
    wait_all_idle();
    for (int s = 0; s < env.num_slices; s++)
    for (int set = DIRTY_SETS; set < DIRTY_SETS + 4; set++)
    hits.push_back(env.amap.make_line(s, set, 'h200));
    foreach (env.cores[c]) env.cores[c].cfg.drop_after_read = 1;
    foreach (hits[i]) env.cores[i%env.num_cores].issue(REQ_RD_SHARED, hits[i]);
    wait_all_idle();
    foreach (env.cores[c]) done_before[c] = env.cores[c].reads_done;

    // Alternate misses over dirty victims and into invalid ways, among hits
    for (int round = 0; round < ROUNDS; round++) begin
      // Step the read latency every round over the whole span. Below about 16
      // cycles every fill beat arrives ahead of the hits and none is late, so
      // a single draw could miss the hazard.
      foreach (env.mems[s])
      env.mems[s].cfg.rd_latency =
          MIN_LATENCY + (latency_offset[s] + LATENCY_STEP * round) % LATENCY_SPAN;
      misses.delete();
      for (int s = 0; s < env.num_slices; s++)
      for (int set = 0; set < DIRTY_SETS; set++) begin
        misses.push_back(env.amap.make_line(s, set, 'h300 + round));
        misses.push_back(env.amap.make_line(s, 16 + set + DIRTY_SETS * (round % 4), 'h400 + round));
      end
      note($sformatf(
           "round %0d: %0d misses among hits, slice 0 read latency %0d",
           round,
           misses.size(),
           env.mems[0].cfg.rd_latency
           ));
      mark = env.cyc;
      foreach (misses[i]) begin
        int core;
        core = i % env.num_cores;
        env.cores[core].issue(REQ_RD_SHARED, misses[i]);
        env.cores[core].issue(REQ_RD_SHARED, hits[(i+1)%hits.size()]);
        env.cores[core].issue(REQ_RD_SHARED, hits[(i+5)%hits.size()]);
        env.cores[core].issue(REQ_RD_SHARED, hits[(i+9)%hits.size()]);
        issued[core] += 4;
      end
      wait_all_idle(4000);
      if (env.hung) return;

      // Count fills into invalid ways that missed the forward
      round_late = 0;
      for (int i = 1; i < misses.size(); i += 2) begin
        kl_miss_event admit;
        kl_miss_event beat;
        kl_miss_event data;
        admit = miss_log.admit_of(i % env.num_cores, misses[i], mark);
        if (admit == null) continue;
        beat = miss_log.next_of(MISS_R_FIRST, admit.slice, admit.trk, admit.cyc);
        data = miss_log.next_of(MISS_DATA_FIRST, admit.slice, admit.trk, admit.cyc);
        if (beat != null && data != null && data.cyc - beat.cyc > FORWARD_BOUND) round_late++;
      end
      note($sformatf("round %0d: %0d fills into invalid ways late", round, round_late));
      late += round_late;
    end
    note($sformatf("%0d fills into invalid ways reached their core late", late));
    if (late == 0) fail("no fill into an invalid way missed its forward");

    // Every read answered
    foreach (issued[c]) begin
      longint answered;
      answered = env.cores[c].reads_done - done_before[c];
      note($sformatf("core %0d: %0d reads issued, %0d answered", c, issued[c], answered));
      if (answered != issued[c])
        fail($sformatf("core %0d got %0d of its %0d reads", c, answered, issued[c]));
    end
  endtask
endclass

// Nested-loop trace through the block

class kl_test_loop_trace extends kl_test_base;
  string recipe_name = "dv/tests/cases/nested_loop.recipe";

  int min_epochs = 8;
  int mem_latency = 12;
  int report_every = 10000;
  int max_reports = 10;

  kl_loop_trace trace;
  kl_repl_model plifo;
  kl_repl_model lru;
  int divergences;

  // Find the recipe by +RECIPE or upward from the run folder
  function bit load_recipe();
    string path;
    string prefix;
    int fd;
    if ($value$plusargs("RECIPE=%s", path)) return trace.load(path);
    prefix = "";
    for (int level = 0; level < 6; level++) begin
      path = {prefix, recipe_name};
      fd   = $fopen(path, "r");
      if (fd != 0) begin
        $fclose(fd);
        note($sformatf("recipe %s", path));
        return trace.load(path);
      end
      prefix = {prefix, "../"};
    end
    return 0;
  endfunction

  // Called after every access, once the block is idle
  virtual task after_access(int index);
  endtask

  // Checks beyond the block-against-model ones
  virtual function void check_target(real ratio);
  endfunction

  // Wait until the block and every model are idle
  task wait_quiet(int limit = 20000);
    longint start_cyc;
    start_cyc = env.cyc;
    while (!env.quiet() && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("block still busy after %0d cycles", limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Read the line and evict it at once. EVICT changes no replacement state, and
  // waiting for every tracker to retire keeps the order the models see.
  task access_line(longint line);
    kl_line_state_e state;
    env.cores[0].issue(REQ_RD_SHARED, line, 0);
    env.wait_cycles(1);
    wait_core_idle(0);
    state = env.cores[0].get_state(line);
    if (state != LINE_E) fail($sformatf("line %h ended in %s after its read", line, state.name()));
    env.cores[0].issue(REQ_EVICT, line, 0);
    env.wait_cycles(1);
    wait_core_idle(0);
    wait_quiet();
  endtask

  virtual task run(kl_env env);
    longint rtl_before;
    longint rtl_step;
    bit [31:0] reg_misses;
    bit [31:0] reg_hits;
    bit [31:0] reg_escape;
    bit [31:0] reg_winners;
    int block_escape[3];
    longint start_cyc;
    real ratio;
    super.run(env);
    divergences = 0;

    // Check the build and load the recipe
    if (env.num_slices != 1) begin
      fail($sformatf("needs one slice, the build has %0d", env.num_slices));
      return;
    end
    trace = new();
    if (!load_recipe()) begin
      fail($sformatf("cannot read the trace recipe %s", recipe_name));
      return;
    end
    if (trace.num_sets != env.num_sets || trace.num_ways != env.num_ways) begin
      fail($sformatf(
           "recipe is for %0d sets of %0d ways, the build has %0d of %0d",
           trace.num_sets,
           trace.num_ways,
           env.num_sets,
           env.num_ways
           ));
      return;
    end

    // Expand the trace
    trace.build();
    trace.describe();

    // Shorten memory latency, set the epoch and allow for the trace length
    env.mems[0].cfg.rd_latency = mem_latency;
    env.mems[0].cfg.wr_latency = mem_latency;
    env.max_cycles = 200 * longint'(trace.lines.size()) + 100000;
    set_epoch_log2(trace.epoch_log2);

    plifo = new(trace.num_sets, trace.num_ways, trace.epoch_log2);
    lru = new(trace.num_sets, trace.num_ways, trace.epoch_log2);
    lru.lru_only = 1;

    // Run the trace one access at a time through the block and the models
    note($sformatf("core 0 reads %0d lines in class 0", trace.lines.size()));
    start_cyc = env.cyc;
    foreach (trace.lines[index]) begin
      longint line;
      int set;
      kl_repl_result_t expected;
      line = trace.lines[index];
      set = kl_line_set(line, 1, trace.num_sets);
      expected = plifo.access(set, line, 0);
      void'(lru.access(set, line, 0));

      rtl_before = env.sb.demand_misses();
      access_line(line);
      if (env.hung) break;
      rtl_step = env.sb.demand_misses() - rtl_before;
      after_access(index);

      // Report accesses whose outcome differs from the model
      if (rtl_step != (expected.hit ? 0 : 1)) begin
        divergences++;
        if (divergences <= max_reports)
          $display(
              "[TEST] access %0d line %h set %0d: model %s, block counted %0d misses",
              index,
              line,
              set,
              expected.hit ? "hit" : "miss",
              rtl_step
          );
      end

      if ((index + 1) % report_every == 0)
        note($sformatf(
             "%0d accesses: model %0d misses, block %0d, LRU %0d, %0d epochs, %0d cycles",
             index + 1,
             plifo.misses,
             env.sb.demand_misses(),
             lru.misses,
             plifo.epochs_done,
             env.cyc - start_cyc
             ));
    end
    wait_quiet();

    // Read the slice counters and replacement state
    read_slice_reg(0, SREG_MISSES, reg_misses);
    read_slice_reg(0, SREG_HITS, reg_hits);
    read_slice_reg(0, SREG_ESCAPE, reg_escape);
    read_slice_reg(0, SREG_WINNERS, reg_winners);
    for (int point = 0; point < 3; point++)
      block_escape[point] = int'(reg_escape >> (SREG_ESCAPE_EP_W * point)) &
          ((1 << SREG_ESCAPE_EP_W) - 1);

    ratio = real'(plifo.misses) / real'(lru.misses);
    $display("[TEST] %0d accesses in %0d cycles, %0d epochs of %0d fills", trace.lines.size(),
             env.cyc - start_cyc, plifo.epochs_done, 1 << trace.epoch_log2);
    $display("[TEST] pseudo-LIFO model misses %0d, hits %0d", plifo.misses, plifo.hits);
    $display("[TEST] block SREG_MISSES %0d, SREG_HITS %0d, scoreboard misses %0d", reg_misses,
             reg_hits, env.sb.demand_misses());
    $display("[TEST] LRU model misses %0d, ratio %.4f", lru.misses, ratio);
    $display("[TEST] escape points model %0d %0d %0d, block %0d %0d %0d", plifo.escape[0],
             plifo.escape[1], plifo.escape[2], block_escape[0], block_escape[1], block_escape[2]);
    $display("[TEST] class 0 winner model P%0d, block P%0d", plifo.winner(0),
             reg_winners[SREG_WINNER_W-1:0]);
    $display("[TEST] %0d accesses differ from the model", divergences);

    // Compare the block with the model
    if (plifo.epochs_done < min_epochs)
      fail($sformatf("only %0d epochs completed, need %0d", plifo.epochs_done, min_epochs));
    if (longint'(reg_misses) != plifo.misses)
      fail($sformatf("SREG_MISSES %0d, model %0d", reg_misses, plifo.misses));
    if (env.sb.demand_misses() != plifo.misses)
      fail($sformatf(
           "scoreboard counted %0d misses, model %0d", env.sb.demand_misses(), plifo.misses));
    if (longint'(reg_hits) != plifo.hits)
      fail($sformatf("SREG_HITS %0d, model %0d", reg_hits, plifo.hits));
    if (divergences != 0)
      fail($sformatf("%0d accesses hit or missed unlike the model", divergences));
    for (int point = 0; point < 3; point++)
      if (block_escape[point] != plifo.escape[point])
        fail($sformatf(
             "escape point %0d is %0d, model %0d", point, block_escape[point], plifo.escape[point]
             ));
    if (int'(reg_winners[SREG_WINNER_W-1:0]) != plifo.winner(0))
      fail($sformatf(
           "class 0 winner is P%0d, model P%0d", reg_winners[SREG_WINNER_W-1:0], plifo.winner(0)));
    check_target(ratio);
  endtask
endclass

// Plain loop through the block

class kl_test_loop_plain extends kl_test_loop_trace;
  real max_ratio = 0.85;

  longint pass_model[$];
  longint pass_block[$];
  longint pass_lru[$];
  longint model_mark;
  longint block_mark;
  longint lru_mark;
  longint epochs_seen;

  function new();
    recipe_name = "dv/tests/cases/plain_loop_256x16.recipe";
  endfunction

  function longint pass_end(int pass);
    if (pass + 1 < trace.pass_start.size()) return trace.pass_start[pass+1];
    return trace.lines.size();
  endfunction

  // Read the block's escape points
  task read_points(output int block_escape[3]);
    bit [31:0] reg_escape;
    read_slice_reg(0, SREG_ESCAPE, reg_escape);
    for (int point = 0; point < 3; point++)
      block_escape[point] = int'(reg_escape >> (SREG_ESCAPE_EP_W * point)) &
          ((1 << SREG_ESCAPE_EP_W) - 1);
  endtask

  // Compare the block's escape points with the model's
  function void compare_points(string when, int block_escape[3]);
    for (int point = 0; point < 3; point++) begin
      if (block_escape[point] != plifo.escape[point])
        fail($sformatf(
             "%s escape point %0d is %0d, model %0d",
             when,
             point,
             block_escape[point],
             plifo.escape[point]
             ));
    end
  endfunction

  // Log the points at each epoch end and the misses of each pass
  virtual task after_access(int index);
    int block_escape[3];

    if (plifo.epochs_done != epochs_seen) begin
      epochs_seen = plifo.epochs_done;
      note($sformatf(
           "epoch %0d ends at access %0d, model points %0d %0d %0d",
           epochs_seen,
           index,
           plifo.escape[0],
           plifo.escape[1],
           plifo.escape[2]
           ));
    end
    if (index + 1 != pass_end(pass_model.size())) return;

    // Close the pass and compare the block's points with the model's
    pass_model.push_back(plifo.misses - model_mark);
    pass_block.push_back(env.sb.demand_misses() - block_mark);
    pass_lru.push_back(lru.misses - lru_mark);
    model_mark = plifo.misses;
    block_mark = env.sb.demand_misses();
    lru_mark   = lru.misses;
    read_points(block_escape);
    note($sformatf(
         "pass %0d: model %0d misses, block %0d, LRU %0d, points %0d %0d %0d, block %0d %0d %0d",
         pass_model.size() - 1,
         pass_model[$],
         pass_block[$],
         pass_lru[$],
         plifo.escape[0],
         plifo.escape[1],
         plifo.escape[2],
         block_escape[0],
         block_escape[1],
         block_escape[2]
         ));
    compare_points($sformatf("after pass %0d", pass_model.size() - 1), block_escape);
  endtask

  // Ratio of the passes against LRU and a retained share in every later pass
  virtual function void check_target(real ratio);
    string model_list;
    string block_list;
    longint model_total;
    longint lru_total;
    real loop_ratio;
    model_list  = "";
    block_list  = "";
    model_total = 0;
    lru_total   = 0;
    foreach (pass_model[pass]) begin
      model_list = {model_list, $sformatf(" %0d", pass_model[pass])};
      block_list = {block_list, $sformatf(" %0d", pass_block[pass])};
      model_total += pass_model[pass];
      lru_total += pass_lru[pass];
    end
    loop_ratio = (lru_total == 0) ? 0.0 : real'(model_total) / real'(lru_total);
    $display("[TEST] model misses per pass:%s", model_list);
    $display("[TEST] block misses per pass:%s", block_list);
    $display(
        "[TEST] pseudo-LIFO %0d against LRU %0d misses over the passes, ratio %.4f, limit %.2f",
        model_total, lru_total, loop_ratio, max_ratio);

    if (pass_model.size() != trace.outer_loops)
      fail($sformatf("%0d of %0d passes completed", pass_model.size(), trace.outer_loops));
    if (lru_total == 0) fail("LRU model counted no misses in the passes");
    else if (loop_ratio > max_ratio)
      fail($sformatf("pseudo-LIFO misses are %.4f of LRU's, limit %.2f", loop_ratio, max_ratio));
    for (int pass = 1; pass < pass_model.size(); pass++) begin
      longint reads;
      reads = pass_end(pass) - trace.pass_start[pass];
      if (pass_model[pass] >= reads)
        fail($sformatf("model kept no line in pass %0d, %0d misses", pass, pass_model[pass]));
      if (pass_block[pass] >= reads)
        fail($sformatf("block kept no line in pass %0d, %0d misses", pass, pass_block[pass]));
    end
  endfunction
endclass

// Plain loop after dead lines through the block

class kl_test_loop_after_stream extends kl_test_loop_plain;
  int parts_done;

  function new();
    recipe_name = "dv/tests/cases/after_stream_256x16.recipe";
  endfunction

  function longint part_end(int part);
    if (part + 1 < trace.prelude_start.size()) return trace.prelude_start[part+1];
    return trace.loop_start;
  endfunction

  // Report each part ahead of the loop and count the passes from the loop
  virtual task after_access(int index);
    int block_escape[3];
    super.after_access(index);
    if (parts_done >= trace.prelude_start.size() || index + 1 != part_end(parts_done)) return;

    read_points(block_escape);
    note($sformatf(
         "%s: model %0d misses, block %0d, LRU %0d, points %0d %0d %0d, block %0d %0d %0d",
         trace.prelude_name[parts_done],
         plifo.misses - model_mark,
         env.sb.demand_misses() - block_mark,
         lru.misses - lru_mark,
         plifo.escape[0],
         plifo.escape[1],
         plifo.escape[2],
         block_escape[0],
         block_escape[1],
         block_escape[2]
         ));
    compare_points($sformatf("after the %s", trace.prelude_name[parts_done]), block_escape);
    model_mark = plifo.misses;
    block_mark = env.sb.demand_misses();
    lru_mark   = lru.misses;
    parts_done++;
  endtask
endclass

// Replacement target on the nested-loop trace

module tb_repl_target;
  import kl_ref_pkg::*;

  localparam real TARGET_RATIO = 0.85;

  kl_loop_trace trace;
  kl_repl_model plifo;
  kl_repl_model lru;
  string recipe;
  real ratio;
  int failures;
  int min_epochs;
  int retain_from;
  int pass_index;
  int prelude_index;
  longint pass_first_miss;
  longint pass_first_lru;
  longint epochs_seen;
  longint loop_plifo_base;
  longint loop_lru_base;
  longint loop_epoch_base;
  longint loop_plifo_misses;
  longint loop_lru_misses;
  longint loop_epochs;
  longint pass_misses[$];
  int pass_lines[$];
  bit pass_seen[longint];

  initial begin
    failures = 0;
    if (!$value$plusargs("MIN_EPOCHS=%d", min_epochs)) min_epochs = 8;
    if (!$value$plusargs("RETAIN_FROM=%d", retain_from)) retain_from = 1;

    // Load and expand the recipe
    trace = new();
    if (!$value$plusargs("RECIPE=%s", recipe)) recipe = "dv/tests/cases/nested_loop.recipe";
    if (!trace.load(recipe)) $fatal(1, "[REPL] cannot read trace recipe %s", recipe);
    trace.build();
    trace.describe();

    plifo = new(trace.num_sets, trace.num_ways, trace.epoch_log2);
    lru = new(trace.num_sets, trace.num_ways, trace.epoch_log2);
    lru.lru_only = 1;

    // Run both engines from reset
    pass_index = 0;
    prelude_index = 0;
    pass_first_miss = 0;
    pass_first_lru = 0;
    epochs_seen = 0;
    loop_plifo_base = 0;
    loop_lru_base = 0;
    loop_epoch_base = 0;
    for (int index = 0; index < trace.lines.size(); index++) begin
      longint line;
      int set;
      kl_repl_result_t result;

      // Close the prior phase that ends here
      if (prelude_index < trace.prelude_start.size() && index == prelude_end(prelude_index)) begin
        end_prelude();
        prelude_index++;
      end

      // Count the measured loop from its first access
      if (index == trace.loop_start) begin
        loop_plifo_base = plifo.misses;
        loop_lru_base   = lru.misses;
        loop_epoch_base = plifo.epochs_done;
        pass_first_miss = plifo.misses;
        pass_first_lru  = lru.misses;
        pass_seen.delete();
      end

      // Close the pass that ends here
      if (pass_index + 1 < trace.pass_start.size() && index == trace.pass_start[pass_index+1]) begin
        end_pass();
        pass_index++;
      end

      line = trace.lines[index];
      set = kl_line_set(line, 1, trace.num_sets);
      pass_seen[line] = 1;
      result = plifo.access(set, line, 0);
      result = lru.access(set, line, 0);

      // Log the points after each epoch
      if (plifo.epochs_done != epochs_seen) begin
        string phase;
        if (index < trace.loop_start) phase = trace.prelude_name[prelude_index];
        else phase = $sformatf("pass %0d", pass_index);
        epochs_seen = plifo.epochs_done;
        $display("[REPL] epoch %0d ends in %s: escape points %0d %0d %0d", epochs_seen, phase,
                 plifo.escape[0], plifo.escape[1], plifo.escape[2]);
      end
      if ((index + 1) % 50000 == 0) begin
        $display("[REPL] %0d accesses: pseudo-LIFO %0d misses, LRU %0d misses, epoch %0d",
                 index + 1, plifo.misses, lru.misses, plifo.epochs_done);
      end
    end

    end_pass();

    // Report the counts
    loop_plifo_misses = plifo.misses - loop_plifo_base;
    loop_lru_misses = lru.misses - loop_lru_base;
    loop_epochs = plifo.epochs_done - loop_epoch_base;
    ratio = (loop_lru_misses > 0) ? real'(loop_plifo_misses) / real'(loop_lru_misses) : 1.0;
    $display("[REPL] escape points %0d %0d %0d, class 0 winner P%0d", plifo.escape[0],
             plifo.escape[1], plifo.escape[2], plifo.winner(0));
    $display("[REPL] fills by policy P0 %0d, P1 %0d, P2 %0d, LRU %0d", plifo.policy_fills[0],
             plifo.policy_fills[1], plifo.policy_fills[2], plifo.policy_fills[3]);
    $display("[REPL] epochs completed %0d (epoch of %0d fills)", plifo.epochs_done,
             1 << plifo.epoch_log2);
    if (trace.loop_start > 0) begin
      $display("[REPL] before the loop: pseudo-LIFO %0d misses, LRU %0d, over %0d accesses",
               loop_plifo_base, loop_lru_base, trace.loop_start);
      $display("[REPL] in the loop: %0d epochs, %0d accesses", loop_epochs,
               trace.lines.size() - trace.loop_start);
    end
    $display("[REPL] pseudo-LIFO misses %0d", loop_plifo_misses);
    $display("[REPL] LRU misses         %0d", loop_lru_misses);
    $display("[REPL] ratio              %.4f (target at most %.2f)", ratio, TARGET_RATIO);

    // Check the target
    if (loop_epochs < min_epochs) begin
      $error("[REPL] only %0d epochs completed in the loop, need %0d", loop_epochs, min_epochs);
      failures++;
    end
    if (pass_misses.size() != trace.outer_loops) begin
      $error("[REPL] %0d passes counted, the recipe has %0d", pass_misses.size(),
             trace.outer_loops);
      failures++;
    end
    for (int pass = retain_from; pass < pass_misses.size(); pass++) begin
      if (pass_misses[pass] >= pass_lines[pass]) begin
        $error("[REPL] pass %0d misses %0d of its %0d lines and retains none", pass,
               pass_misses[pass], pass_lines[pass]);
        failures++;
      end
    end
    if (plifo.hits + plifo.misses != trace.lines.size() ||
        lru.hits + lru.misses != trace.lines.size()) begin
      $error("[REPL] access count mismatch");
      failures++;
    end
    if (loop_lru_misses < trace.far_lines * trace.outer_loops) begin
      $error("[REPL] LRU kept far lines it cannot hold (%0d misses)", loop_lru_misses);
      failures++;
    end
    if (ratio > TARGET_RATIO) begin
      $error("[REPL] ratio %.4f is above the target %.2f", ratio, TARGET_RATIO);
      failures++;
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d checks)", failures);
    $finish;
  end

  function automatic int prelude_end(int phase);
    if (phase + 1 < trace.prelude_start.size()) return trace.prelude_start[phase+1];
    return trace.loop_start;
  endfunction

  // Log the misses of a prior phase
  function automatic void end_prelude();
    int accesses;
    accesses = prelude_end(prelude_index) - trace.prelude_start[prelude_index];
    $display(
        "[REPL] %s: pseudo-LIFO %0d misses, LRU %0d, of %0d accesses, escape points %0d %0d %0d",
        trace.prelude_name[prelude_index], plifo.misses - pass_first_miss,
        lru.misses - pass_first_lru, accesses, plifo.escape[0], plifo.escape[1], plifo.escape[2]);
    pass_first_miss = plifo.misses;
    pass_first_lru  = lru.misses;
  endfunction

  // Record and log the misses of the pass just read
  function automatic void end_pass();
    pass_misses.push_back(plifo.misses - pass_first_miss);
    pass_lines.push_back(pass_seen.num());
    $display(
        "[REPL] pass %0d: pseudo-LIFO %0d misses, LRU %0d, of %0d lines, escape points %0d %0d %0d",
        pass_misses.size() - 1, plifo.misses - pass_first_miss, lru.misses - pass_first_lru,
        pass_seen.num(), plifo.escape[0], plifo.escape[1], plifo.escape[2]);
    pass_first_miss = plifo.misses;
    pass_first_lru  = lru.misses;
    pass_seen.delete();
  endfunction
endmodule

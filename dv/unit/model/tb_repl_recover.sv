// Replacement recovery from stuck states

module tb_repl_recover;
  import kl_ref_pkg::*;

  localparam real TARGET_RATIO = 0.85;
  localparam longint STREAM_BASE = 'h100000;
  localparam longint LOOP_BASE = 'h400000;
  localparam int STREAM_CLASS = 2;
  localparam int SEL_MID = 1 << (KL_SEL_BITS - 1);
  localparam int SEL_TOP = (1 << KL_SEL_BITS) - 1;

  // Interleaved passes of stream and loop before the loop runs alone
  localparam int SHARED_PASSES = 4;

  kl_repl_model plifo;
  kl_repl_model lru;
  string case_name;
  int num_sets;
  int num_ways;
  int epoch_log2;
  int passes;
  int stream_capacities;
  int capacity;
  int loop_lines;
  int loop_class;
  int failures;
  longint pass_misses[$];
  longint lru_pass_misses[$];

  initial begin
    longint plifo_total;
    longint lru_total;
    real ratio;

    failures = 0;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "b";
    if (!$value$plusargs("SETS=%d", num_sets)) num_sets = 256;
    if (!$value$plusargs("WAYS=%d", num_ways)) num_ways = 16;
    if (!$value$plusargs("EPOCH_LOG2=%d", epoch_log2)) epoch_log2 = KL_EPOCH_LOG2_RESET;
    if (!$value$plusargs("PASSES=%d", passes)) passes = 16;
    if (!$value$plusargs("STREAM=%d", stream_capacities)) stream_capacities = 2;

    // Refuse an epoch that REG_EPOCH_LOG2 cannot hold
    if (epoch_log2 < 10 || epoch_log2 > 16) begin
      $fatal(1, "[RECOVER] epoch of 2^%0d fills is outside the register's 10 to 16", epoch_log2);
    end

    capacity = num_sets * num_ways;
    loop_lines = capacity * 3 / 2;
    loop_class = 0;
    plifo = new(num_sets, num_ways, epoch_log2);
    lru = new(num_sets, num_ways, epoch_log2);
    lru.lru_only = 1;
    $display("[RECOVER] case %s: %0d sets x %0d ways, epoch of 2^%0d fills, %0d passes", case_name,
             num_sets, num_ways, epoch_log2, passes);

    // Set up the state by traffic
    case (case_name)
      "a": setup_leaders(2 * num_ways, 0);
      "b": setup_stream();
      "c": setup_hit_in_place();
      "d": setup_leaders(2 * num_ways, 1);
      "e": setup_shared();
      default: begin
        $error("[RECOVER] unknown case %s", case_name);
        failures++;
      end
    endcase
    show_state("after setup");

    // Run the loop on both engines
    for (int pass = 0; pass < passes; pass++) run_pass(pass);
    show_state("after the loop");

    plifo_total = 0;
    lru_total   = 0;
    foreach (pass_misses[pass]) begin
      plifo_total += pass_misses[pass];
      lru_total += lru_pass_misses[pass];
    end
    ratio = (lru_total > 0) ? real'(plifo_total) / real'(lru_total) : 1.0;
    $display("[RECOVER] loop of %0d lines in class %0d, %0d accesses", loop_lines, loop_class,
             passes * loop_lines);
    $display("[RECOVER] pseudo-LIFO misses %0d", plifo_total);
    $display("[RECOVER] LRU misses         %0d", lru_total);
    $display("[RECOVER] ratio              %.4f (target at most %.2f)", ratio, TARGET_RATIO);

    // Check the target and the later passes
    if (lru_total != longint'(passes) * loop_lines) begin
      $error("[RECOVER] LRU missed %0d times, a loop larger than its ways needs %0d", lru_total,
             longint'(passes) * loop_lines);
      failures++;
    end
    if (ratio > TARGET_RATIO) begin
      $error("[RECOVER] ratio %.4f is above the target %.2f", ratio, TARGET_RATIO);
      failures++;
    end
    for (int pass = passes / 2; pass < passes; pass++) begin
      if (pass_misses[pass] >= loop_lines) begin
        $error("[RECOVER] pass %0d misses all %0d lines", pass, loop_lines);
        failures++;
      end
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d checks)", failures);
    $finish;
  end

  // One access on both engines
  function automatic void access_line(longint line, int cls);
    kl_repl_result_t result;
    int set;
    set = kl_line_set(line, 1, num_sets);
    result = plifo.access(set, line, cls);
    result = lru.access(set, line, cls);
  endfunction

  function automatic bit pseudo_lifo_leader(int set);
    int leader;
    leader = plifo.leader_policy(set);
    return leader >= 0 && leader != KL_POLICY_LRU;
  endfunction

  function automatic int valid_ways(int set);
    int count;
    count = 0;
    for (int way = 0; way < num_ways; way++) count += plifo.valid[set*num_ways+way];
    return count;
  endfunction

  // Stream lines into the leader sets of P0, P1 and P2 only
  function automatic void setup_leaders(int min_sweeps, bit saturate);
    int sweep;
    int set_count;
    int top_winner;
    bit saturated;

    sweep = 0;
    saturated = 0;
    while (sweep < min_sweeps || (saturate && !saturated && sweep < 4 * SEL_TOP)) begin
      for (int set = 0; set < num_sets; set++) begin
        if (pseudo_lifo_leader(set)) access_line(STREAM_BASE + longint'(sweep) * num_sets + set, 0);
      end
      sweep++;
      saturated = plifo.sel_pair[0][1] == SEL_TOP && plifo.sel_final[0] == SEL_TOP;
    end
    $display("[RECOVER] streamed %0d lines into each pseudo-LIFO leader set", sweep);

    // Check that only those sets hold lines
    set_count = 0;
    for (int set = 0; set < num_sets; set++) begin
      if (valid_ways(set) != (pseudo_lifo_leader(set) ? num_ways : 0)) set_count++;
    end
    if (set_count != 0) begin
      $error("[RECOVER] %0d sets do not hold the expected dead lines", set_count);
      failures++;
    end

    // Check the saturated selectors
    top_winner = plifo.winner(0);
    if (saturate && (plifo.sel_pair[0][1] != SEL_TOP || plifo.sel_final[0] != SEL_TOP ||
                     top_winner != KL_POLICY_LRU)) begin
      $error("[RECOVER] selectors B %0d and R %0d did not saturate toward LRU",
             plifo.sel_pair[0][1], plifo.sel_final[0]);
      failures++;
    end
  endfunction

  // Stream that fills every set, in address order
  function automatic void setup_stream();
    longint stream_lines;
    stream_lines = longint'(stream_capacities) * capacity;
    for (longint index = 0; index < stream_lines; index++) access_line(STREAM_BASE + index, 0);
    $display("[RECOVER] streamed %0d lines", stream_lines);

    // Check full sets, reset escape points and tied selectors
    for (int set = 0; set < num_sets; set++) begin
      if (valid_ways(set) != num_ways) begin
        $error("[RECOVER] set %0d holds %0d lines after the stream", set, valid_ways(set));
        failures++;
        break;
      end
    end
    if (plifo.escape[0] != 1 || plifo.escape[1] != num_ways / 4 ||
        plifo.escape[2] != num_ways / 2) begin
      $error("[RECOVER] escape points %0d %0d %0d are not the reset values", plifo.escape[0],
             plifo.escape[1], plifo.escape[2]);
      failures++;
    end
    if (plifo.sel_pair[0][0] != SEL_MID || plifo.sel_pair[0][1] != SEL_MID ||
        plifo.sel_final[0] != SEL_MID) begin
      $error("[RECOVER] selectors %0d %0d %0d are not tied", plifo.sel_pair[0][0],
             plifo.sel_pair[0][1], plifo.sel_final[0]);
      failures++;
    end
  endfunction

  // Stream, then hit every resident line once where it sits
  function automatic void setup_hit_in_place();
    longint resident[$];
    int moved;

    setup_stream();
    for (int index = 0; index < num_sets * num_ways; index++) begin
      if (plifo.valid[index]) resident.push_back(plifo.way_line[index]);
    end
    resident.sort();
    foreach (resident[index]) access_line(resident[index], 0);
    $display("[RECOVER] read %0d resident lines once, in epoch number %0d", resident.size(),
             plifo.epoch_id);

    // Check that every way last hit at its fill position
    moved = 0;
    for (int index = 0; index < num_sets * num_ways; index++) begin
      if (plifo.last_hit[index] != plifo.fill_pos[index] || plifo.hit_epoch[index] != plifo.epoch_id)
        moved++;
    end
    if (moved != 0) begin
      $error("[RECOVER] %0d ways did not last hit at their fill position", moved);
      failures++;
    end
  endfunction

  // Stream in one half of the ways while the loop runs in the other half
  function automatic void setup_shared();
    int low_half;
    int stale;

    low_half = (1 << (num_ways / 2)) - 1;
    loop_class = 1;
    loop_lines = capacity / 2 * 3 / 2;
    plifo.way_mask[loop_class] = low_half;
    lru.way_mask[loop_class] = low_half;
    plifo.way_mask[STREAM_CLASS] = low_half << (num_ways / 2);
    lru.way_mask[STREAM_CLASS] = low_half << (num_ways / 2);

    for (int pass = 0; pass < SHARED_PASSES; pass++) begin
      longint first_miss;
      first_miss = plifo.misses;
      for (int index = 0; index < loop_lines; index++) begin
        access_line(LOOP_BASE + index, loop_class);
        access_line(STREAM_BASE + longint'(pass) * loop_lines + index, STREAM_CLASS);
      end
      $display("[RECOVER] shared pass %0d: %0d misses of %0d accesses, escape points %0d %0d %0d",
               pass, plifo.misses - first_miss, 2 * loop_lines, plifo.escape[0], plifo.escape[1],
               plifo.escape[2]);
    end

    // Check that the stream's half holds its lines
    stale = 0;
    for (int set = 0; set < num_sets; set++) begin
      for (int way = num_ways / 2; way < num_ways; way++) begin
        if (!plifo.valid[set*num_ways+way] || plifo.way_line[set*num_ways+way] < STREAM_BASE ||
            plifo.way_line[set*num_ways+way] >= LOOP_BASE)
          stale++;
      end
    end
    if (stale != 0) begin
      $error("[RECOVER] %0d ways of the stream's half hold no stream line", stale);
      failures++;
    end
  endfunction

  // One pass of the loop, in address order
  function automatic void run_pass(int pass);
    longint first_miss;
    longint lru_first_miss;
    first_miss = plifo.misses;
    lru_first_miss = lru.misses;
    for (int index = 0; index < loop_lines; index++) access_line(LOOP_BASE + index, loop_class);
    pass_misses.push_back(plifo.misses - first_miss);
    lru_pass_misses.push_back(lru.misses - lru_first_miss);
    $display("[RECOVER] pass %0d: pseudo-LIFO %0d misses, LRU %0d, escape points %0d %0d %0d, %s",
             pass, pass_misses[pass], lru_pass_misses[pass], plifo.escape[0], plifo.escape[1],
             plifo.escape[2], winner_text(loop_class));
  endfunction

  function automatic string winner_text(int cls);
    string names[4] = '{"P0", "P1", "P2", "LRU"};
    int policy;
    policy = plifo.winner(cls);
    return $sformatf(
        "class %0d winner %s (A %0d B %0d R %0d)",
        cls,
        names[policy],
        plifo.sel_pair[cls][0],
        plifo.sel_pair[cls][1],
        plifo.sel_final[cls]
    );
  endfunction

  function automatic void show_state(string when);
    $display("[RECOVER] %s: epoch %0d (number %0d), escape points %0d %0d %0d, %s", when,
             plifo.epochs_done, plifo.epoch_id, plifo.escape[0], plifo.escape[1], plifo.escape[2],
             winner_text(loop_class));
  endfunction
endmodule

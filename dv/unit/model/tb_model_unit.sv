// Reference model unit tests

module tb_model_unit;
  import kl_ref_pkg::*;

  // Build used by the scoreboard cases: one slice of 64 sets, 8 ways, 4 cores
  localparam int SETS = 64;
  localparam int WAYS = 8;
  localparam int CORES = 4;

  // Lines of set 1
  localparam longint LINE_A = 64'h41;
  localparam longint LINE_B = 64'h81;

  // Faults planted into the scoreboard flow
  typedef enum int {
    FAULT_NONE,
    FAULT_CHAIN_AS_HIT,
    FAULT_WRONG_VICTIM,
    FAULT_DATA_E_FOR_SHARED,
    FAULT_EARLY_GRANT,
    FAULT_STALE_READ_DATA,
    FAULT_STALE_WRITE_DATA,
    FAULT_MISSING_SNOOP,
    FAULT_EXTRA_SNOOP,
    FAULT_NO_RETIRE,
    FAULT_LATE_RETIRE,
    FAULT_MISSING_WRITE,
    FAULT_OUT_OF_ORDER,
    FAULT_EARLY_RELEASE,
    FAULT_EARLY_REENTRY,
    FAULT_CHAIN_ON_RELEASED
  } fault_e;

  // Faults planted into the write-back flow
  typedef enum int {
    WB_FAULT_NONE,
    WB_FAULT_STALE_DROPS_DATA,
    WB_FAULT_GO_FOR_STALE,
    WB_FAULT_WRONG_DATA,
    WB_FAULT_STALE_NEVER_ARRIVES
  } wb_fault_e;

  int failures;
  int checks;
  string test_name;

  function void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("[MODEL] %s: %s", test_name, what);
    end
  endfunction

  function bit [511:0] pattern(int seed);
    bit [511:0] data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = 32'h1234_0000 + seed * 64 + word;
    return data;
  endfunction

  function bit is_permutation(kl_repl_model model, int set, bit use_recency);
    int seen;
    seen = 0;
    for (int way = 0; way < model.num_ways; way++) begin
      int value;
      value = use_recency ? model.recency[set*model.num_ways+way] :
          model.fill_pos[set*model.num_ways+way];
      if (value < 0 || value >= model.num_ways || seen[value]) return 0;
      seen[value] = 1'b1;
    end
    return 1;
  endfunction

  // Hashing against the worked examples of the specification
  task automatic test_hash();
    longint line;
    test_name = "hash";
    line = 64'h123_4567_8940 >> 6;
    check(kl_line_slice(line, 8) == 5 && kl_line_set(line, 8, 2048) == 964,
          "8 slices, 0x12345678940");
    check(kl_line_slice(line, 4) == 0 && kl_line_set(line, 4, 256) == 137,
          "4 slices, 0x12345678940");
    check(kl_line_slice(line, 1) == 0 && kl_line_set(line, 1, 64) == 37, "1 slice, 0x12345678940");
    line = 64'hABC_DEF0_1240 >> 6;
    check(kl_line_slice(line, 8) == 6 && kl_line_set(line, 8, 2048) == 9,
          "8 slices, 0xABCDEF01240");
    check(kl_line_slice(line, 4) == 3 && kl_line_set(line, 4, 256) == 18,
          "4 slices, 0xABCDEF01240");
    line = 64'h40 >> 6;
    check(kl_line_slice(line, 8) == 1 && kl_line_set(line, 8, 2048) == 0, "8 slices, 0x40");
    check(kl_line_slice(line, 1) == 0 && kl_line_set(line, 1, 64) == 1, "1 slice, 0x40");
  endtask

  // Fill stack after allocations, worked by hand for eight ways
  task automatic test_fill_stack();
    kl_repl_model model;
    int expect_after_5[8] = '{1, 2, 3, 4, 5, 0, 6, 7};
    int expect_after_7[8] = '{2, 3, 4, 5, 6, 1, 7, 0};
    int expect_after_2[8] = '{3, 4, 0, 5, 6, 2, 7, 1};
    int state;
    test_name = "fill_stack";
    model = new(SETS, WAYS, 10);

    model.record_fill(3, 5, 0);
    for (int way = 0; way < WAYS; way++)
      check(model.fill_pos[3*WAYS+way] == expect_after_5[way], $sformatf("way %0d after way 5", way
            ));
    model.record_fill(3, 7, 0);
    for (int way = 0; way < WAYS; way++)
      check(model.fill_pos[3*WAYS+way] == expect_after_7[way], $sformatf("way %0d after way 7", way
            ));
    model.record_fill(3, 2, 0);
    for (int way = 0; way < WAYS; way++)
      check(model.fill_pos[3*WAYS+way] == expect_after_2[way], $sformatf("way %0d after way 2", way
            ));
    check(model.last_hit[3*WAYS+2] == 0 && model.recency[3*WAYS+2] == 0, "filled way state");
    check(model.fill_pos[4*WAYS+6] == 6, "other sets untouched");

    // Hits leave fill positions alone
    model.record_hit(3, 6);
    for (int way = 0; way < WAYS; way++)
      check(model.fill_pos[3*WAYS+way] == expect_after_2[way], $sformatf("way %0d after a hit", way
            ));

    // Any allocation order keeps both orders permutations
    state = 7;
    for (int step = 0; step < 2000; step++) begin
      state = (state * 1103515245 + 12345) & 32'h7fff_ffff;
      if (state % 3 == 0) model.record_hit(3, (state >> 8) % WAYS);
      else model.record_fill(3, (state >> 8) % WAYS, 0);
      if (!is_permutation(model, 3, 0) || !is_permutation(model, 3, 1)) begin
        check(0, $sformatf("order not a permutation after step %0d", step));
        break;
      end
    end
  endtask

  // Histogram and last hit on hits, worked by hand
  task automatic test_hit_histogram();
    kl_repl_model model;
    test_name = "hit_histogram";
    model = new(SETS, WAYS, 10);

    // Way 4 sits at fill position 5 with a last hit at 2 in this epoch
    model.fill_pos[2*WAYS+4] = 5;
    model.fill_pos[2*WAYS+5] = 4;
    model.last_hit[2*WAYS+4] = 2;
    model.hit_epoch[2*WAYS+4] = 0;
    model.record_hit(2, 4);
    for (int k = 0; k < WAYS; k++)
      check(model.hist[k] == ((k >= 2 && k <= 4) ? 1 : 0), $sformatf(
            "H[%0d] after hit at 5 from 2", k));
    check(model.last_hit[2*WAYS+4] == 5 && model.hit_epoch[2*WAYS+4] == model.epoch_id,
          "last hit recorded");

    // A second hit at the same position adds nothing
    model.record_hit(2, 4);
    check(model.hist[2] == 1 && model.hist[4] == 1 && model.hist[5] == 0, "repeat hit at 5");

    // A last hit from an earlier epoch counts as position 0
    model.hit_epoch[2*WAYS+4] = (model.epoch_id + 3) % 4;
    model.record_hit(2, 4);
    check(model.hist[0] == 1 && model.hist[1] == 1 && model.hist[2] == 2 && model.hist[4] == 2,
          "stale last hit counts from 0");

    // Saturation at the counter limit
    model.hist[0] = KL_HIST_MAX;
    model.hit_epoch[2*WAYS+4] = (model.epoch_id + 1) % 4;
    model.record_hit(2, 4);
    check(model.hist[0] == KL_HIST_MAX, "H saturates");

    // Recency: the hit way becomes most recent
    check(model.recency[2*WAYS+4] == 0 && is_permutation(model, 2, 1), "recency after hits");
  endtask

  // Escape values and points
  task automatic test_escape_points();
    kl_repl_model model;
    int expect_e[8] = '{4, 4, 8, 11, 11, 11, 11, 11};
    int expect_wide_e[16] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 3, 4, 13};
    test_name = "escape_points";
    model = new(SETS, WAYS, 10);
    check(model.escape[0] == 1 && model.escape[1] == 2 && model.escape[2] == 4, "reset points");

    // Example of the specification: H = 40, 40, 3, 0, ...
    model.hist[0] = 40;
    model.hist[1] = 40;
    model.hist[2] = 3;
    model.end_epoch();
    for (int k = 0; k < WAYS; k++)
      check(model.escape_value[k] == expect_e[k], $sformatf(
            "E[%0d] is %0d", k, model.escape_value[k]));
    check(model.escape[0] == 1 && model.escape[1] == 2 && model.escape[2] == 3,
          "edge at 2, rises at 2 and 3");
    check(model.epoch_id == 1 && model.hist[0] == 0 && model.epoch_fills == 0, "epoch restarts");

    // Edge at 1 from H = 900, 300, 100, 20, 20, 1, 0, 0 with N = 10
    // E = 0, 1, 3, 5, 5, 10, 11, 11: P0 stays 1, rises above it at 2, 3, 5, 6
    model.hist[0] = 900;
    model.hist[1] = 300;
    model.hist[2] = 100;
    model.hist[3] = 20;
    model.hist[4] = 20;
    model.hist[5] = 1;
    model.end_epoch();
    check(model.escape[0] == 1 && model.escape[1] == 2 && model.escape[2] == 3, "edge at 1");

    // Every hit landed at 6: edge at 6, one rise above P0, P2 back to reset
    for (int k = 0; k < 6; k++) model.hist[k] = 6;
    model.end_epoch();
    check(model.escape[0] == 5 && model.escape[1] == 6 && model.escape[2] == 4,
          "edge at 6, P2 from reset");

    // A flat histogram has no edge and no rise, so every point resets
    for (int k = 0; k < WAYS; k++) model.hist[k] = 5;
    model.end_epoch();
    check(model.escape[0] == 1 && model.escape[1] == 2 && model.escape[2] == 4, "flat resets");

    // One hit landing is enough for the edge: H = 10, 10, 10, 9, 0, ...
    // E = 6, 6, 6, 6, 11, 11, 11, 11
    model.hist[0] = 10;
    model.hist[1] = 10;
    model.hist[2] = 10;
    model.hist[3] = 9;
    model.end_epoch();
    check(model.escape[0] == 2 && model.escape[1] == 4 && model.escape[2] == 4,
          "edge at 3 without rounding");

    // An empty histogram resets every point
    model.end_epoch();
    check(model.escape[0] == 1 && model.escape[1] == 2 && model.escape[2] == 4, "empty resets");

    // Count larger than the epoch clamps E at 0, and the epoch number wraps
    model.hist[0] = 5000;
    model.hist[1] = 0;
    model.end_epoch();
    check(model.escape_value[0] == 0 && model.escape_value[1] == 11, "clamp at 0");
    check(model.escape[0] == 1 && model.escape[1] == 2 && model.escape[2] == 4,
          "edge at 1, no rise above it");
    check(model.epoch_id == 3 && model.epochs_done == 7, "epoch number wraps at 4");

    // Far reuse only, 16 ways, N = 12: ways at fill positions 2 to 15 of
    // 256 sets each hit once, so H = 3584, 3584, then 256 per way left
    model = new(SETS, 16, 12);
    check(model.escape[0] == 1 && model.escape[1] == 4 && model.escape[2] == 8,
          "reset points of 16 ways");
    model.hist[0] = 14 * 256;
    model.hist[1] = 14 * 256;
    for (int k = 2; k < 16; k++) model.hist[k] = (15 - k) * 256;
    model.end_epoch();
    for (int k = 0; k < 16; k++)
      check(model.escape_value[k] == expect_wide_e[k], $sformatf(
            "far reuse E[%0d] is %0d", k, model.escape_value[k]));
    check(model.escape[0] == 1 && model.escape[1] == 7 && model.escape[2] == 11,
          "far reuse points 1, 7, 11");

    // The epoch ends on the 2^N-th allocation
    model = new(SETS, WAYS, 10);
    for (int k = 0; k < 6; k++) model.hist[k] = 6;
    for (int fill = 0; fill < 1023; fill++) model.record_fill(5, fill % WAYS, 0);
    check(model.epochs_done == 0 && model.epoch_fills == 1023, "1023 fills stay in the epoch");
    check(model.escape[0] == 1 && model.escape[1] == 2 && model.escape[2] == 4,
          "points held within the epoch");
    model.record_fill(5, 0, 0);
    check(model.epochs_done == 1 && model.epoch_fills == 0, "fill 1024 ends the epoch");
    check(model.escape[0] == 5 && model.escape[1] == 6 && model.escape[2] == 4,
          "points of the ended epoch");
  endtask

  // Selector counters, worked by hand from the reset value 512
  task automatic test_dueling();
    kl_repl_model model;
    test_name = "dueling";
    model = new(SETS, WAYS, 16);
    check(model.leader_policy(0) == 0 && model.leader_policy(21) == 1 && model.leader_policy(42
          ) == 2 && model.leader_policy(63) == 3, "leader sets");
    check(model.leader_policy(64 + 21) == 1 && model.leader_policy(128) == 0,
          "leader slots repeat every 64 sets");
    check(model.leader_policy(1) == -1 && model.leader_policy(22) == -1, "followers");
    check(model.winner(0) == KL_POLICY_LRU, "reset winner is LRU");

    // P0 leader: A 513, R stays (wa is P1, wb is LRU)
    model.record_fill(0, 0, 3);
    check(model.sel_pair[3][0] == 513 && model.sel_final[3] == 512, "P0 leader allocation");

    // P1 leader: A 512, and P1 is wa so R 513
    model.record_fill(21, 0, 3);
    check(model.sel_pair[3][0] == 512 && model.sel_final[3] == 513, "P1 leader allocation");

    // LRU leader: B 511, and LRU is wb so R 512
    model.record_fill(63, 0, 3);
    check(model.sel_pair[3][1] == 511 && model.sel_final[3] == 512, "LRU leader allocation");
    check(model.winner(3) == 2, "winner P2 (A 512, B 511, R 512)");

    // P2 leader: B 512, and P2 is wb so R 511, winner becomes wa = P1
    model.record_fill(42, 0, 3);
    check(model.sel_pair[3][1] == 512 && model.sel_final[3] == 511 && model.winner(3) == 1,
          "P2 leader allocation");

    // Other classes and follower sets are untouched
    model.record_fill(5, 0, 3);
    check(model.sel_pair[3][0] == 512 && model.sel_pair[3][1] == 512 && model.sel_final[3] == 511,
          "follower allocation");
    check(model.sel_pair[2][0] == 512 && model.sel_final[2] == 512 && model.winner(2) == 3,
          "other class");

    // Saturation at 1023 and 0
    for (int i = 0; i < 600; i++) model.record_fill(0, 0, 4);
    check(model.sel_pair[4][0] == 1023, "A saturates at 1023");
    for (int i = 0; i < 1100; i++) model.record_fill(21, 0, 4);
    check(model.sel_pair[4][0] == 0, "A saturates at 0");

    // Followers take the winner of their own class, leaders their own policy
    check(model.policy_of(5, 4) == model.winner(4) && model.policy_of(42, 4) == 2,
          "policy in force");
  endtask

  // Victim order of LRU and of an escape-point policy
  task automatic test_victims();
    kl_repl_model model;
    kl_repl_result_t result;
    int order[8] = '{3, 6, 0, 1, 2, 4, 5, 7};
    test_name = "victims";
    model = new(SETS, WAYS, 10);

    // Invalid ways go first, lowest way number first
    for (int i = 0; i < WAYS; i++) begin
      result = model.access(63, 64'h1000 + i * 64 + 63, 0);
      check(!result.hit && result.way == i && !result.victim_valid, $sformatf("cold fill %0d", i));
    end

    // LRU leader: touch in a known order, victims follow recency
    foreach (order[i]) void'(model.access(63, 64'h1000 + order[i] * 64 + 63, 0));
    foreach (order[i]) begin
      result = model.access(63, 64'h2000 + i * 64 + 63, 0);
      check(
          result.way == order[i] && result.victim_valid &&
            result.victim_line == 64'h1000 + order[i] * 64 + 63,
          $sformatf("LRU victim %0d is way %0d", i, result.way));
    end

    // A mask restricts the candidates
    model.way_mask[1] = 8'b0011_0000;
    result = model.access(63, 64'h3000 + 63, 1);
    check(result.way == 4 || result.way == 5, "victim inside the mask");
    check(model.pick_victim(63, 1, 0, 8'hff) == -1, "no candidate");

    // P0 leader with ep0 = 1: the newest block past position 0 without a hit there
    model = new(SETS, WAYS, 10);
    for (int i = 0; i < WAYS; i++) void'(model.access(0, 64'h4000 + i * 64, 0));
    // Fill positions are now way 7 at 0, way 6 at 1, ..., way 0 at 7
    check(model.pick_victim(0, 0, 8'hff, 8'hff) == 6, "P0 takes position 1");
    void'(model.access(0, 64'h4000 + 6 * 64, 0));
    check(model.pick_victim(0, 0, 8'hff, 8'hff) == 5, "hit at its position protects way 6");
    check(model.pick_victim(0, 0, 8'b1000_0000, 8'hff) == 7, "only position 0 left falls to LRU");
    model.escape[0] = 5;
    check(model.pick_victim(0, 0, 8'hff, 8'hff) == 2, "ep0 = 5 takes position 5");
    check(model.pick_victim(0, 0, 8'hff, 8'b1110_1111) == 4, "invalid candidate first");
  endtask

  // Release draw in a P0 leader set, worked by hand from 0xACE1
  task automatic test_release_draw();
    kl_repl_model model;
    kl_repl_result_t result;
    int escape_victims[3] = '{6, 7, 6};
    bit [15:0] after_step[12] = '{
        16'hE270,
        16'h7138,
        16'h389C,
        16'h1C4E,
        16'h0E27,
        16'hB313,
        16'hED89,
        16'hC2C4,
        16'h6162,
        16'h30B1,
        16'hAC58,
        16'h562C
    };
    int period;
    int draws;
    test_name = "release_draw";
    model = new(SETS, WAYS, 10);
    check(model.release_reg == 16'hACE1 && !model.release_draw(), "reset value 0xACE1, draw clear");

    // Cold fills take invalid ways in order, even with the draw set after one
    for (int i = 0; i < WAYS; i++) begin
      result = model.access(0, 64'h4000 + i * 64, 0);
      check(result.way == i && !result.victim_valid, $sformatf("cold fill %0d", i));
      check(model.release_reg == after_step[i], $sformatf(
            "register %h after allocation %0d, expected %h", model.release_reg, i, after_step[i]));
    end

    // Three P0 picks at position 1 with the draw clear
    foreach (escape_victims[i]) begin
      check(!model.release_draw(), $sformatf("draw clear before allocation %0d", 9 + i));
      result = model.access(0, 64'h5000 + i * 64, 0);
      check(result.way == escape_victims[i], $sformatf(
            "allocation %0d takes way %0d, expected %0d", 9 + i, result.way, escape_victims[i]));
      check(model.release_reg == after_step[8+i], $sformatf("register after %0d", 9 + i));
    end

    // With 0xAC58 the draw is set: way 0, the oldest, instead of way 7 at position 1
    check(model.release_draw(), "draw set at 0xAC58");
    check(model.fill_pos[0*WAYS+7] == 1 && model.recency[0*WAYS+0] == 7, "way 7 at 1, 0 oldest");
    check(model.pick_victim(0, 0, 8'hff, 8'b1111_1011) == 2, "invalid way first under the draw");
    check(model.pick_victim(0, 0, 8'b1000_0000, 8'hff) == 7, "single candidate under the draw");
    check(model.pick_victim(0, 0, 8'hff, 8'hff) == 0, "draw takes the oldest candidate");
    result = model.access(0, 64'h5000 + 3 * 64, 0);
    check(result.way == 0 && result.victim_valid && result.victim_line == 64'h4000,
          "draw evicts way 0 and its line");
    check(model.release_reg == 16'h562C && !model.release_draw(), "register 0x562C, draw clear");

    // The next pick is back at position 1, now way 6
    check(model.fill_pos[0*WAYS+6] == 1 && model.pick_victim(0, 0, 8'hff, 8'hff) == 6,
          "escape point after the draw");

    // Hits leave the register alone
    result = model.access(0, 64'h5000 + 3 * 64, 0);
    check(result.hit && result.way == 0 && model.release_reg == 16'h562C, "hit does not step");

    // The register runs through every nonzero value once
    model  = new(SETS, WAYS, 10);
    period = 0;
    draws  = 0;
    do begin
      model.step_release();
      period++;
      if (model.release_draw()) draws++;
    end while (model.release_reg != 16'hACE1 && model.release_reg != 0 && period < 70000);
    check(period == 65535 && model.release_reg == 16'hACE1, $sformatf(
          "period %0d, register %h", period, model.release_reg));
    check(draws == 8191, $sformatf("%0d draws in a period, expected 8191", draws));
  endtask

  // Regulator grant of a tracker's ask, as the grant probe shows it
  function automatic void grant(kl_scoreboard sb, longint cyc, int trk, int cls, int rd, int wr);
    int want_cls;
    int want_lines;
    void'(sb.mbw_grant(0, cyc, trk, cls, rd, wr, want_cls, want_lines));
  endfunction

  // Victim-line release of an allocating tracker, as the slice probe shows it
  function automatic void release_victim(kl_scoreboard sb, longint cyc, int trk);
    sb.probe_vic_gone(0, cyc, sb.slices[0].vic_gone_seen | (64'd1 << trk));
  endfunction

  // Retirement, with the release probe dropping in the next cycle
  function automatic void retire(kl_scoreboard sb, longint cyc, int trk);
    sb.probe_retire(0, cyc, trk);
    sb.probe_vic_gone(0, cyc + 1, sb.slices[0].vic_gone_seen & ~(64'd1 << trk));
  endfunction

  // One scoreboard flow through a miss, a snoop, a chain and a dirty victim,
  // with an EVICT chained behind the victim line until its release
  function automatic int run_flow(fault_e fault);
    kl_scoreboard sb;
    bit [511:0] stored;
    bit [511:0] line_c;
    longint cyc;

    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(fault != FAULT_NONE);
    stored = pattern(1);

    // Core 0 reads A unique: miss into invalid way 0
    sb.core_req(0, 10, REQ_RD_UNIQUE, 1, 0, LINE_A);
    sb.probe_admit(0, 12, 0, OP_RD_UNIQUE, LINE_A, 0, 0, 1, 0);
    sb.probe_result(0, 15, 0, RES_MISS, (fault == FAULT_WRONG_VICTIM) ? 3 : 0, 0, 0);
    release_victim(sb, 17, 0);
    grant(sb, 18, 0, 0, 1, 0);
    sb.mem_read(0, 18, 0, LINE_A << 6);
    sb.mem_read_done(0, 150, 0, 0);
    sb.core_data_down(0, 160, DDAT_DATA_E, 0, 1, 0, 0, kl_mem_init(LINE_A));
    sb.core_comp_ack(0, 165, 0, 0);
    retire(sb, 166, 0);
    sb.core_store(0, 170, LINE_A, stored);

    // Core 1 reads A shared: snoop core 0, which keeps S and returns data
    sb.core_req(1, 198, REQ_RD_SHARED, 2, 0, LINE_A);
    sb.probe_admit(0, 200, 1, OP_RD_SHARED, LINE_A, 0, 1, 2, 0);
    sb.probe_result(0, 203, 1, RES_HIT, 0, 0, 0);
    if (fault == FAULT_EARLY_GRANT) sb.core_data_down(1, 205, DDAT_DATA_S, 0, 2, 0, 1, stored);
    if (fault != FAULT_MISSING_SNOOP) begin
      sb.core_snoop(0, 206, SNP_SHARED, 0, 1, LINE_A);
      sb.core_snoop_resp(0, 210, 0, 1, 1, 1);
      sb.core_data_up(0, 212, 0, 1, stored);
    end

    // Core 2 asks for A unique while tracker 1 is active: chained
    sb.core_req(2, 214, REQ_RD_UNIQUE, 3, 0, LINE_A);
    sb.probe_admit(0, 216, 2, OP_RD_UNIQUE, LINE_A, 0, 2, 3, 0);
    sb.probe_result(0, 219, 2, (fault == FAULT_CHAIN_AS_HIT) ? RES_HIT : RES_CHAIN, 0, 0, 0);

    if (fault != FAULT_EARLY_GRANT)
      sb.core_data_down(1, 220, (fault == FAULT_DATA_E_FOR_SHARED) ? DDAT_DATA_E : DDAT_DATA_S, 0,
                        2, 0, 1, (fault == FAULT_STALE_READ_DATA) ? kl_mem_init(LINE_A) : stored);
    sb.core_comp_ack(1, 225, 0, 1);
    sb.probe_retire(0, 226, 1);

    // The chained request re-enters, invalidates both sharers and gets the dirty data
    sb.probe_admit(0, 230, 2, OP_RD_UNIQUE, LINE_A, 0, 2, 3, 1);
    sb.probe_result(0, 233, 2, RES_HIT, 0, 0, 0);
    sb.core_snoop(0, 236, SNP_INV, 0, 2, LINE_A);
    sb.core_snoop(1, 237, SNP_INV, 0, 2, LINE_A);
    if (fault == FAULT_EXTRA_SNOOP) sb.core_snoop(3, 238, SNP_INV, 0, 2, LINE_A);
    sb.core_snoop_resp(0, 240, 0, 2, 0, 0);
    sb.core_snoop_resp(1, 241, 0, 2, 0, 0);
    sb.core_data_down(2, 250, DDAT_DATA_E, 0, 3, 0, 2, stored);
    sb.core_comp_ack(2, 255, 0, 2);
    sb.probe_retire(0, 256, 2);

    // Core 3 fills ways 1 to 7 of set 1, which makes way 0 the LRU way
    cyc = 300;
    for (int i = 1; i < WAYS; i++) begin
      longint line;
      line = LINE_A + i * 64 + 64;
      if (fault == FAULT_OUT_OF_ORDER && i == 2) begin
        sb.core_req(3, cyc, REQ_RD_SHARED, 20, 0, line + 64 * 20);
        cyc += 2;
      end
      sb.core_req(3, cyc, REQ_RD_SHARED, i, 0, line);
      sb.probe_admit(0, cyc + 2, 3, OP_RD_SHARED, line, 0, 3, i, 0);
      sb.probe_result(0, cyc + 5, 3, RES_MISS, i, 0, 0);
      grant(sb, cyc + 6, 3, 0, 1, 0);
      sb.mem_read(0, cyc + 6, 3, line << 6);
      release_victim(sb, cyc + 7, 3);
      sb.mem_read_done(0, cyc + 20, 3, 0);
      sb.core_data_down(3, cyc + 22, DDAT_DATA_E, 0, i, 0, 3, kl_mem_init(line));
      sb.core_comp_ack(3, cyc + 25, 0, 3);
      retire(sb, cyc + 26, 3);
      cyc += 40;
    end

    // A miss to B evicts dirty A: back-invalidate core 2, write A to memory.
    // Core 2's EVICT of A crosses the snoop and is chained behind the victim.
    line_c = kl_mem_init(LINE_B);
    sb.core_req(1, cyc, REQ_RD_SHARED, 9, 0, LINE_B);
    sb.probe_admit(0, cyc + 2, 4, OP_RD_SHARED, LINE_B, 0, 1, 9, 0);
    sb.probe_result(0, cyc + 5, 4, RES_MISS, 0, 1, LINE_A);
    sb.core_req(2, cyc + 6, REQ_EVICT, 10, 0, LINE_A);
    sb.core_snoop(2, cyc + 7, SNP_INV, 0, 4, LINE_A);
    grant(sb, cyc + 8, 4, 0, 1, 1);
    sb.mem_read(0, cyc + 8, 4, LINE_B << 6);
    sb.probe_admit(0, cyc + 8, 6, OP_EVICT, LINE_A, 0, 2, 10, 0);
    if (fault == FAULT_EARLY_RELEASE) release_victim(sb, cyc + 10, 4);
    sb.probe_result(0, cyc + 11, 6, RES_CHAIN, 0, 0, 0);
    if (fault == FAULT_EARLY_REENTRY) begin
      sb.probe_admit(0, cyc + 12, 6, OP_EVICT, LINE_A, 0, 2, 10, 1);
      return sb.error_count();
    end
    sb.core_snoop_resp(2, cyc + 12, 0, 4, 0, 0);
    if (fault != FAULT_EARLY_RELEASE) release_victim(sb, cyc + 14, 4);
    if (fault != FAULT_MISSING_WRITE)
      sb.mem_write(0, cyc + 15, 0, LINE_A << 6, (fault == FAULT_STALE_WRITE_DATA) ? kl_mem_init(
                   LINE_A) : stored, '1);

    // The EVICT re-enters once A is released and waits for A's write
    sb.probe_admit(0, cyc + 18, 6, OP_EVICT, LINE_A, 0, 2, 10, 1);
    sb.probe_result(0, cyc + 21, 6, RES_EVB_WAIT, 0, 0, 0);
    if (fault != FAULT_MISSING_WRITE) sb.mem_write_resp(0, cyc + 140, 0, 0);
    sb.probe_admit(0, cyc + 142, 6, OP_EVICT, LINE_A, 0, 2, 10, 1);
    sb.probe_result(0, cyc + 145, 6, RES_NOALLOC_MISS, 0, 0, 0);
    sb.probe_retire(0, cyc + 146, 6);

    // With the EVICT gone, tracker 4 is no longer compared on A
    sb.core_req(3, cyc + 147, REQ_EVICT, 21, 0, LINE_A);
    sb.probe_admit(0, cyc + 148, 7, OP_EVICT, LINE_A, 0, 3, 21, 0);
    sb.mem_read_done(0, cyc + 150, 4, 0);
    sb.probe_result(0, cyc + 151, 7, (fault == FAULT_CHAIN_ON_RELEASED) ? RES_CHAIN :
                    RES_NOALLOC_MISS, 0, 0, 0);
    if (fault == FAULT_CHAIN_ON_RELEASED) return sb.error_count();
    sb.probe_retire(0, cyc + 152, 7);
    sb.core_data_down(1, cyc + 155, DDAT_DATA_E, 0, 9, 0, 4, line_c);
    sb.core_comp_ack(1, cyc + 160, 0, 4);
    if (fault == FAULT_LATE_RETIRE) retire(sb, cyc + 100000, 4);
    else if (fault != FAULT_NO_RETIRE) retire(sb, cyc + 161, 4);

    // Core 3 still owes the request it sent out of order
    if (fault == FAULT_OUT_OF_ORDER) begin
      sb.probe_admit(0, cyc + 200, 5, OP_RD_SHARED, LINE_A + 64 * 23, 0, 3, 20, 0);
    end

    sb.final_check();
    if (fault == FAULT_NONE) begin
      check(sb.demand_hits() == 2 && sb.demand_misses() == 9, $sformatf(
            "counts %0d hits %0d misses", sb.demand_hits(), sb.demand_misses()));
      check(sb.memory_of(LINE_A) == stored, "memory holds the evicted dirty data");
    end
    return sb.error_count();
  endfunction

  // Write-back taken, then a write-back overtaken by a snoop
  function automatic int run_writeback_flow(wb_fault_e fault);
    kl_scoreboard sb;
    bit [511:0] first;
    bit [511:0] second;

    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(fault != WB_FAULT_NONE);
    first  = pattern(2);
    second = pattern(3);

    // Core 0 gets A in E and stores to it
    sb.core_req(0, 10, REQ_RD_UNIQUE, 1, 0, LINE_A);
    sb.probe_admit(0, 12, 0, OP_RD_UNIQUE, LINE_A, 0, 0, 1, 0);
    sb.probe_result(0, 15, 0, RES_MISS, 0, 0, 0);
    release_victim(sb, 17, 0);
    grant(sb, 18, 0, 0, 1, 0);
    sb.mem_read(0, 18, 0, LINE_A << 6);
    sb.mem_read_done(0, 40, 0, 0);
    sb.core_data_down(0, 45, DDAT_DATA_E, 0, 1, 0, 0, kl_mem_init(LINE_A));
    sb.core_comp_ack(0, 48, 0, 0);
    retire(sb, 49, 0);
    sb.core_store(0, 50, LINE_A, first);

    // Its write-back is taken: WB_GO and the data
    sb.core_req(0, 60, REQ_WRITEBACK, 2, 0, LINE_A);
    sb.probe_admit(0, 62, 1, OP_WRITEBACK, LINE_A, 0, 0, 2, 0);
    sb.probe_result(0, 65, 1, RES_HIT, 0, 0, 0);
    if (fault == WB_FAULT_STALE_DROPS_DATA) begin
      sb.core_rsp_down(0, 68, DRSP_WB_STALE, 2, 0, 1);
      sb.probe_retire(0, 69, 1);
      return sb.error_count();
    end
    sb.core_rsp_down(0, 68, DRSP_WB_GO, 2, 0, 1);
    sb.core_data_up(0, 72, 0, 1, (fault == WB_FAULT_WRONG_DATA) ? kl_mem_init(LINE_A) : first);
    sb.probe_retire(0, 74, 1);

    // Core 0 reads A again, alone, and gets the dirty data in E
    sb.core_req(0, 80, REQ_RD_SHARED, 3, 0, LINE_A);
    sb.probe_admit(0, 82, 2, OP_RD_SHARED, LINE_A, 0, 0, 3, 0);
    sb.probe_result(0, 85, 2, RES_HIT, 0, 0, 0);
    sb.core_data_down(0, 90, DDAT_DATA_E, 0, 3, 0, 2, first);
    sb.core_comp_ack(0, 93, 0, 2);
    sb.probe_retire(0, 94, 2);
    sb.core_store(0, 95, LINE_A, second);

    // Core 1 reads A unique while core 0 writes it back: the snoop takes the data
    sb.core_req(1, 100, REQ_RD_UNIQUE, 4, 0, LINE_A);
    sb.probe_admit(0, 102, 3, OP_RD_UNIQUE, LINE_A, 0, 1, 4, 0);
    sb.probe_result(0, 105, 3, RES_HIT, 0, 0, 0);
    sb.core_req(0, 106, REQ_WRITEBACK, 5, 0, LINE_A);
    sb.core_snoop(0, 108, SNP_INV, 0, 3, LINE_A);
    sb.probe_admit(0, 109, 4, OP_WRITEBACK, LINE_A, 0, 0, 5, 0);
    sb.core_snoop_resp(0, 110, 0, 3, 0, 1);
    sb.core_data_up(0, 111, 0, 3, second);
    sb.probe_result(0, 112, 4, RES_CHAIN, 0, 0, 0);
    sb.core_data_down(1, 115, DDAT_DATA_E, 0, 4, 0, 3, second);
    sb.core_comp_ack(1, 118, 0, 3);
    sb.probe_retire(0, 119, 3);

    // The write-back re-enters, gets WB_STALE after its tracker retired
    sb.probe_admit(0, 121, 4, OP_WRITEBACK, LINE_A, 0, 0, 5, 1);
    sb.probe_result(0, 124, 4, RES_HIT, 0, 0, 0);
    sb.probe_retire(0, 126, 4);
    if (fault == WB_FAULT_GO_FOR_STALE) sb.core_rsp_down(0, 129, DRSP_WB_GO, 5, 0, 4);
    else if (fault != WB_FAULT_STALE_NEVER_ARRIVES)
      sb.core_rsp_down(0, 129, DRSP_WB_STALE, 5, 0, 4);

    sb.final_check();
    if (fault == WB_FAULT_NONE)
      check(sb.array_of(LINE_A) == second, "array holds the snooped dirty data");
    return sb.error_count();
  endfunction

  // Quota of one general tracker: a second one in use is reported
  function automatic int run_quota_case(bit second_while_busy);
    kl_scoreboard sb;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(1);
    sb.set_quota(5, 1);
    sb.core_req(0, 20, REQ_RD_SHARED, 1, 5, LINE_A);
    sb.core_req(1, 20, REQ_RD_SHARED, 1, 5, LINE_B);
    sb.probe_admit(0, 22, 0, OP_RD_SHARED, LINE_A, 5, 0, 1, 0);
    sb.probe_result(0, 25, 0, RES_MISS, 0, 0, 0);
    if (!second_while_busy) begin
      grant(sb, 26, 0, 5, 1, 0);
      sb.mem_read(0, 26, 0, LINE_A << 6);
      release_victim(sb, 27, 0);
      sb.mem_read_done(0, 40, 0, 0);
      sb.core_data_down(0, 42, DDAT_DATA_E, 0, 1, 0, 0, kl_mem_init(LINE_A));
      sb.core_comp_ack(0, 44, 0, 0);
      retire(sb, 45, 0);
    end
    sb.probe_admit(0, 50, 1, OP_RD_SHARED, LINE_B, 5, 1, 1, 0);
    return sb.error_count();
  endfunction

  `include "tb_model_stash.svh"

  // Clean flow passes, and every planted fault is caught
  task automatic test_scoreboard();
    int count;
    test_name = "scoreboard";
    count = run_flow(FAULT_NONE);
    check(count == 0, $sformatf("clean flow has %0d errors", count));
    for (
        int fault = int'(FAULT_CHAIN_AS_HIT); fault <= int'(FAULT_CHAIN_ON_RELEASED); fault++
    ) begin
      fault_e planted;
      string  fault_name;
      planted = fault_e'(fault);
      fault_name = planted.name();
      count = run_flow(planted);
      $display("[MODEL] planted %s: %0d errors", fault_name, count);
      check(count > 0, $sformatf("fault %s not caught", fault_name));
    end

    check(run_quota_case(0) == 0, "second tracker after the first retired");
    check(run_quota_case(1) > 0, "second tracker over a quota of 1 not caught");

    count = run_writeback_flow(WB_FAULT_NONE);
    check(count == 0, $sformatf("clean write-back flow has %0d errors", count));
    for (
        int fault = int'(WB_FAULT_STALE_DROPS_DATA);
        fault <= int'(WB_FAULT_STALE_NEVER_ARRIVES);
        fault++
    ) begin
      wb_fault_e planted;
      string fault_name;
      planted = wb_fault_e'(fault);
      fault_name = planted.name();
      count = run_writeback_flow(planted);
      $display("[MODEL] planted %s: %0d errors", fault_name, count);
      check(count > 0, $sformatf("fault %s not caught", fault_name));
    end
  endtask

  initial begin
    string selected;
    failures = 0;
    checks   = 0;
    if (!$value$plusargs("TEST=%s", selected)) selected = "all";

    if (selected == "all" || selected == "hash") test_hash();
    if (selected == "all" || selected == "fill_stack") test_fill_stack();
    if (selected == "all" || selected == "hit_histogram") test_hit_histogram();
    if (selected == "all" || selected == "escape_points") test_escape_points();
    if (selected == "all" || selected == "dueling") test_dueling();
    if (selected == "all" || selected == "victims") test_victims();
    if (selected == "all" || selected == "release_draw") test_release_draw();
    if (selected == "all" || selected == "scoreboard") test_scoreboard();
    if (selected == "all" || selected == "stash") test_stash();

    $display("[MODEL] %0d checks, %0d failed", checks, failures);
    if (checks == 0) $display("TEST FAILED (no test named %s)", selected);
    else if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule

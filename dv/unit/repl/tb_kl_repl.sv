// Replacement engine unit testbench

`timescale 1ns / 1ps

module tb_kl_repl;

  parameter NUM_SLICES = 1;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 16;
  parameter NUM_CORES = 4;
  parameter EPOCH_LOG2 = 10;
  parameter LOOKUPS = 24000;
  parameter MIN_EPOCHS = 8;

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"

  localparam HIST_MAX = 65535;

  // The engine holds the epoch size to 10..16
  localparam MODEL_LOG2 = (EPOCH_LOG2 < 10) ? 10 : (EPOCH_LOG2 > 16) ? 16 : EPOCH_LOG2;
  localparam SEL_MID = 512;
  localparam SEL_MAX = 1023;
  localparam logic [15:0] MODEL_RELEASE_RESET = 16'hACE1;
  localparam logic [15:0] MODEL_RELEASE_TAPS = 16'hB400;

  logic                     clk;
  logic                     rst_n;
  logic                     pipe_rp_valid_p3;
  logic [        SET_W-1:0] pipe_rp_set_p3;
  logic [     RS_SET_W-1:0] pipe_rp_rs_p3;
  logic [     NUM_WAYS-1:0] pipe_rp_valid_ways_p3;
  logic [     NUM_WAYS-1:0] pipe_rp_cand_p3;
  logic                     pipe_rp_hit_p3;
  logic [        WAY_W-1:0] pipe_rp_hit_way_p3;
  logic [        CLS_W-1:0] pipe_rp_cls_p3;
  logic                     pipe_rp_demand_p3;
  logic                     repl_victim_valid_p4;
  logic [        WAY_W-1:0] repl_victim_way_p4;
  logic                     pipe_rp_commit_p4;
  logic                     repl_rs_wr_valid_p5;
  logic [        SET_W-1:0] repl_rs_wr_set_p5;
  logic [     RS_SET_W-1:0] repl_rs_wr_data_p5;
  logic [             11:0] repl_escape_points;
  logic [NUM_CLASSES*2-1:0] repl_winners;
  logic                     repl_err_valid;
  logic [   ERR_TYPE_W-1:0] repl_err_type;
  logic [        SET_W-1:0] repl_err_set;
  logic [        WAY_W-1:0] repl_err_way;
  logic [       LINE_W-1:0] repl_err_line;
  logic [    ERR_SYN_W-1:0] repl_err_syn;

  kl_repl #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_epoch_log2       (5'(EPOCH_LOG2)),
      .pipe_rp_valid_p3     (pipe_rp_valid_p3),
      .pipe_rp_set_p3       (pipe_rp_set_p3),
      .pipe_rp_rs_p3        (pipe_rp_rs_p3),
      .pipe_rp_valid_ways_p3(pipe_rp_valid_ways_p3),
      .pipe_rp_cand_p3      (pipe_rp_cand_p3),
      .pipe_rp_hit_p3       (pipe_rp_hit_p3),
      .pipe_rp_hit_way_p3   (pipe_rp_hit_way_p3),
      .pipe_rp_cls_p3       (pipe_rp_cls_p3),
      .pipe_rp_demand_p3    (pipe_rp_demand_p3),
      .repl_victim_valid_p4 (repl_victim_valid_p4),
      .repl_victim_way_p4   (repl_victim_way_p4),
      .pipe_rp_commit_p4    (pipe_rp_commit_p4),
      .repl_rs_wr_valid_p5  (repl_rs_wr_valid_p5),
      .repl_rs_wr_set_p5    (repl_rs_wr_set_p5),
      .repl_rs_wr_data_p5   (repl_rs_wr_data_p5),
      .repl_escape_points   (repl_escape_points),
      .repl_winners         (repl_winners),
      .repl_err_valid       (repl_err_valid),
      .repl_err_type        (repl_err_type),
      .repl_err_set         (repl_err_set),
      .repl_err_way         (repl_err_way),
      .repl_err_line        (repl_err_line),
      .repl_err_syn         (repl_err_syn)
  );

  // Reference model of the replacement rules, one lookup at a time
  class repl_ref;
    int fill[NUM_SETS][NUM_WAYS];
    int rank[NUM_SETS][NUM_WAYS];
    int lasthit[NUM_SETS][NUM_WAYS];
    int hit_epoch[NUM_SETS][NUM_WAYS];
    int hist[NUM_WAYS];
    int fill_count;
    int epoch;
    int ep[3];
    int count_a[NUM_CLASSES];
    int count_b[NUM_CLASSES];
    int count_r[NUM_CLASSES];
    logic [15:0] release_reg;
    int draws;
    int epochs_done;
    int point_changes;

    function new();
      for (int s = 0; s < NUM_SETS; s++) reset_set(s);
      foreach (hist[k]) hist[k] = 0;
      fill_count = 0;
      epoch = 0;
      ep[0] = 1;
      ep[1] = NUM_WAYS / 4;
      ep[2] = NUM_WAYS / 2;
      foreach (count_a[c]) begin
        count_a[c] = SEL_MID;
        count_b[c] = SEL_MID;
        count_r[c] = SEL_MID;
      end
      release_reg   = MODEL_RELEASE_RESET;
      draws         = 0;
      epochs_done   = 0;
      point_changes = 0;
    endfunction

    function void reset_set(int s);
      for (int w = 0; w < NUM_WAYS; w++) begin
        fill[s][w] = w;
        rank[s][w] = w;
        lasthit[s][w] = 0;
        hit_epoch[s][w] = 0;
      end
    endfunction

    function int leader(int s);
      case (s % 64)
        0: return 0;
        21: return 1;
        42: return 2;
        63: return 3;
        default: return -1;
      endcase
    endfunction

    function int winner(int c);
      int wa = (count_a[c] >= SEL_MID) ? 1 : 0;
      int wb = (count_b[c] >= SEL_MID) ? 3 : 2;
      return (count_r[c] >= SEL_MID) ? wb : wa;
    endfunction

    function int effective_lasthit(int s, int w);
      return (hit_epoch[s][w] == epoch) ? lasthit[s][w] : 0;
    endfunction

    // Victim: lowest invalid candidate, else the policy's choice
    function int victim(int s, logic [NUM_WAYS-1:0] cand, logic [NUM_WAYS-1:0] valid, int c);
      int policy;
      int escape_pick;
      int oldest;
      for (int w = 0; w < NUM_WAYS; w++) if (cand[w] && !valid[w]) return w;
      if ((cand & valid) == 0) return -1;
      policy = (leader(s) >= 0) ? leader(s) : winner(c);

      // Take the escape point's pick and the oldest candidate
      escape_pick = -1;
      if (policy < 3) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (cand[w] && fill[s][w] >= ep[policy] && effective_lasthit(
                  s, w
              ) != fill[s][w] && (escape_pick < 0 || fill[s][w] < fill[s][escape_pick]))
            escape_pick = w;
        end
      end
      oldest = -1;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (cand[w] && (oldest < 0 || rank[s][w] > rank[s][oldest])) oldest = w;
      end

      // Send P0 to P2 to the oldest candidate when the draw is set
      if (policy < 3 && release_reg[2:0] == 3'b000) begin
        if (escape_pick >= 0 && escape_pick != oldest) draws++;
        return oldest;
      end
      return (escape_pick >= 0) ? escape_pick : oldest;
    endfunction

    function void make_recent(int s, int w);
      int old = rank[s][w];
      for (int u = 0; u < NUM_WAYS; u++) if (rank[s][u] < old) rank[s][u]++;
      rank[s][w] = 0;
    endfunction

    function void hit(int s, int w);
      int pos = fill[s][w];
      for (int k = effective_lasthit(s, w); k < pos; k++) begin
        if (hist[k] < HIST_MAX) hist[k]++;
      end
      lasthit[s][w]   = pos;
      hit_epoch[s][w] = epoch;
      make_recent(s, w);
    endfunction

    function void alloc(int s, int v, int c, int log2_n);
      int f = fill[s][v];
      int lead = leader(s);
      for (int w = 0; w < NUM_WAYS; w++) if (fill[s][w] < f) fill[s][w]++;
      fill[s][v] = 0;
      lasthit[s][v] = 0;
      hit_epoch[s][v] = epoch;
      make_recent(s, v);
      if (lead >= 0) duel(c, lead);
      fill_count++;
      if (fill_count >= (1 << log2_n)) end_epoch(log2_n);
      release_reg = release_reg[0] ? (release_reg >> 1) ^ MODEL_RELEASE_TAPS : release_reg >> 1;
    endfunction

    function void duel(int c, int lead);
      int wa = (count_a[c] >= SEL_MID) ? 1 : 0;
      int wb = (count_b[c] >= SEL_MID) ? 3 : 2;
      if (lead == 0 && count_a[c] < SEL_MAX) count_a[c]++;
      if (lead == 1 && count_a[c] > 0) count_a[c]--;
      if (lead == 2 && count_b[c] < SEL_MAX) count_b[c]++;
      if (lead == 3 && count_b[c] > 0) count_b[c]--;
      if (lead == wa && count_r[c] < SEL_MAX) count_r[c]++;
      if (lead == wb && count_r[c] > 0) count_r[c]--;
    endfunction

    function void end_epoch(int log2_n);
      int escape[NUM_WAYS];
      int edge_pos = 0;
      int found = 1;
      int old_ep[3] = ep;
      for (int k = 0; k < NUM_WAYS; k++) begin
        if (hist[k] == 0) escape[k] = log2_n + 1;
        else if ($clog2(hist[k]) >= log2_n) escape[k] = 0;
        else escape[k] = log2_n - $clog2(hist[k]);
      end

      // Lower edge at the first drop, P0 just above it
      for (int k = NUM_WAYS - 1; k >= 1; k--) if (hist[k] < hist[k-1]) edge_pos = k;
      ep[0] = (edge_pos > 1) ? edge_pos - 1 : 1;

      // First two rises above P0, else the reset values
      ep[1] = NUM_WAYS / 4;
      ep[2] = NUM_WAYS / 2;
      for (int k = ep[0] + 1; k < NUM_WAYS && found < 3; k++) begin
        if (escape[k] > escape[k-1]) begin
          ep[found] = k;
          found++;
        end
      end
      if (ep != old_ep) point_changes++;
      $display("[repl] epoch %0d ends: lower edge %0d, %0d rises above P0, points %0d %0d %0d",
               epochs_done, edge_pos, found - 1, ep[0], ep[1], ep[2]);
      foreach (hist[k]) hist[k] = 0;
      fill_count = 0;
      epoch = (epoch + 1) % 4;
      epochs_done++;
    endfunction

    function logic [RS_SET_W-1:0] pack(int s);
      logic [RS_SET_W-1:0] word;
      for (int w = 0; w < NUM_WAYS; w++) begin
        logic [RS_WAY_W-1:0] way_word;
        way_word = '0;
        way_word[RS_FILL_LSB+:POS_W] = fill[s][w];
        way_word[RS_RECENCY_LSB+:POS_W] = rank[s][w];
        way_word[RS_LASTHIT_LSB+:POS_W] = lasthit[s][w];
        way_word[RS_EPOCH_LSB+:EPOCH_W] = hit_epoch[s][w];
        way_word[RS_PARITY_BIT] = ^way_word;
        word[w*RS_WAY_W+:RS_WAY_W] = way_word;
      end
      return word;
    endfunction

    function logic [11:0] points();
      return {4'(ep[2]), 4'(ep[1]), 4'(ep[0])};
    endfunction

    function logic [NUM_CLASSES*2-1:0] winners();
      logic [NUM_CLASSES*2-1:0] all;
      for (int c = 0; c < NUM_CLASSES; c++) all[c*2+:2] = 2'(winner(c));
      return all;
    endfunction
  endclass

  // One lookup as the pipeline would present it at P3
  typedef struct {
    bit valid;
    int set;
    logic [NUM_WAYS-1:0] valid_ways;
    logic [NUM_WAYS-1:0] cand;
    bit hit;
    int hit_way;
    int cls;
    bit demand;
    bit injected;
    int bad_way;
    bit must_commit;
  } lookup_t;

  typedef struct {
    bit valid;
    int set;
    logic [RS_SET_W-1:0] data;
    bit err;
    int bad_way;
  } write_t;

  repl_ref model;
  logic [RS_SET_W-1:0] rs_mem[NUM_SETS];
  logic [NUM_WAYS-1:0] ways_valid[NUM_SETS];
  lookup_t at_p4;
  write_t want_p5;
  write_t want_p6;
  int errors = 0;
  int lookups = 0;
  int victims = 0;
  int writes = 0;
  int parity_events = 0;
  int leader_pct = 10;
  int inject_per_mille = 5;
  string test_name;
  int next_reset = -1;
  lookup_t directed[$];
  int resets = 0;
  int epochs_before = 0;
  int changes_before = 0;
  int draws_before = 0;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $error("[repl] %s", msg);
  endtask

  // Fill positions and recency ranks of a written set must be permutations
  function automatic bit is_permutation(logic [RS_SET_W-1:0] word, int lsb);
    logic [NUM_WAYS-1:0] seen = '0;
    for (int w = 0; w < NUM_WAYS; w++) seen[word[w*RS_WAY_W+lsb+:POS_W]] = 1'b1;
    return &seen;
  endfunction

  function automatic lookup_t new_lookup(int avoid_set);
    lookup_t look;
    int tries = 0;
    look.valid = 1'b1;
    do begin
      if ($urandom_range(99) < leader_pct)
        look.set = 21 * $urandom_range(3) + 64 * $urandom_range(NUM_SETS / 64 - 1);
      else look.set = $urandom_range(NUM_SETS - 1);
      tries++;
    end while (look.set == avoid_set && tries < 100);
    if (look.set == avoid_set) look.set = (avoid_set + 1) % NUM_SETS;

    // Occasionally lose a line, as an invalidation would
    if ($urandom_range(99) < 3 && ways_valid[look.set] != 0) begin
      ways_valid[look.set][$urandom_range(NUM_WAYS-1)] = 1'b0;
    end
    look.valid_ways = ways_valid[look.set];
    look.hit = 1'b0;
    look.hit_way = 0;
    if (look.valid_ways != 0 && $urandom_range(99) < 45) begin
      do look.hit_way = $urandom_range(NUM_WAYS - 1); while (!look.valid_ways[look.hit_way]);
      look.hit = 1'b1;
    end
    look.cand = '0;
    if ($urandom_range(99) >= 2) begin
      for (int w = 0; w < NUM_WAYS; w++) look.cand[w] = ($urandom_range(99) < 85);
    end
    look.cls = ($urandom_range(99) < 80) ? $urandom_range(3) : $urandom_range(NUM_CLASSES - 1);
    look.demand = ($urandom_range(99) < 90);
    look.injected = ($urandom_range(999) < inject_per_mille);
    look.must_commit = 1'b0;
    look.bad_way = $urandom_range(NUM_WAYS - 1);
    return look;
  endfunction

  task automatic drive_idle();
    pipe_rp_valid_p3 <= 1'b0;
    pipe_rp_set_p3 <= '0;
    pipe_rp_rs_p3 <= '0;
    pipe_rp_valid_ways_p3 <= '0;
    pipe_rp_cand_p3 <= '0;
    pipe_rp_hit_p3 <= 1'b0;
    pipe_rp_hit_way_p3 <= '0;
    pipe_rp_cls_p3 <= '0;
    pipe_rp_demand_p3 <= 1'b0;
  endtask

  task automatic drive_lookup(lookup_t look);
    logic [RS_SET_W-1:0] word = rs_mem[look.set];
    if (look.injected) word[look.bad_way*RS_WAY_W+$urandom_range(RS_WAY_W-1)] ^= 1'b1;
    pipe_rp_valid_p3 <= 1'b1;
    pipe_rp_set_p3 <= SET_W'(look.set);
    pipe_rp_rs_p3 <= word;
    pipe_rp_valid_ways_p3 <= look.valid_ways;
    pipe_rp_cand_p3 <= look.cand;
    pipe_rp_hit_p3 <= look.hit;
    pipe_rp_hit_way_p3 <= WAY_W'(look.hit_way);
    pipe_rp_cls_p3 <= CLS_W'(look.cls);
    pipe_rp_demand_p3 <= look.demand;
  endtask

  // Check the P5 write and error event of this cycle
  task automatic check_p5();
    if (repl_rs_wr_valid_p5 !== want_p5.valid) begin
      fail($sformatf("P5 write valid %0b, expected %0b", repl_rs_wr_valid_p5, want_p5.valid));
    end else if (want_p5.valid) begin
      writes++;
      if (repl_rs_wr_set_p5 != want_p5.set)
        fail($sformatf("P5 write set %0d, expected %0d", repl_rs_wr_set_p5, want_p5.set));
      if (repl_rs_wr_data_p5 !== want_p5.data)
        fail($sformatf(
             "set %0d state %h, expected %h", want_p5.set, repl_rs_wr_data_p5, want_p5.data));
      if (!is_permutation(repl_rs_wr_data_p5, RS_FILL_LSB))
        fail($sformatf("set %0d fill positions are not a permutation", want_p5.set));
      if (!is_permutation(repl_rs_wr_data_p5, RS_RECENCY_LSB))
        fail($sformatf("set %0d recency ranks are not a permutation", want_p5.set));
    end
    if (repl_err_valid !== (want_p5.valid && want_p5.err)) begin
      fail($sformatf("parity event %0b, expected %0b", repl_err_valid, want_p5.err));
    end else if (repl_err_valid) begin
      parity_events++;
      if (repl_err_type != ERR_REPL_PARITY || repl_err_set != want_p5.set ||
          repl_err_way != want_p5.bad_way)
        fail($sformatf(
             "parity event type %0d set %0d way %0d, expected set %0d way %0d",
             repl_err_type,
             repl_err_set,
             repl_err_way,
             want_p5.set,
             want_p5.bad_way
             ));
    end
    if (repl_rs_wr_valid_p5 === 1'b1) rs_mem[repl_rs_wr_set_p5] = repl_rs_wr_data_p5;
  endtask

  // Predict and check the victim, decide the commit and update the model
  task automatic do_p4();
    int expect_way;
    bit commit;
    pipe_rp_commit_p4 <= 1'b0;
    want_p6 = '{valid: 1'b0, set: 0, data: '0, err: 1'b0, bad_way: 0};
    if (!at_p4.valid) return;
    lookups++;
    if (at_p4.injected) model.reset_set(at_p4.set);
    expect_way = model.victim(at_p4.set, at_p4.cand, at_p4.valid_ways, at_p4.cls);
    if (repl_victim_valid_p4 !== (expect_way >= 0)) begin
      fail(
          $sformatf(
          "set %0d victim valid %0b, expected %0b", at_p4.set, repl_victim_valid_p4, expect_way >= 0
          ));
    end else if (expect_way >= 0 && repl_victim_way_p4 != expect_way) begin
      fail($sformatf(
           "set %0d class %0d victim %0d, expected %0d",
           at_p4.set,
           at_p4.cls,
           repl_victim_way_p4,
           expect_way
           ));
    end
    if (at_p4.must_commit) commit = at_p4.hit || (expect_way >= 0);
    else if (at_p4.hit) commit = at_p4.demand && ($urandom_range(99) < 90);
    else commit = (expect_way >= 0) && ($urandom_range(99) < 90);
    pipe_rp_commit_p4 <= commit;
    if (commit && at_p4.hit) begin
      model.hit(at_p4.set, at_p4.hit_way);
    end else if (commit) begin
      victims++;
      model.alloc(at_p4.set, expect_way, at_p4.cls, MODEL_LOG2);
      ways_valid[at_p4.set][expect_way] = 1'b1;
    end
    if (commit || at_p4.injected) begin
      want_p6 = '{
          valid: 1'b1,
          set: at_p4.set,
          data: model.pack(at_p4.set),
          err: at_p4.injected,
          bad_way: at_p4.bad_way
      };
    end
  endtask

  // Build the histogram of the specification's example, H = (40, 40, 3),
  // from single hits at fill positions 2 and 3 of untouched follower sets,
  // then end the epoch with allocations
  function automatic void build_example(int log2_n);
    int followers[$];
    for (int s = 0; s < NUM_SETS; s++) if (s % 21 != 0) followers.push_back(s);
    for (int n = 0; n < 40 + (1 << log2_n); n++) begin
      lookup_t look;
      look.valid = 1'b1;
      look.set = followers[n%followers.size()];
      look.valid_ways = '1;
      look.cand = '1;
      look.hit = n < 40;
      look.hit_way = (n < 37) ? 2 : 3;
      look.cls = 0;
      look.demand = 1'b1;
      look.injected = 1'b0;
      look.bad_way = 0;
      look.must_commit = 1'b1;
      directed.push_back(look);
    end
  endfunction

  // Directed lookup of the edge test, always committed
  function automatic lookup_t directed_lookup(int set, bit hit, int hit_way);
    lookup_t look;
    look.valid = 1'b1;
    look.set = set;
    look.valid_ways = '1;
    look.cand = '1;
    look.hit = hit;
    look.hit_way = hit_way;
    look.cls = 0;
    look.demand = 1'b1;
    look.injected = 1'b0;
    look.bad_way = 0;
    look.must_commit = 1'b1;
    return look;
  endfunction

  // Build H = (6, 6, 6, 5, 5, 5, 0, ...) from five hits at fill position 6
  // and one at 3 in untouched follower sets, and end the epoch with the
  // allocation right after the last hit. That hit alone moves the lower
  // edge from 6 to 3, so it must be counted at the epoch end.
  function automatic void build_edge(int log2_n);
    int followers[$];
    for (int s = 0; s < NUM_SETS; s++) if (s % 21 != 0) followers.push_back(s);
    for (int n = 0; n < (1 << log2_n) - 1; n++) begin
      directed.push_back(directed_lookup(followers[6+n%(followers.size()-6)], 1'b0, 0));
    end
    for (int n = 0; n < 5; n++) directed.push_back(directed_lookup(followers[n], 1'b1, 6));
    directed.push_back(directed_lookup(followers[5], 1'b1, 3));
    directed.push_back(directed_lookup(followers[6], 1'b0, 0));
  endfunction

  // Reset in the middle of traffic and look up in the first cycle after
  task automatic reset_mid_traffic();
    lookup_t first;
    @(negedge clk);
    #0.3;
    rst_n = 1'b0;
    pipe_rp_commit_p4 <= 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    epochs_before += model.epochs_done;
    changes_before += model.point_changes;
    draws_before += model.draws;
    model = new();
    for (int s = 0; s < NUM_SETS; s++) begin
      rs_mem[s] = model.pack(s);
      ways_valid[s] = '0;
    end
    want_p5.valid = 1'b0;
    rst_n = 1'b1;
    first = new_lookup(-1);
    drive_lookup(first);
    at_p4 = first;
    resets++;
    $display("[repl] reset after %0d lookups", lookups);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    case (test_name)
      "random":  ;
      "leaders": leader_pct = 60;
      "parity":  inject_per_mille = 60;
      "reset":   next_reset = 5000;
      "example": begin
        inject_per_mille = 0;
        build_example(MODEL_LOG2);
      end
      "edge": begin
        inject_per_mille = 0;
        build_edge(MODEL_LOG2);
      end
      default: begin
        $error("[repl] unknown test %s", test_name);
        $finish;
      end
    endcase
    $display("[repl] test %s: %0d ways, %0d sets, epoch size %0d (2^%0d), %0d lookups", test_name,
             NUM_WAYS, NUM_SETS, EPOCH_LOG2, MODEL_LOG2, LOOKUPS);

    model = new();
    for (int s = 0; s < NUM_SETS; s++) begin
      rs_mem[s] = model.pack(s);
      ways_valid[s] = '0;
    end
    at_p4 = '{valid: 1'b0, set: -1, default: 0};
    want_p5 = '{valid: 1'b0, set: 0, data: '0, err: 1'b0, bad_way: 0};
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    pipe_rp_commit_p4 = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (lookups < LOOKUPS) begin
      lookup_t next;
      if (next_reset >= 0 && lookups >= next_reset) begin
        reset_mid_traffic();
        next_reset = lookups + 6000 + $urandom_range(3000);
      end
      @(negedge clk);
      check_p5();
      if (repl_escape_points !== model.points())
        fail($sformatf("escape points %h, expected %h", repl_escape_points, model.points()));
      if (repl_winners !== model.winners())
        fail($sformatf("winners %h, expected %h", repl_winners, model.winners()));
      do_p4();
      want_p5 = want_p6;
      if (test_name == "edge" && directed.size() > 0) begin
        next = directed.pop_front();
        drive_lookup(next);
      end else if ($urandom_range(99) < 85) begin
        if (directed.size() > 0) next = directed.pop_front();
        else next = new_lookup(at_p4.valid ? at_p4.set : -1);
        drive_lookup(next);
      end else begin
        next.valid = 1'b0;
        next.set   = -1;
        drive_idle();
      end
      at_p4 = next;
      if (lookups > 0 && lookups % 5000 == 0 && at_p4.valid) begin
        $display("[repl] %0d lookups, %0d allocations, %0d epochs", lookups, victims,
                 model.epochs_done);
      end
    end

    // Drain the last lookup
    @(negedge clk);
    check_p5();
    do_p4();
    want_p5 = want_p6;
    drive_idle();
    @(negedge clk);
    check_p5();

    $display(
        "[repl] %0d lookups, %0d allocations, %0d writes, %0d parity events, %0d epochs, %0d point changes",
        lookups, victims, writes, parity_events, epochs_before + model.epochs_done,
        changes_before + model.point_changes);
    if (epochs_before + model.epochs_done < MIN_EPOCHS)
      fail($sformatf("only %0d epochs ran", epochs_before + model.epochs_done));
    if (changes_before + model.point_changes == 0) fail("the escape points never moved");
    $display("[repl] %0d victims moved by the release draw", draws_before + model.draws);
    if (test_name != "example" && test_name != "edge" && draws_before + model.draws == 0)
      fail("the release draw never moved a victim");
    if (test_name == "parity" && parity_events == 0) fail("no parity error was seen");
    if (test_name == "reset" && resets == 0) fail("no reset was applied");
    if (test_name == "example" && (model.ep[0] != 1 || model.ep[1] != 2 || model.ep[2] != 3 ||
                                   repl_escape_points !== model.points()))
      fail($sformatf("example points %h, expected 1, 2 and 3", repl_escape_points));
    if (test_name == "edge" && (model.ep[0] != 2 || model.ep[1] != 6 ||
                                model.ep[2] != NUM_WAYS / 2 || repl_escape_points !== model.points()))
      fail($sformatf("edge points %h, expected 2, 6 and %0d", repl_escape_points, NUM_WAYS / 2));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// Escape-point unit testbench

`timescale 1ns / 1ps

module tb_kl_repl_epoch;

  parameter NUM_WAYS = 16;
  parameter RANDOM_EPOCHS = 60;

  localparam NUM_SLICES = 1;
  localparam NUM_SETS = 64;
  localparam NUM_CORES = 4;

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  localparam HIST_MAX = 65535;

  // Kinds of epoch end, for the cover points
  localparam EP0_EDGE_HIGH = 0;
  localparam EP0_EDGE_LOW = 1;
  localparam EP0_NO_EDGE = 2;
  localparam REST_FOUND = 0;
  localparam REST_EP2_RESET = 1;
  localparam REST_BOTH_RESET = 2;

  typedef enum int {
    OP_IDLE,
    OP_FILL,
    OP_HIT
  } op_e;

  typedef struct {
    op_e op;
    int  low;
    int  high;
  } op_t;

  logic                  clk;
  logic                  rst_n;
  logic [           4:0] cfg_epoch_log2;
  logic                  fill_p4;
  logic                  hist_en_p5;
  logic [  NUM_WAYS-1:0] hist_range_p5;
  logic [   EPOCH_W-1:0] epoch;
  logic [  NUM_WAYS-1:0] epoch_bumped;
  logic [3*NUM_WAYS-1:0] escape_mask;
  logic [3*NUM_WAYS-1:0] escape_mask_next;
  logic [       3*4-1:0] escape_points;

  kl_repl_epoch #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_epoch_log2  (cfg_epoch_log2),
      .fill_p4         (fill_p4),
      .hist_en_p5      (hist_en_p5),
      .hist_range_p5   (hist_range_p5),
      .epoch           (epoch),
      .epoch_bumped    (epoch_bumped),
      .escape_mask     (escape_mask),
      .escape_mask_next(escape_mask_next),
      .escape_points   (escape_points)
  );

  // Rules of Epochs and escape points, one lookup at a time
  int hist[NUM_WAYS];
  int fills;
  int epoch_number;
  int points[3];
  int epochs_done;
  int last_log2;
  int last_edge;
  int last_rises;

  function automatic int clamp_log2(int value);
    return (value < 10) ? 10 : (value > 16) ? 16 : value;
  endfunction

  function automatic void ref_reset();
    foreach (hist[k]) hist[k] = 0;
    fills = 0;
    epoch_number = 0;
    points[0] = 1;
    points[1] = NUM_WAYS / 4;
    points[2] = NUM_WAYS / 2;
  endfunction

  function automatic void ref_hit(int low, int high);
    for (int k = low; k <= high; k++) if (hist[k] < HIST_MAX) hist[k]++;
  endfunction

  function automatic void ref_end(int log2_n);
    int escape[NUM_WAYS];
    int edge_at = 0;
    int found = 0;
    for (int k = 0; k < NUM_WAYS; k++) begin
      if (hist[k] == 0) escape[k] = log2_n + 1;
      else if ($clog2(hist[k]) >= log2_n) escape[k] = 0;
      else escape[k] = log2_n - $clog2(hist[k]);
    end
    for (int k = 1; k < NUM_WAYS && edge_at == 0; k++) if (hist[k] < hist[k-1]) edge_at = k;
    points[0] = (edge_at > 1) ? edge_at - 1 : 1;
    points[1] = NUM_WAYS / 4;
    points[2] = NUM_WAYS / 2;
    for (int k = points[0] + 1; k < NUM_WAYS && found < 2; k++) begin
      if (escape[k] > escape[k-1]) begin
        points[1+found] = k;
        found++;
      end
    end
    last_log2  = log2_n;
    last_edge  = edge_at;
    last_rises = found;
    foreach (hist[k]) hist[k] = 0;
    fills = 0;
    epoch_number = (epoch_number + 1) % 4;
    epochs_done++;
  endfunction

  function automatic logic [NUM_WAYS-1:0] at_or_above(int point);
    logic [NUM_WAYS-1:0] mask;
    for (int k = 0; k < NUM_WAYS; k++) mask[k] = (k >= point);
    return mask;
  endfunction

  function automatic logic [3*NUM_WAYS-1:0] ref_mask();
    return {at_or_above(points[2]), at_or_above(points[1]), at_or_above(points[0])};
  endfunction

  function automatic logic [11:0] ref_points();
    return {4'(points[2]), 4'(points[1]), 4'(points[0])};
  endfunction

  covergroup cg_escape with function sample (int ep0_kind, int rest_kind);
    cp_ep0: coverpoint ep0_kind {
      bins above_one = {EP0_EDGE_HIGH};
      bins one_from_edge = {EP0_EDGE_LOW};
      bins one_without_edge = {EP0_NO_EDGE};
    }
    cp_rest: coverpoint rest_kind {
      bins both_found = {REST_FOUND};
      bins ep2_reset = {REST_EP2_RESET};
      bins both_reset = {REST_BOTH_RESET};
    }
  endgroup

  cg_escape escape_cov = new;
  int ep0_seen[3];
  int rest_seen[3];

  int errors = 0;
  int cycles = 0;
  op_t ops[$];
  op_e op_p4;
  int low_p4;
  int high_p4;
  bit ended_q;
  bit quiet;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $error("[epoch] %s", msg);
  endtask

  // Sample the ports before the edge, then apply the lookup at P4
  always @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
    end else begin
      cycles++;
      if (escape_points !== ref_points())
        fail($sformatf(
             "cycle %0d: escape points %h, expected %h", cycles, escape_points, ref_points()));
      if (escape_mask !== ref_mask())
        fail($sformatf("cycle %0d: escape mask %h, expected %h", cycles, escape_mask, ref_mask()));
      if (epoch !== EPOCH_W'(epoch_number))
        fail($sformatf("cycle %0d: epoch %0d, expected %0d", cycles, epoch, epoch_number));
      if (epoch_bumped !== {NUM_WAYS{ended_q}})
        fail($sformatf("cycle %0d: epoch end flags %h, expected %0b", cycles, epoch_bumped, ended_q
             ));
      ended_q <= 1'b0;
      if (op_p4 == OP_HIT) ref_hit(low_p4, high_p4);
      if (op_p4 == OP_FILL) begin
        fills++;
        if (fills >= (1 << clamp_log2(cfg_epoch_log2))) begin
          ref_end(clamp_log2(cfg_epoch_log2));
          ended_q <= 1'b1;
          report_end();
          if (escape_mask_next !== ref_mask())
            fail($sformatf(
                 "cycle %0d: next escape mask %h at the epoch end, expected %h",
                 cycles,
                 escape_mask_next,
                 ref_mask()
                 ));
        end
      end
    end
  end

  function automatic void report_end();
    int ep0_kind = (last_edge == 0) ? EP0_NO_EDGE : (last_edge > 2) ? EP0_EDGE_HIGH : EP0_EDGE_LOW;
    int rest_kind = (last_rises == 2) ? REST_FOUND : (last_rises == 1) ? REST_EP2_RESET :
        REST_BOTH_RESET;
    escape_cov.sample(ep0_kind, rest_kind);
    ep0_seen[ep0_kind]++;
    rest_seen[rest_kind]++;
    if (!quiet || epochs_done % 10 == 0)
      $display(
          "[epoch] epoch %0d ends at N = %0d: lower edge %0d, %0d rises above ep0, points %0d %0d %0d",
          epochs_done,
          last_log2,
          last_edge,
          last_rises,
          points[0],
          points[1],
          points[2]
      );
  endfunction

  // Drive one lookup per cycle. A hit reaches the histogram at P5, one
  // cycle after its P4.
  task automatic drive(op_t item);
    @(negedge clk);
    hist_en_p5 = (op_p4 == OP_HIT);
    hist_range_p5 = '0;
    if (op_p4 == OP_HIT) for (int k = low_p4; k <= high_p4; k++) hist_range_p5[k] = 1'b1;
    op_p4   = item.op;
    low_p4  = item.low;
    high_p4 = item.high;
    fill_p4 = (item.op == OP_FILL);
  endtask

  task automatic run_ops();
    while (ops.size() > 0) drive(ops.pop_front());
  endtask

  task automatic idle(int count);
    repeat (count) drive('{op: OP_IDLE, low: 0, high: 0});
  endtask

  // Queue hits of ranges low..high, count of each
  function automatic void add_hits(int count, int low, int high, ref op_t list[$]);
    repeat (count) list.push_back('{op: OP_HIT, low: low, high: high});
  endfunction

  // Hits whose ranges add up to the histogram wanted, smallest start first
  function automatic void hits_for(int want[NUM_WAYS], ref op_t list[$]);
    int left[NUM_WAYS] = want;
    for (int k = 0; k < NUM_WAYS; k++) begin
      while (left[k] > 0) begin
        int high = k;
        while (high + 1 < NUM_WAYS && left[high+1] > 0) high++;
        for (int j = k; j <= high; j++) left[j]--;
        list.push_back('{op: OP_HIT, low: k, high: high});
      end
    end
  endfunction

  // Run an epoch of the given size: the hits in order, mixed with the fills
  // when asked, then the fill that ends it, with the last hit kept right
  // before that fill
  task automatic run_epoch(int log2_n, op_t hits[$], bit mix, bit hit_last);
    int  size = 1 << clamp_log2(log2_n);
    op_t last;
    bit  have_last = 0;
    idle(3);
    cfg_epoch_log2 = 5'(log2_n);
    idle(3);
    if (hit_last && hits.size() > 0) begin
      last = hits.pop_back();
      have_last = 1;
    end
    if (mix) begin
      int fills_left = size - 1;
      while (hits.size() > 0 || fills_left > 0) begin
        int pick = $urandom_range(hits.size() + fills_left - 1);
        if ($urandom_range(99) < 10) ops.push_back('{op: OP_IDLE, low: 0, high: 0});
        if (pick < hits.size()) ops.push_back(hits.pop_front());
        else begin
          ops.push_back('{op: OP_FILL, low: 0, high: 0});
          fills_left--;
        end
      end
    end else begin
      while (hits.size() > 0) ops.push_back(hits.pop_front());
      repeat (size - 1) ops.push_back('{op: OP_FILL, low: 0, high: 0});
    end
    if (have_last) ops.push_back(last);
    ops.push_back('{op: OP_FILL, low: 0, high: 0});
    run_ops();
    idle(2);
  endtask

  task automatic expect_points(string name, int ep0, int ep1, int ep2);
    if (points[0] != ep0 || points[1] != ep1 || points[2] != ep2)
      fail($sformatf(
           "%s: reference points %0d %0d %0d, the rule gives %0d %0d %0d",
           name,
           points[0],
           points[1],
           points[2],
           ep0,
           ep1,
           ep2
           ));
    else $display("[epoch] %s: points %0d %0d %0d as expected", name, ep0, ep1, ep2);
  endtask

  // Worked examples of Epochs and escape points
  task automatic run_examples();
    op_t hits[$];
    int want[NUM_WAYS];

    // H = (40, 40, 3, 0, ...) at N = 10
    hits.delete();
    add_hits(37, 0, 1, hits);
    add_hits(3, 0, 2, hits);
    run_epoch(10, hits, 0, 0);
    expect_points("example H = (40, 40, 3)", 1, 2, 3);

    // An empty histogram gives the reset values
    hits.delete();
    run_epoch(10, hits, 1, 0);
    expect_points("empty histogram", 1, NUM_WAYS / 4, NUM_WAYS / 2);

    // A loop with far reuse at N = 12: each set keeps ways at fill positions
    // 2 and up, which hit once in the epoch
    hits.delete();
    for (int s = 2; s < NUM_WAYS; s++) add_hits(256, 0, s - 1, hits);
    run_epoch(12, hits, 1, 0);
    if (NUM_WAYS == 16) expect_points("far-reuse loop", 1, 7, 11);

    // One drop at 6
    hits.delete();
    add_hits(6, 0, 5, hits);
    run_epoch(10, hits, 1, 0);
    expect_points("every hit at position 6", 5, 6, NUM_WAYS / 2);

    // A hit in the cycle of the epoch end makes a drop at 2
    hits.delete();
    add_hits(5, 0, 3, hits);
    add_hits(1, 0, 1, hits);
    run_epoch(10, hits, 1, 1);
    expect_points("drop made by the last hit", 1, 4, NUM_WAYS / 2);

    // A hit in the cycle of the epoch end removes the drop at 3
    hits.delete();
    add_hits(5, 0, 2, hits);
    add_hits(4, 3, 3, hits);
    add_hits(1, 3, 3, hits);
    run_epoch(10, hits, 1, 1);
    expect_points("drop removed by the last hit", 3, 4, NUM_WAYS / 2);

    // Out-of-range sizes are held to 10 and 16
    hits.delete();
    for (int k = 0; k < NUM_WAYS - 1; k++) want[k] = $urandom_range(40);
    want[NUM_WAYS-1] = 0;
    hits_for(want, hits);
    run_epoch(3, hits, 1, 1);
    hits.delete();
    for (int k = 0; k < NUM_WAYS - 1; k++) want[k] = (k < 4) ? 900 : $urandom_range(900);
    want[NUM_WAYS-1] = 0;
    hits_for(want, hits);
    run_epoch(20, hits, 1, 1);
  endtask

  // Counters that saturate: the drop is taken from the saturated values,
  // including the increment in the cycle of the epoch end
  task automatic run_saturation();
    op_t hits[$];
    quiet = 0;
    hits.delete();
    add_hits(HIST_MAX + 100, 0, 1, hits);
    add_hits(HIST_MAX - 1, 2, 2, hits);
    add_hits(1, 2, 2, hits);
    run_epoch(10, hits, 0, 1);
    expect_points("saturated, last hit fills position 2", 2, 3, NUM_WAYS / 2);

    hits.delete();
    add_hits(HIST_MAX + 100, 0, 1, hits);
    add_hits(HIST_MAX - 1, 2, 2, hits);
    add_hits(1, 1, 2, hits);
    run_epoch(10, hits, 0, 1);
    expect_points("saturated, last hit spans positions 1 and 2", 2, 3, NUM_WAYS / 2);
  endtask

  // Random histograms of several shapes
  task automatic run_random(int count);
    quiet = 1;
    for (int e = 0; e < count; e++) begin
      op_t hits[$];
      int want[NUM_WAYS];
      int shape = $urandom_range(4);
      int log2_n = 10 + $urandom_range(1);
      int zone;
      hits.delete();
      case (shape)
        // Many ranges anywhere, or a few
        0, 2: begin
          repeat ($urandom_range(
              (shape == 0) ? 300 : 4
          )) begin
            int low = $urandom_range(NUM_WAYS - 2);
            add_hits(1, low, $urandom_range(NUM_WAYS - 2, low), hits);
          end
        end
        // A retained zone above a flat top
        1: begin
          zone = $urandom_range(NUM_WAYS - 2, 1);
          for (int s = zone + 1; s < NUM_WAYS; s++) add_hits($urandom_range(60), 0, s - 1, hits);
        end
        // A histogram of random counts
        3: begin
          for (int k = 0; k < NUM_WAYS - 1; k++) want[k] = $urandom_range(3) * $urandom_range(200);
          want[NUM_WAYS-1] = 0;
          hits_for(want, hits);
        end
        // Rising counts up to a random top, then zero
        default: begin
          zone = $urandom_range(NUM_WAYS - 2, 1);
          for (int k = 0; k < NUM_WAYS; k++) want[k] = (k <= zone) ? 20 * (k + 1) : 0;
          hits_for(want, hits);
        end
      endcase
      hits.shuffle();
      run_epoch(log2_n, hits, $urandom_range(3) != 0, $urandom_range(1));
    end
  endtask

  // Reset in the middle of an epoch, then look up in the first cycle after it
  task automatic reset_mid_epoch();
    op_t hits[$];
    add_hits(50, 0, 4, hits);
    add_hits(20, 5, 7, hits);
    foreach (hits[i]) ops.push_back(hits[i]);
    repeat (300) ops.push_back('{op: OP_FILL, low: 0, high: 0});
    run_ops();
    @(negedge clk);
    #0.3;
    rst_n = 1'b0;
    fill_p4 = 1'b0;
    hist_en_p5 = 1'b0;
    op_p4 = OP_IDLE;
    ref_reset();
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    fill_p4 = 1'b1;
    op_p4   = OP_FILL;
    $display("[epoch] reset in the middle of an epoch");
  endtask

  initial begin
    $display("[epoch] %0d ways, %0d random epochs", NUM_WAYS, RANDOM_EPOCHS);
    ref_reset();
    epochs_done = 0;
    quiet = 0;
    cfg_epoch_log2 = 5'd10;
    fill_p4 = 1'b0;
    hist_en_p5 = 1'b0;
    hist_range_p5 = '0;
    op_p4 = OP_IDLE;
    low_p4 = 0;
    high_p4 = 0;

    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_examples();
    run_saturation();
    run_random(RANDOM_EPOCHS / 2);
    reset_mid_epoch();
    run_random(RANDOM_EPOCHS - RANDOM_EPOCHS / 2);
    idle(4);

    $display(
        "[epoch] %0d epochs in %0d cycles: ep0 above 1 from an edge %0d, ep0 1 from an edge at 1 or 2 %0d, ep0 1 without an edge %0d",
        epochs_done, cycles, ep0_seen[EP0_EDGE_HIGH], ep0_seen[EP0_EDGE_LOW],
        ep0_seen[EP0_NO_EDGE]);
    $display("[epoch] ep1 and ep2 found %0d, ep2 reset %0d, both reset %0d", rest_seen[REST_FOUND],
             rest_seen[REST_EP2_RESET], rest_seen[REST_BOTH_RESET]);
    foreach (ep0_seen[i]) if (ep0_seen[i] == 0) fail($sformatf("no epoch end of ep0 kind %0d", i));
    foreach (rest_seen[i])
    if (rest_seen[i] == 0) fail($sformatf("no epoch end of ep1 and ep2 kind %0d", i));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule

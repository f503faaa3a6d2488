// Tag array unit testbench

`timescale 1ns / 1ps

module tb_kl_tag;

  parameter NUM_SLICES = 1;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 16;
  parameter NUM_CORES = 4;
  parameter CYCLES = 20000;

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  localparam ROWS = NUM_SETS / TAG_BANKS;
  localparam WATCHDOG_CYCLES = 10 * CYCLES + 100000;
  localparam HAM_W = TE_ECC_W - 1;

  logic                     clk;
  logic                     rst_n;
  logic                     ing_adm_valid_p0;
  logic [        SET_W-1:0] ing_adm_set_p0;
  logic [    TAG_BANKS-1:0] tag_bank_ok;
  logic                     pipe_tag_rd_valid_p1;
  logic [        SET_W-1:0] pipe_tag_rd_set_p1;
  logic [NUM_WAYS*TE_W-1:0] tag_rd_entry_p2;
  logic [     RS_SET_W-1:0] tag_rd_rs_p2;
  logic                     pipe_tag_wr_valid_p4;
  logic [        SET_W-1:0] pipe_tag_wr_set_p4;
  logic [        WAY_W-1:0] pipe_tag_wr_way_p4;
  logic [    TE_DATA_W-1:0] pipe_tag_wr_entry_p4;
  logic                     repl_rs_wr_valid_p5;
  logic [        SET_W-1:0] repl_rs_wr_set_p5;
  logic [     RS_SET_W-1:0] repl_rs_wr_data_p5;
  logic                     trk_tag_wr_valid;
  logic [        SET_W-1:0] trk_tag_wr_set;
  logic [        WAY_W-1:0] trk_tag_wr_way;
  logic [    TE_DATA_W-1:0] trk_tag_wr_entry;
  logic                     tag_trk_wr_ready;
  logic                     tag_init_done;

  kl_tag #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_adm_valid_p0    (ing_adm_valid_p0),
      .ing_adm_set_p0      (ing_adm_set_p0),
      .tag_bank_ok         (tag_bank_ok),
      .pipe_tag_rd_valid_p1(pipe_tag_rd_valid_p1),
      .pipe_tag_rd_set_p1  (pipe_tag_rd_set_p1),
      .tag_rd_entry_p2     (tag_rd_entry_p2),
      .tag_rd_rs_p2        (tag_rd_rs_p2),
      .pipe_tag_wr_valid_p4(pipe_tag_wr_valid_p4),
      .pipe_tag_wr_set_p4  (pipe_tag_wr_set_p4),
      .pipe_tag_wr_way_p4  (pipe_tag_wr_way_p4),
      .pipe_tag_wr_entry_p4(pipe_tag_wr_entry_p4),
      .repl_rs_wr_valid_p5 (repl_rs_wr_valid_p5),
      .repl_rs_wr_set_p5   (repl_rs_wr_set_p5),
      .repl_rs_wr_data_p5  (repl_rs_wr_data_p5),
      .trk_tag_wr_valid    (trk_tag_wr_valid),
      .trk_tag_wr_set      (trk_tag_wr_set),
      .trk_tag_wr_way      (trk_tag_wr_way),
      .trk_tag_wr_entry    (trk_tag_wr_entry),
      .tag_trk_wr_ready    (tag_trk_wr_ready),
      .tag_init_done       (tag_init_done)
  );

  // SECDED code of the library: data bit i sits at the i-th codeword
  // position that is not a power of two, counting from 3
  function automatic logic [TE_ECC_W-1:0] encode(logic [TE_DATA_W-1:0] data);
    /* verilator no_inline_task */
    logic [HAM_W-1:0] ham;
    int pos;
    ham = '0;
    pos = 3;
    for (int i = 0; i < TE_DATA_W; i++) begin
      if ((pos & (pos - 1)) == 0) pos++;
      if (data[i]) ham ^= HAM_W'(pos);
      pos++;
    end
    return {^{data, ham}, ham};
  endfunction

  // 0 clean, 1 single (fixed returned), 2 double
  function automatic int decode(logic [TE_W-1:0] word, output logic [TE_DATA_W-1:0] fixed);
    /* verilator no_inline_task */
    logic [TE_DATA_W-1:0] data;
    logic [ TE_ECC_W-1:0] check;
    logic [ TE_ECC_W-1:0] recomputed;
    logic [    HAM_W-1:0] syn;
    logic                 odd;
    int                   pos;
    data = word[TE_DATA_W-1:0];
    check = word[TE_W-1:TE_DATA_W];
    recomputed = encode(data);
    syn = recomputed[HAM_W-1:0] ^ check[HAM_W-1:0];
    odd = ^word;
    fixed = data;
    if (!odd && syn == 0) return 0;
    if (!odd) return 2;
    pos = 3;
    for (int i = 0; i < TE_DATA_W; i++) begin
      if ((pos & (pos - 1)) == 0) pos++;
      if (HAM_W'(pos) == syn) fixed[i] = ~fixed[i];
      pos++;
    end
    return 1;
  endfunction

  // Reference contents, updated as each write is accepted
  logic [TE_DATA_W-1:0] entry_ref[NUM_SETS][NUM_WAYS];
  logic [TE_W-1:0] entry_flip[NUM_SETS][NUM_WAYS];
  logic [RS_SET_W-1:0] rs_ref[NUM_SETS];
  logic [RS_SET_W-1:0] rs_flip[NUM_SETS];

  // Lookups in flight: admission cycle and set
  int adm_set[$];
  int adm_cycle[$];
  int stage_set[6];
  bit stage_valid[6];
  logic [NUM_WAYS*TE_W-1:0] want_entry;
  logic [NUM_WAYS*TE_DATA_W-1:0] want_data;
  logic [NUM_WAYS-1:0] want_flipped;
  logic [RS_SET_W-1:0] want_rs;
  bit want_valid;
  int want_set;

  string test_name;
  int cycle = 0;
  int errors = 0;
  int reads = 0;
  int pipe_writes = 0;
  int rs_writes = 0;
  int trk_writes = 0;
  int ok_low_cycles = 0;
  int trk_wait_max = 0;
  int trk_wait = 0;
  int singles = 0;
  int doubles = 0;
  int adm_pct = 90;
  int only_bank = -1;
  int pipe_wr_pct = 70;
  int rs_wr_pct = 80;
  int trk_pct = 30;
  bit traffic_on = 1'b1;
  int burst_left = 0;
  int burst_next = 0;
  int burst_cycles_max = 0;
  bit sweep_mode = 1'b0;
  int sweep_next = 0;

  // Requests for RAM bit flips, served by the generate blocks below
  event flip_ev;
  int flip_bank;
  int flip_way;
  int flip_row;
  int flip_bit;
  bit flip_rs;

  // Macro tiles of the bank RAMs, for the sizes whose banks fit in one
  // row of 32-word or 64-word register-file macros
  localparam FLIP_ROWS_MAX = 64;
  localparam TILE_W = (ROWS <= 32) ? 46 : 64;
  localparam TAG_COLS = (NUM_WAYS * TE_W + TILE_W - 1) / TILE_W;
  localparam RS_COLS = (RS_SET_W + TILE_W - 1) / TILE_W;

  function automatic int flip_pos();
    return flip_rs ? flip_bit : flip_way * TE_W + flip_bit;
  endfunction

  genvar gb;
  genvar gc;
  generate
    for (gb = 0; gb < TAG_BANKS; gb++) begin : g_flip_bank
      if (ROWS <= 32) begin : g_tile32
        for (gc = 0; gc < TAG_COLS; gc++) begin : g_tag_col
          always @(flip_ev) begin
            if (!flip_rs && flip_bank == gb && flip_pos() / TILE_W == gc) begin
              dut.g_bank[gb].u_bank.u_tag_ram.g_one_row.g_col[gc].u_tile.g_32x46.u_macro.mem[flip_row][flip_pos() % TILE_W] ^= 1'b1;
            end
          end
        end
        for (gc = 0; gc < RS_COLS; gc++) begin : g_rs_col
          always @(flip_ev) begin
            if (flip_rs && flip_bank == gb && flip_pos() / TILE_W == gc) begin
              dut.g_bank[gb].u_bank.u_rs_ram.g_one_row.g_col[gc].u_tile.g_32x46.u_macro.mem[flip_row][flip_pos() % TILE_W] ^= 1'b1;
            end
          end
        end
      end else if (ROWS <= FLIP_ROWS_MAX) begin : g_tile64
        for (gc = 0; gc < TAG_COLS; gc++) begin : g_tag_col
          always @(flip_ev) begin
            if (!flip_rs && flip_bank == gb && flip_pos() / TILE_W == gc) begin
              dut.g_bank[gb].u_bank.u_tag_ram.g_one_row.g_col[gc].u_tile.g_64x64.u_macro.mem[flip_row][flip_pos() % TILE_W] ^= 1'b1;
            end
          end
        end
        for (gc = 0; gc < RS_COLS; gc++) begin : g_rs_col
          always @(flip_ev) begin
            if (flip_rs && flip_bank == gb && flip_pos() / TILE_W == gc) begin
              dut.g_bank[gb].u_bank.u_rs_ram.g_one_row.g_col[gc].u_tile.g_64x64.u_macro.mem[flip_row][flip_pos() % TILE_W] ^= 1'b1;
            end
          end
        end
      end
    end
  endgenerate

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $error("[tag] cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [NUM_WAYS*TE_W-1:0] ref_entries(int s);
    logic [NUM_WAYS*TE_W-1:0] all;
    for (int w = 0; w < NUM_WAYS; w++) begin
      all[w*TE_W+:TE_W] = {encode(entry_ref[s][w]), entry_ref[s][w]} ^ entry_flip[s][w];
    end
    return all;
  endfunction

  function automatic logic [RS_SET_W-1:0] reset_rs();
    logic [RS_SET_W-1:0] word = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      word[w*RS_WAY_W+RS_FILL_LSB+:POS_W] = POS_W'(w);
      word[w*RS_WAY_W+RS_RECENCY_LSB+:POS_W] = POS_W'(w);
    end
    return word;
  endfunction

  function automatic logic [TE_DATA_W-1:0] random_entry();
    logic [TE_DATA_W-1:0] value;
    for (int i = 0; i < TE_DATA_W; i++) value[i] = $urandom_range(1);
    return value;
  endfunction

  function automatic logic [RS_SET_W-1:0] random_rs();
    logic [RS_SET_W-1:0] value;
    for (int i = 0; i < RS_SET_W; i++) value[i] = $urandom_range(1);
    return value;
  endfunction

  // A set may be admitted when no lookup of it is in P1 to P5
  function automatic bit set_free(int s);
    for (int k = 0; k < 5; k++) if (stage_valid[k] && stage_set[k] == s) return 1'b0;
    return 1'b1;
  endfunction

  // Compare a read against the reference, decoding every entry
  task automatic check_read();
    if (!want_valid) return;
    reads++;
    for (int w = 0; w < NUM_WAYS; w++) begin
      logic [TE_W-1:0] got = tag_rd_entry_p2[w*TE_W+:TE_W];
      logic [TE_DATA_W-1:0] fixed;
      int kind;
      if (got !== want_entry[w*TE_W+:TE_W]) begin
        fail($sformatf(
             "set %0d way %0d read %h, expected %h", want_set, w, got, want_entry[w*TE_W+:TE_W]));
        continue;
      end
      kind = decode(got, fixed);
      if (kind == 1) singles++;
      if (kind == 2) doubles++;
      if (kind < 2 && fixed !== want_data[w*TE_DATA_W+:TE_DATA_W])
        fail($sformatf("set %0d way %0d does not decode to its entry", want_set, w));
      if (!want_flipped[w] && kind != 0)
        fail($sformatf(
             "set %0d way %0d has a bad code %h (kind %0d) without a flip", want_set, w, got, kind
             ));
    end
    if (tag_rd_rs_p2 !== want_rs)
      fail($sformatf("set %0d state read %h, expected %h", want_set, tag_rd_rs_p2, want_rs));
  endtask

  // One cycle of ingress, pipeline, tracker and reference
  task automatic step();
    int s;
    int bank;
    int p4_set;
    bit p4_valid;
    int p5_set;
    bit p5_valid;
    bit trk_take;
    logic [TE_DATA_W-1:0] pipe_value;
    logic [RS_SET_W-1:0] rs_value;

    @(negedge clk);
    cycle++;

    // Stop a test that no longer advances, such as a sweep that never finds
    // its bank open
    if (cycle > WATCHDOG_CYCLES)
      $fatal(1, "[tag] watchdog: no end of test after %0d cycles", WATCHDOG_CYCLES);
    check_read();

    // Shift the stages: index 0 is P1 after the shift
    for (int k = 5; k > 0; k--) begin
      stage_valid[k] = stage_valid[k-1];
      stage_set[k]   = stage_set[k-1];
    end
    stage_valid[0] = ing_adm_valid_p0;
    stage_set[0] = ing_adm_set_p0;

    // Admit a lookup
    ing_adm_valid_p0 = 1'b0;
    if (sweep_mode && sweep_next < NUM_SETS) begin
      s = sweep_next;
      if (set_free(s) && tag_bank_ok[s%TAG_BANKS]) begin
        ing_adm_valid_p0 = 1'b1;
        ing_adm_set_p0   = SET_W'(s);
        sweep_next++;
      end
    end else if (burst_left > 0) begin
      // Offer the next lookup of the burst until the bank takes it
      s = burst_next * TAG_BANKS + only_bank;
      if (!tag_bank_ok[only_bank]) ok_low_cycles++;
      if (set_free(s) && tag_bank_ok[only_bank]) begin
        ing_adm_valid_p0 = 1'b1;
        ing_adm_set_p0   = SET_W'(s);
        burst_left--;
        burst_next = (burst_next + 1) % ROWS;
      end
    end else if (traffic_on && $urandom_range(99) < adm_pct) begin
      s = $urandom_range(NUM_SETS - 1);
      if (only_bank >= 0) s = s - s % TAG_BANKS + only_bank;
      bank = s % TAG_BANKS;
      if (!tag_bank_ok[bank]) ok_low_cycles++;
      if (set_free(s) && tag_bank_ok[bank]) begin
        ing_adm_valid_p0 = 1'b1;
        ing_adm_set_p0   = SET_W'(s);
      end
    end

    // P1 read, seeing every write accepted before this cycle
    pipe_tag_rd_valid_p1 = stage_valid[0];
    pipe_tag_rd_set_p1 = SET_W'(stage_set[0]);
    want_valid = stage_valid[0];
    want_set = stage_set[0];
    if (stage_valid[0]) begin
      want_entry = ref_entries(stage_set[0]);
      for (int w = 0; w < NUM_WAYS; w++) begin
        want_data[w*TE_DATA_W+:TE_DATA_W] = entry_ref[stage_set[0]][w];
        want_flipped[w] = entry_flip[stage_set[0]][w] != '0;
      end
      want_rs = rs_ref[stage_set[0]] ^ rs_flip[stage_set[0]];
    end

    // P4 entry write on an even way, P5 state write
    p4_valid = stage_valid[3] && !sweep_mode && ($urandom_range(99) < pipe_wr_pct);
    p4_set = stage_set[3];
    pipe_value = random_entry();
    pipe_tag_wr_valid_p4 = p4_valid;
    pipe_tag_wr_set_p4 = SET_W'(p4_set);
    pipe_tag_wr_way_p4 = WAY_W'(2 * $urandom_range(NUM_WAYS / 2 - 1));
    pipe_tag_wr_entry_p4 = pipe_value;
    p5_valid = stage_valid[4] && !sweep_mode && ($urandom_range(99) < rs_wr_pct);
    p5_set = stage_set[4];
    rs_value = random_rs();
    repl_rs_wr_valid_p5 = p5_valid;
    repl_rs_wr_set_p5 = SET_W'(p5_set);
    repl_rs_wr_data_p5 = rs_value;

    // Tracker write on an odd way, held until taken
    if (!trk_tag_wr_valid && traffic_on && !sweep_mode && $urandom_range(99) < trk_pct) begin
      s = $urandom_range(NUM_SETS - 1);
      if (only_bank >= 0) s = s - s % TAG_BANKS + only_bank;
      trk_tag_wr_valid = 1'b1;
      trk_tag_wr_set = SET_W'(s);
      trk_tag_wr_way = WAY_W'(2 * $urandom_range(NUM_WAYS / 2 - 1) + 1);
      trk_tag_wr_entry = random_entry();
      trk_wait = 0;
    end
    #0.2;
    trk_take = trk_tag_wr_valid && tag_trk_wr_ready;

    // Apply this cycle's writes to the reference
    if (trk_take) begin
      trk_writes++;
      entry_ref[trk_tag_wr_set][trk_tag_wr_way]  = trk_tag_wr_entry;
      entry_flip[trk_tag_wr_set][trk_tag_wr_way] = '0;
    end
    if (p4_valid) begin
      pipe_writes++;
      entry_ref[p4_set][pipe_tag_wr_way_p4]  = pipe_value;
      entry_flip[p4_set][pipe_tag_wr_way_p4] = '0;
    end
    if (p5_valid) begin
      rs_writes++;
      rs_ref[p5_set]  = rs_value;
      rs_flip[p5_set] = '0;
    end

    // Retire the tracker request on the next edge
    if (trk_tag_wr_valid) begin
      trk_wait++;
      if (trk_wait > trk_wait_max) trk_wait_max = trk_wait;
    end
    @(posedge clk);
    #0.1;
    if (trk_take) trk_tag_wr_valid = 1'b0;
  endtask

  // Flip one or two bits of an entry that sits in the RAM
  task automatic inject(int s, bit two);
    flip_bank = s % TAG_BANKS;
    flip_row  = s / TAG_BANKS;
    flip_rs   = ($urandom_range(3) == 0);
    if (flip_rs) begin
      flip_bit = $urandom_range(RS_SET_W - 1);
      ->flip_ev;
      #0.01;
      rs_flip[s][flip_bit] ^= 1'b1;
      return;
    end
    // Keep to one fault per entry, which SECDED is meant to handle
    flip_way = $urandom_range(NUM_WAYS - 1);
    if (entry_flip[s][flip_way] != '0) return;
    flip_bit = $urandom_range(TE_W - 1);
    ->flip_ev;
    #0.01;
    entry_flip[s][flip_way][flip_bit] ^= 1'b1;
    if (two) begin
      flip_bit = (flip_bit + 1 + $urandom_range(TE_W - 2)) % TE_W;
      ->flip_ev;
      #0.01;
      entry_flip[s][flip_way][flip_bit] ^= 1'b1;
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    bit was_on = traffic_on;
    traffic_on = 1'b0;
    while (trk_tag_wr_valid) step();
    run(24);
    traffic_on = was_on;
  endtask

  // Read every set back through the normal read path
  task automatic sweep_all();
    drain();
    sweep_mode = 1'b1;
    sweep_next = 0;
    while (sweep_next < NUM_SETS) step();
    sweep_mode = 1'b0;
    run(4);
  endtask

  // Clear the reference as the sweep will leave the array
  task automatic clear_reference();
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        entry_ref[s][w]  = '0;
        entry_flip[s][w] = '0;
      end
      rs_ref[s]  = reset_rs();
      rs_flip[s] = '0;
    end
    foreach (stage_valid[k]) stage_valid[k] = 1'b0;
    want_valid = 1'b0;
  endtask

  // Release reset and time the sweep, ending just after the edge on which
  // the sweep finishes so that the next step uses its first cycle
  task automatic release_reset();
    int init_cycles = 0;
    rst_n = 1'b1;
    while (1) begin
      @(posedge clk);
      #0.1;
      init_cycles++;
      if (tag_init_done) break;
      if (tag_bank_ok != '0 || tag_trk_wr_ready) fail("bank ok or tracker ready during the sweep");
      if (init_cycles > 4 * ROWS) break;
    end
    if (init_cycles != ROWS)
      fail($sformatf("sweep took %0d cycles, expected %0d", init_cycles, ROWS));
    $display("[tag] sweep done after %0d cycles", init_cycles);
  endtask

  // Reset in the middle of traffic, then use the first cycle after the sweep
  task automatic reset_mid_traffic();
    @(negedge clk);
    #0.3;
    rst_n = 1'b0;
    ing_adm_valid_p0 = 1'b0;
    pipe_tag_wr_valid_p4 = 1'b0;
    repl_rs_wr_valid_p5 = 1'b0;
    trk_tag_wr_valid = 1'b0;
    pipe_tag_rd_valid_p1 = 1'b0;
    clear_reference();
    repeat (3) @(negedge clk);
    release_reset();
    only_bank = $urandom_range(TAG_BANKS - 1);
    burst_left = 1;
    burst_next = $urandom_range(ROWS - 1);
    trk_tag_wr_valid = 1'b1;
    trk_tag_wr_set = SET_W'($urandom_range(NUM_SETS - 1));
    trk_tag_wr_way = WAY_W'(2 * $urandom_range(NUM_WAYS / 2 - 1) + 1);
    trk_tag_wr_entry = random_entry();
    trk_wait = 0;
    step();
    if (burst_left != 0) fail("no lookup was taken in the first cycle after the sweep");
    if (trk_tag_wr_valid) fail("no tracker write was taken in the first cycle after the sweep");
    only_bank = -1;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("[tag] test %s: %0d ways, %0d sets, entry %0d bits", test_name, NUM_WAYS, NUM_SETS,
             TE_W);
    clear_reference();
    rst_n = 1'b0;
    ing_adm_valid_p0 = 1'b0;
    ing_adm_set_p0 = '0;
    pipe_tag_rd_valid_p1 = 1'b0;
    pipe_tag_rd_set_p1 = '0;
    pipe_tag_wr_valid_p4 = 1'b0;
    pipe_tag_wr_set_p4 = '0;
    pipe_tag_wr_way_p4 = '0;
    pipe_tag_wr_entry_p4 = '0;
    repl_rs_wr_valid_p5 = 1'b0;
    repl_rs_wr_set_p5 = '0;
    repl_rs_wr_data_p5 = '0;
    trk_tag_wr_valid = 1'b0;
    trk_tag_wr_set = '0;
    trk_tag_wr_way = '0;
    trk_tag_wr_entry = '0;
    repeat (3) @(negedge clk);
    release_reset();
    sweep_all();
    $display("[tag] swept contents checked, %0d reads", reads);

    case (test_name)
      "init":  ;
      "random": begin
        run(CYCLES);
        sweep_all();
      end
      "reset": begin
        for (int round = 0; round < 6; round++) begin
          run(300 + $urandom_range(300));
          reset_mid_traffic();
          run(200);
          sweep_all();
        end
      end
      "bank": begin
        // Lookups to one bank every cycle, with tracker writes to it
        adm_pct = 100;
        pipe_wr_pct = 100;
        rs_wr_pct = 100;
        trk_pct = 60;
        for (int round = 0; round < 40; round++) begin
          only_bank = round % TAG_BANKS;
          run(32);
          drain();
        end

        // Bursts of 32 lookups to one bank, each offered until taken
        for (int round = 0; round < 16; round++) begin
          int start;
          start = cycle;
          only_bank = round % TAG_BANKS;
          burst_left = 32;
          burst_next = $urandom_range(ROWS - 1);
          while (burst_left > 0) step();
          if (cycle - start > burst_cycles_max) burst_cycles_max = cycle - start;
          drain();
        end
        $display("[tag] 32 lookups to one bank took at most %0d cycles", burst_cycles_max);
        if (burst_cycles_max > 4 * 32) fail("a burst of 32 lookups to one bank took too long");
        if (ok_low_cycles == 0) fail("bank ok never fell under single-bank traffic");
        sweep_all();
      end
      "ecc": begin
        if (ROWS > FLIP_ROWS_MAX)
          fail($sformatf("the ecc test flips bits only in banks of up to %0d rows", FLIP_ROWS_MAX));
        for (int round = 0; round < 60; round++) begin
          run(200);
          drain();
          for (int k = 0; k < 8; k++) inject($urandom_range(NUM_SETS - 1), $urandom_range(1));
        end
        sweep_all();
        if (singles == 0 || doubles == 0) fail("injected errors were not seen on reads");
      end
      "stray_read": begin
        // A P1 read with no admission behind it, which the checker refuses
        run(20);
        drain();
        @(negedge clk);
        pipe_tag_rd_valid_p1 = 1'b1;
        pipe_tag_rd_set_p1   = '0;
        @(negedge clk);
        pipe_tag_rd_valid_p1 = 1'b0;
        run(4);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("[tag] %0d reads, %0d P4 writes, %0d state writes, %0d tracker writes", reads,
             pipe_writes, rs_writes, trk_writes);
    $display(
        "[tag] bank ok low on %0d tries, longest tracker wait %0d, %0d single and %0d double errors read",
        ok_low_cycles, trk_wait_max, singles, doubles);
    if (test_name != "init" && test_name != "stray_read" && (pipe_writes == 0 || rs_writes == 0 || trk_writes == 0))
      fail("a write source never wrote");
    if (trk_wait_max > 64) fail($sformatf("tracker write waited %0d cycles", trk_wait_max));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

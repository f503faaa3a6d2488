// Data array unit testbench

`timescale 1ns / 1ps

module tb_kl_data;

  parameter NUM_SLICES = 1;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 16;
  parameter NUM_CORES = 4;
  parameter CYCLES = 20000;

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  localparam WORDS = 8;
  localparam SERIAL_W = 17;
  localparam TILE_W = 256;
  localparam WAIT_LIMIT = 64;
  localparam BUBBLE_AGE = 8;

  // Scrub reads carry this tracker number, which tracker writes never use,
  // so the write of a scrub correction is told apart from theirs
  localparam SCRUB_TRK = TRK_NUM - 1;

  logic                  clk;
  logic                  rst_n;
  logic                  pipe_dat_rd_valid_p4;
  logic [     SET_W-1:0] pipe_dat_rd_set_p4;
  logic [     WAY_W-1:0] pipe_dat_rd_way_p4;
  logic [    DTAG_W-1:0] pipe_dat_rd_tag_p4;
  logic                  trk_dat_rd_valid;
  logic [     SET_W-1:0] trk_dat_rd_set;
  logic [     WAY_W-1:0] trk_dat_rd_way;
  logic [    DTAG_W-1:0] trk_dat_rd_tag;
  logic                  dat_trk_rd_ready;
  logic                  trk_dat_wr_valid;
  logic [     SET_W-1:0] trk_dat_wr_set;
  logic [     WAY_W-1:0] trk_dat_wr_way;
  logic [     TRK_W-1:0] trk_dat_wr_trk;
  logic [ LINE_BITS-1:0] trk_dat_wr_data;
  logic                  dat_trk_wr_ready;
  logic                  dat_wr_done_valid;
  logic [     TRK_W-1:0] dat_wr_done_trk;
  logic                  trk_mrg_valid;
  logic [     SET_W-1:0] trk_mrg_set;
  logic [     WAY_W-1:0] trk_mrg_way;
  logic [     TRK_W-1:0] trk_mrg_trk;
  logic                  trk_mrg_full;
  logic [LINE_BYTES-1:0] trk_mrg_strb;
  logic [ LINE_BITS-1:0] trk_mrg_data;
  logic                  trk_mrg_atomic;
  logic [      AT_W-1:0] trk_mrg_at;
  logic                  trk_mrg_dirty;
  logic                  dat_mrg_ready;
  logic                  dat_mrg_done_valid;
  logic [     TRK_W-1:0] dat_mrg_done_trk;
  logic                  dat_mrg_done_wrote;
  logic                  dat_mrg_done_refetch;
  logic                  dat_mrg_done_at_err;
  logic [ AT_OPND_W-1:0] dat_mrg_done_old;
  logic                  dat_pre_valid_d3;
  logic [    DTAG_W-1:0] dat_pre_tag_d3;
  logic                  dat_rsp_valid_d4;
  logic [    DTAG_W-1:0] dat_rsp_tag_d4;
  logic [ LINE_BITS-1:0] dat_rsp_data_d4;
  logic                  dat_rsp_ue_d4;
  logic                  dat_rsp_ce_d4;
  logic                  dat_bubble_req;
  logic                  dat_err_valid;
  logic [ERR_TYPE_W-1:0] dat_err_type;
  logic [     SET_W-1:0] dat_err_set;
  logic [     WAY_W-1:0] dat_err_way;
  logic [ ERR_SYN_W-1:0] dat_err_syn;

  kl_data #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pipe_dat_rd_valid_p4(pipe_dat_rd_valid_p4),
      .pipe_dat_rd_set_p4  (pipe_dat_rd_set_p4),
      .pipe_dat_rd_way_p4  (pipe_dat_rd_way_p4),
      .pipe_dat_rd_tag_p4  (pipe_dat_rd_tag_p4),
      .trk_dat_rd_valid    (trk_dat_rd_valid),
      .trk_dat_rd_set      (trk_dat_rd_set),
      .trk_dat_rd_way      (trk_dat_rd_way),
      .trk_dat_rd_tag      (trk_dat_rd_tag),
      .dat_trk_rd_ready    (dat_trk_rd_ready),
      .trk_dat_wr_valid    (trk_dat_wr_valid),
      .trk_dat_wr_set      (trk_dat_wr_set),
      .trk_dat_wr_way      (trk_dat_wr_way),
      .trk_dat_wr_trk      (trk_dat_wr_trk),
      .trk_dat_wr_data     (trk_dat_wr_data),
      .dat_trk_wr_ready    (dat_trk_wr_ready),
      .dat_wr_done_valid   (dat_wr_done_valid),
      .dat_wr_done_trk     (dat_wr_done_trk),
      .trk_mrg_valid       (trk_mrg_valid),
      .trk_mrg_set         (trk_mrg_set),
      .trk_mrg_way         (trk_mrg_way),
      .trk_mrg_trk         (trk_mrg_trk),
      .trk_mrg_full        (trk_mrg_full),
      .trk_mrg_strb        (trk_mrg_strb),
      .trk_mrg_data        (trk_mrg_data),
      .trk_mrg_atomic      (trk_mrg_atomic),
      .trk_mrg_at          (trk_mrg_at),
      .trk_mrg_dirty       (trk_mrg_dirty),
      .dat_mrg_ready       (dat_mrg_ready),
      .dat_mrg_done_valid  (dat_mrg_done_valid),
      .dat_mrg_done_trk    (dat_mrg_done_trk),
      .dat_mrg_done_wrote  (dat_mrg_done_wrote),
      .dat_mrg_done_refetch(dat_mrg_done_refetch),
      .dat_mrg_done_at_err (dat_mrg_done_at_err),
      .dat_mrg_done_old    (dat_mrg_done_old),
      .dat_pre_valid_d3    (dat_pre_valid_d3),
      .dat_pre_tag_d3      (dat_pre_tag_d3),
      .dat_rsp_valid_d4    (dat_rsp_valid_d4),
      .dat_rsp_tag_d4      (dat_rsp_tag_d4),
      .dat_rsp_data_d4     (dat_rsp_data_d4),
      .dat_rsp_ue_d4       (dat_rsp_ue_d4),
      .dat_rsp_ce_d4       (dat_rsp_ce_d4),
      .dat_bubble_req      (dat_bubble_req),
      .dat_err_valid       (dat_err_valid),
      .dat_err_type        (dat_err_type),
      .dat_err_set         (dat_err_set),
      .dat_err_way         (dat_err_way),
      .dat_err_syn         (dat_err_syn)
  );

  // SECDED (72,64) code of the library, used to predict syndromes
  function automatic logic [6:0] hamming(logic [63:0] data);
    /* verilator no_inline_task */
    logic [6:0] ham;
    int pos;
    ham = '0;
    pos = 3;
    for (int i = 0; i < 64; i++) begin
      if ((pos & (pos - 1)) == 0) pos++;
      if (data[i]) ham ^= 7'(pos);
      pos++;
    end
    return ham;
  endfunction

  function automatic logic [71:0] encode(logic [63:0] data);
    /* verilator no_inline_task */
    logic [6:0] ham;
    ham = hamming(data);
    return {^{data, ham}, ham, data};
  endfunction

  function automatic logic [7:0] syndrome(logic [71:0] word);
    /* verilator no_inline_task */
    return {^word, hamming(word[63:0]) ^ word[70:64]};
  endfunction

  // A read waiting for its D4 response
  typedef struct {
    bit pipe;
    bit scrub;
    int set;
    int way;
    int issue_cycle;
    bit known;
    logic [LINE_BITS-1:0] data;
    logic [WORDS-1:0] single;
    logic [WORDS-1:0] double;
    logic [WORDS*8-1:0] syn;
  } read_t;

  typedef struct {
    int trk;
    int set;
    int way;
    int cycle;
    logic [LINE_BITS-1:0] data;
  } write_t;

  string test_name;

  // Array contents in acceptance order and in the order writes are done
  logic [LINE_BITS-1:0] line_taken[NUM_SETS][NUM_WAYS];
  logic [LINE_BITS-1:0] line_done[NUM_SETS][NUM_WAYS];
  logic [71:0] flip_mask[NUM_SETS][NUM_WAYS][WORDS];
  int writes_queued[NUM_SETS][NUM_WAYS];

  // A write reported done reaches the macro model at the next clock edge,
  // so a directed bit flip waits a few cycles after the last write of its way
  int last_write[NUM_SETS][NUM_WAYS];

  read_t reads[int];
  write_t writes[$];
  int pipe_at[int];
  int pipe_set[int];
  int pipe_way[int];
  int pipe_serial[int];
  int pending_d0[$];
  int pending_d1[$];
  int serial = 0;
  int next_trk = 0;
  int cycle = 0;
  int errors = 0;
  int pipe_reads = 0;
  int trk_reads = 0;
  int trk_writes = 0;
  int responses = 0;
  int bubbles = 0;
  int ce_seen = 0;
  int ue_seen = 0;
  int wait_max = 0;
  int wait_age = 0;
  int rd_wait = 0;
  int wr_wait = 0;
  int pipe_pct = 40;
  int trk_rd_pct = 30;
  int trk_wr_pct = 30;
  int set_pool = NUM_SETS;
  bit traffic_on = 1'b1;
  bit filling = 1'b0;
  int fill_next = 0;
  int resets = 0;

  // Merge writes: one in flight, on a way nothing else touches meanwhile
  int mrg_pct = 0;
  bit mrg_pending = 1'b0;
  int mrg_set;
  int mrg_way;
  int mrg_trk = 0;
  int mrg_wait = 0;
  int merges = 0;
  int merges_partial = 0;
  int poisoned = 0;
  int cleaned = 0;
  int mrg_err_events = 0;
  logic [LINE_BYTES-1:0] mrg_strb;
  logic [LINE_BITS-1:0] mrg_data;

  // Atomics and the dirty bit of merged lines. A directed error may be put
  // into the line of a merge just before it is offered.
  int at_pct = 0;
  int dirty_pct = 100;
  int target_ue_pct = 0;
  bit mrg_atomic;
  bit mrg_dirty;
  logic [AT_W-1:0] mrg_at;
  int atomics = 0;
  int at_wrote = 0;
  int at_cas_miss = 0;
  int at_errors = 0;
  int at_other_ue = 0;
  int refetch_atomic = 0;
  int refetch_stash = 0;
  int at_funcs[16];

  // Shortest cycles from acceptance to done, by outcome
  int mrg_accept_cycle;
  int lat_min[string];

  // Scrub reads: one at a time, on a way that nothing else touches until
  // its response, and its correction if one is due, are done
  int scrub_pct = 0;
  bit scrub_busy = 1'b0;
  bit fix_due = 1'b0;
  int scrub_set;
  int scrub_way;
  int fix_wait = 0;
  int scrubs = 0;
  int fixes = 0;
  int scrub_ue = 0;

  // Read outcomes by source, and merges by what they found in the old line
  localparam READ_HIT = 0;
  localparam READ_TRACKER = 1;
  localparam READ_SCRUB = 2;
  localparam OLD_CLEAN = 0;
  localparam OLD_CORRECTED = 1;
  localparam OLD_POISONED = 2;
  localparam OLD_OVERWRITTEN = 3;

  covergroup cg_read with function sample (int source, bit ce, bit ue);
    cp_source: coverpoint source {
      bins hit = {READ_HIT}; bins tracker = {READ_TRACKER}; bins scrub = {READ_SCRUB};
    }
    cp_outcome: coverpoint {
      ue, ce
    } {
      bins clean = {2'b00}; bins corrected = {2'b01}; bins uncorrectable = {2'b10, 2'b11};
    }
    cx_source_outcome: cross cp_source, cp_outcome;
  endgroup

  covergroup cg_merge with function sample (bit whole, int found);
    cp_kind: coverpoint whole {bins partial = {0}; bins whole = {1};}
    cp_old: coverpoint found {
      bins clean = {OLD_CLEAN};
      bins corrected = {OLD_CORRECTED};
      bins poisoned = {OLD_POISONED};
      bins overwritten = {OLD_OVERWRITTEN};
    }
  endgroup

  localparam AT_WROTE = 0;
  localparam AT_KEPT = 1;
  localparam AT_TARGET_UE = 2;
  localparam AT_REFETCH = 3;

  covergroup cg_atomic with function sample (int func, int size, bit dirty, int outcome);
    cp_func: coverpoint func {bins op[] = {[0 : 9]};}
    cp_size: coverpoint size {bins size[] = {[0 : 3]};}
    cp_dirty: coverpoint dirty;
    cp_outcome: coverpoint outcome {
      bins wrote = {AT_WROTE};
      bins kept = {AT_KEPT};
      bins target_ue = {AT_TARGET_UE};
      bins refetch = {AT_REFETCH};
    }
    cx_func_size: cross cp_func, cp_size;
  endgroup

  cg_read read_cov = new;
  cg_merge merge_cov = new;
  cg_atomic atomic_cov = new;

  // Bit flips in the macro model, one tile at a time
  event flip_ev;
  int flip_bank;
  int flip_addr;
  int flip_bit;

  genvar gb;
  genvar gc;
  generate
    for (gb = 0; gb < DATA_BANKS; gb++) begin : g_flip_bank
      for (gc = 0; gc < 3; gc++) begin : g_flip_col
        always @(flip_ev) begin
          if (flip_bank == gb && flip_bit / TILE_W == gc) begin
            dut.g_bank[gb].u_ram.g_macro.g_row[0].g_col[gc].u_tile.g_256x256.u_macro.mem[flip_addr][flip_bit%TILE_W] ^= 1'b1;
          end
        end
      end
    end
  endgenerate

  initial clk = 1'b0;
  always #1 clk = ~clk;

  `include "kl_atom_model.svh"

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $error("[data] cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [LINE_BITS-1:0] random_line();
    logic [LINE_BITS-1:0] value;
    for (int i = 0; i < LINE_BITS; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [DTAG_W-1:0] make_tag(int number, bit pipe);
    logic [DTAG_W-1:0] tag = '0;
    tag[DT_KIND_LSB+:DK_W] = pipe ? DK_CORE : ($urandom_range(1) ? DK_EVB : DK_TRK);
    tag[DT_TRK_LSB+:SERIAL_W] = SERIAL_W'(number);
    tag[DT_HIT_BIT] = pipe;
    return tag;
  endfunction

  // Expected response of a line whose stored words may carry flips
  function automatic read_t expect_line(int s, int w, logic [LINE_BITS-1:0] data, bit fresh);
    read_t item;
    item.set = s;
    item.way = w;
    item.known = 1'b1;
    item.data = data;
    item.single = '0;
    item.double = '0;
    item.syn = '0;
    for (int k = 0; k < WORDS; k++) begin
      logic [71:0] flip = fresh ? '0 : flip_mask[s][w][k];
      logic [71:0] stored = encode(data[k*64+:64]) ^ flip;
      int flips = $countones(flip);
      item.syn[k*8+:8] = syndrome(stored);
      if (flips == 1) item.single[k] = 1'b1;
      if (flips == 2) item.double[k] = 1'b1;
    end
    return item;
  endfunction

  function automatic int pick_set();
    return $urandom_range(set_pool - 1) * (NUM_SETS / set_pool);
  endfunction

  // Check a D4 response against what its read should have seen
  task automatic check_response();
    int number;
    read_t item;
    logic [LINE_BITS-1:0] mask;
    int first;
    if (!dat_rsp_valid_d4) return;
    responses++;
    number = dat_rsp_tag_d4[DT_TRK_LSB+:SERIAL_W];
    if (!reads.exists(number)) begin
      fail($sformatf("response with unknown tag %h", dat_rsp_tag_d4));
      return;
    end
    item = reads[number];
    reads.delete(number);
    if (item.pipe && cycle - item.issue_cycle != 5)
      fail($sformatf("hit read answered after %0d cycles, expected 5", cycle - item.issue_cycle));
    if (!item.pipe && cycle - item.issue_cycle > wait_max) wait_max = cycle - item.issue_cycle;
    if (!item.known) begin
      fail("response before its read reached the array");
      return;
    end
    mask = '1;
    for (int k = 0; k < WORDS; k++) if (item.double[k]) mask[k*64+:64] = '0;
    if ((dat_rsp_data_d4 & mask) !== (item.data & mask))
      fail($sformatf(
           "set %0d way %0d line differs (%s read)",
           item.set,
           item.way,
           item.pipe ? "hit" : "tracker"
           ));
    if (dat_rsp_ce_d4 !== (item.single != 0) || dat_rsp_ue_d4 !== (item.double != 0))
      fail($sformatf(
           "set %0d way %0d flags ce %0b ue %0b, expected %0b %0b",
           item.set,
           item.way,
           dat_rsp_ce_d4,
           dat_rsp_ue_d4,
           item.single != 0,
           item.double != 0
           ));
    if (dat_rsp_ce_d4) ce_seen++;
    if (dat_rsp_ue_d4) ue_seen++;
    read_cov.sample(item.pipe ? READ_HIT : item.scrub ? READ_SCRUB : READ_TRACKER, dat_rsp_ce_d4,
                    dat_rsp_ue_d4);

    // A scrub read with single-bit errors alone writes its line back
    if (item.scrub) begin
      scrubs++;
      if (item.double != 0) scrub_ue++;
      if (item.single != 0 && item.double == 0) begin
        fix_due  = 1'b1;
        fix_wait = 0;
      end else begin
        scrub_busy = 1'b0;
      end
    end

    // Error event with the syndrome of the first failing word of its kind
    if (dat_err_valid !== ((item.single | item.double) != 0)) begin
      fail("error event does not match the flags");
    end else if (dat_err_valid) begin
      first = -1;
      for (int k = WORDS - 1; k >= 0; k--) begin
        if ((item.double != 0) ? item.double[k] : item.single[k]) first = k;
      end
      if (dat_err_type != ((item.double != 0) ? ERR_DATA_UE : ERR_DATA_CE) ||
          dat_err_set != item.set || dat_err_way != item.way ||
          dat_err_syn != item.syn[first*8+:8])
        fail($sformatf(
             "error event type %0d set %0d way %0d syndrome %h, expected set %0d way %0d word %0d syndrome %h",
             dat_err_type,
             dat_err_set,
             dat_err_way,
             dat_err_syn,
             item.set,
             item.way,
             first,
             item.syn[first*8+:8]
             ));
    end
  endtask

  // A merge may start on a way with no write queued, no read in flight and
  // no hit read planned
  function automatic bit way_quiet(int s, int w);
    if (writes_queued[s][w] != 0 || scrub_blocks(s, w)) return 1'b0;
    if (trk_dat_rd_valid && trk_dat_rd_set == s && trk_dat_rd_way == w) return 1'b0;
    foreach (reads[n]) if (reads[n].set == s && reads[n].way == w) return 1'b0;
    foreach (pipe_at[c]) if (pipe_set[c] == s && pipe_way[c] == w) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit mrg_blocks(int s, int w);
    return (mrg_pending || trk_mrg_valid) && mrg_set == s && mrg_way == w;
  endfunction

  function automatic bit scrub_blocks(int s, int w);
    return scrub_busy && scrub_set == s && scrub_way == w;
  endfunction

  function automatic logic [LINE_BYTES-1:0] random_strb();
    logic [LINE_BYTES-1:0] strb;
    case ($urandom_range(
        3
    ))
      0: strb = '1;
      1: strb = {$urandom(), $urandom()};
      2: for (int k = 0; k < WORDS; k++) strb[k*8+:8] = $urandom_range(1) ? 8'hff : 8'h00;
      default: strb = 64'h1 << $urandom_range(63);
    endcase
    return strb;
  endfunction

  // The merged line as the array must hold it, with poisoned words marked
  // as two flipped check bits
  task automatic merge_done();
    int found = OLD_CLEAN;
    bit any_double = 1'b0;
    for (int k = 0; k < WORDS; k++)
      if ($countones(flip_mask[mrg_set][mrg_way][k]) == 2) any_double = 1'b1;

    // A read of a clean line with an uncorrectable word writes nothing
    if (any_double && !mrg_dirty && (mrg_atomic || mrg_strb != '1)) begin
      if (!dat_mrg_done_refetch || dat_mrg_done_wrote || dat_mrg_done_at_err)
        fail($sformatf(
             "clean line with an uncorrectable word: wrote %0b refetch %0b error %0b, expected refetch",
             dat_mrg_done_wrote,
             dat_mrg_done_refetch,
             dat_mrg_done_at_err
             ));
      if (mrg_atomic) begin
        refetch_atomic++;
        atomic_cov.sample(mrg_at[AT_FUNC_LSB+:AT_FUNC_W], mrg_at[AT_SIZE_LSB+:AT_SIZE_W], mrg_dirty,
                          AT_REFETCH);
      end else begin
        refetch_stash++;
      end
      mrg_pending = 1'b0;
      merges++;
      return;
    end
    if (dat_mrg_done_refetch)
      fail("refetch reported without an uncorrectable word in a clean line");
    if (mrg_atomic) begin
      atomic_done();
      return;
    end
    if (!dat_mrg_done_wrote || dat_mrg_done_at_err) fail("device merge not reported as written");
    for (int k = 0; k < WORDS; k++) begin
      logic [71:0] stored = encode(
          line_done[mrg_set][mrg_way][k*64+:64]
      ) ^ flip_mask[mrg_set][mrg_way][k];
      int flips = $countones(flip_mask[mrg_set][mrg_way][k]);
      logic [63:0] old = (flips == 2) ? stored[63:0] : line_done[mrg_set][mrg_way][k*64+:64];
      logic [63:0] word;
      bit covered = &mrg_strb[k*8+:8];
      for (int b = 0; b < 8; b++)
      word[b*8+:8] = mrg_strb[k*8+b] ? mrg_data[k*64+b*8+:8] : old[b*8+:8];
      line_done[mrg_set][mrg_way][k*64+:64] = word;
      if (flips == 2 && !covered) begin
        flip_mask[mrg_set][mrg_way][k] = 72'h3 << 64;
        poisoned++;
        found = OLD_POISONED;
      end else begin
        if (flips != 0) cleaned++;
        if (flips == 2 && found != OLD_POISONED) found = OLD_OVERWRITTEN;
        if (flips == 1 && found == OLD_CLEAN) found = OLD_CORRECTED;
        flip_mask[mrg_set][mrg_way][k] = '0;
      end
    end
    merge_cov.sample(&mrg_strb, found);
    line_taken[mrg_set][mrg_way] = line_done[mrg_set][mrg_way];
    mrg_pending = 1'b0;
    merges++;
  endtask

  // An atomic on a line whose uncorrectable words, if any, are dirty data
  task automatic atomic_done();
    int target = mrg_at[AT_OFFSET_LSB+3+:3];
    logic [63:0] word = line_done[mrg_set][mrg_way][target*64+:64];
    logic [63:0] new_word;
    logic [63:0] old;
    bit write;
    int outcome;
    bit other_ue = 1'b0;
    atomics++;
    if ($countones(flip_mask[mrg_set][mrg_way][target]) == 2) begin
      if (!dat_mrg_done_at_err || dat_mrg_done_wrote || dat_mrg_done_old != '0)
        fail($sformatf(
             "atomic on an uncorrectable word: wrote %0b error %0b old %h, expected the error alone",
             dat_mrg_done_wrote,
             dat_mrg_done_at_err,
             dat_mrg_done_old
             ));
      at_errors++;
      outcome = AT_TARGET_UE;
    end else begin
      atom_model(word, mrg_at[AT_FUNC_LSB+:AT_FUNC_W], mrg_at[AT_SIZE_LSB+:AT_SIZE_W],
                 mrg_at[AT_OFFSET_LSB+:3], mrg_at[AT_OPND_LSB+:64], mrg_at[AT_CMP_LSB+:64],
                 new_word, old, write);
      if (dat_mrg_done_at_err || dat_mrg_done_wrote !== write || dat_mrg_done_old !== old)
        fail($sformatf(
             "atomic func %0d size %0d offset %0d: wrote %0b error %0b old %h, expected %0b 0 %h",
             mrg_at[AT_FUNC_LSB+:AT_FUNC_W],
             mrg_at[AT_SIZE_LSB+:AT_SIZE_W],
             mrg_at[AT_OFFSET_LSB+:AT_OFFSET_W],
             dat_mrg_done_wrote,
             dat_mrg_done_at_err,
             dat_mrg_done_old,
             write,
             old
             ));
      if (write) begin
        // Other uncorrectable words go back poisoned, the rest corrected
        line_done[mrg_set][mrg_way][target*64+:64] = new_word;
        for (int k = 0; k < WORDS; k++) begin
          if ($countones(flip_mask[mrg_set][mrg_way][k]) == 2) begin
            logic [71:0] stored = encode(
                line_done[mrg_set][mrg_way][k*64+:64]
            ) ^ flip_mask[mrg_set][mrg_way][k];
            line_done[mrg_set][mrg_way][k*64+:64] = stored[63:0];
            flip_mask[mrg_set][mrg_way][k] = 72'h3 << 64;
            other_ue = 1'b1;
            poisoned++;
          end else begin
            flip_mask[mrg_set][mrg_way][k] = '0;
          end
        end
        if (other_ue) at_other_ue++;
        at_wrote++;
        outcome = AT_WROTE;
      end else begin
        at_cas_miss++;
        outcome = AT_KEPT;
      end
    end
    at_funcs[mrg_at[AT_FUNC_LSB+:AT_FUNC_W]]++;
    atomic_cov.sample(mrg_at[AT_FUNC_LSB+:AT_FUNC_W], mrg_at[AT_SIZE_LSB+:AT_SIZE_W], mrg_dirty,
                      outcome);
    line_taken[mrg_set][mrg_way] = line_done[mrg_set][mrg_way];
    mrg_pending = 1'b0;
    merges++;
  endtask

  // Flip two bits of one word of a line resting in the array
  task automatic inject_double(int s, int w, int k);
    int first = $urandom_range(71);
    int second = (first + 1 + $urandom_range(70)) % 72;
    if (flip_mask[s][w][k] != '0) return;
    flip_bank = s % DATA_BANKS;
    flip_addr = (s / DATA_BANKS) * NUM_WAYS + w;
    flip_bit  = k * 72 + first;
    ->flip_ev;
    #0.01;
    flip_bit = k * 72 + second;
    ->flip_ev;
    #0.01;
    flip_mask[s][w][k][first]  = 1'b1;
    flip_mask[s][w][k][second] = 1'b1;
  endtask

  // Offer an atomic on a quiet line, with a compare value that matches half the time
  task automatic offer_atomic(int s, int w);
    logic [ 1:0] size = 2'($urandom());
    logic [ 5:0] offset = 6'($urandom_range(64 / (1 << size) - 1) << size);
    logic [63:0] word = line_done[s][w][offset[5:3]*64+:64];
    logic [63:0] compare = {$urandom(), $urandom()};
    if ($urandom_range(1)) compare = word >> (8 * offset[2:0]);
    mrg_at = '0;
    mrg_at[AT_OPND_LSB+:64] = {$urandom(), $urandom()};
    mrg_at[AT_CMP_LSB+:64] = compare;
    mrg_at[AT_FUNC_LSB+:AT_FUNC_W] = 4'($urandom_range(AT_FUNC_LAST));
    mrg_at[AT_SIZE_LSB+:AT_SIZE_W] = size;
    mrg_at[AT_OFFSET_LSB+:AT_OFFSET_W] = offset;
    trk_mrg_at = mrg_at;
  endtask

  // One cycle of stimulus and checking
  task automatic step();
    bit rd_take;
    bit wr_take;
    int s;
    int w;

    @(negedge clk);
    cycle++;

    // Writes done last cycle edge are in the array from now on. A scrub
    // correction goes ahead of every tracker write queued behind it.
    if (dat_wr_done_valid && fix_due) begin
      if (dat_wr_done_trk != TRK_W'(SCRUB_TRK)) begin
        fail($sformatf("write of tracker %0d done ahead of a scrub correction", dat_wr_done_trk));
      end else begin
        for (int k = 0; k < WORDS; k++) flip_mask[scrub_set][scrub_way][k] = '0;
        last_write[scrub_set][scrub_way] = cycle;
        fix_due = 1'b0;
        scrub_busy = 1'b0;
        fixes++;
      end
    end else if (dat_wr_done_valid) begin
      if (writes.size() == 0 || writes[0].trk != dat_wr_done_trk) begin
        fail($sformatf("write of tracker %0d done out of order", dat_wr_done_trk));
      end else begin
        line_done[writes[0].set][writes[0].way]  = writes[0].data;
        last_write[writes[0].set][writes[0].way] = cycle;
        writes_queued[writes[0].set][writes[0].way]--;
        for (int k = 0; k < WORDS; k++) flip_mask[writes[0].set][writes[0].way][k] = '0;
        void'(writes.pop_front());
      end
    end

    // Hit reads issued two cycles ago read the array now, after their D0
    // register
    while (pending_d1.size() > 0) begin
      int number = pending_d1.pop_front();
      read_t item = reads[number];
      read_t seen = expect_line(item.set, item.way, line_done[item.set][item.way], 1'b0);
      item.known = 1'b1;
      item.data = seen.data;
      item.single = seen.single;
      item.double = seen.double;
      item.syn = seen.syn;
      reads[number] = item;
    end
    pending_d1 = pending_d0;
    pending_d0.delete();

    // A merge is done once its write reaches the array
    if (dat_mrg_done_valid) begin
      string kind = !mrg_atomic ? (&mrg_strb ? "whole line" : "partial line") :
          dat_mrg_done_at_err ? "atomic error" : dat_mrg_done_wrote ? "atomic written" :
          "atomic kept";
      if (dat_mrg_done_refetch) kind = "refetch";
      if (!lat_min.exists(kind) || cycle - mrg_accept_cycle < lat_min[kind])
        lat_min[kind] = cycle - mrg_accept_cycle;
      last_write[mrg_set][mrg_way] = cycle;
      if (!mrg_pending || trk_mrg_valid || dat_mrg_done_trk != TRK_W'(mrg_trk))
        fail($sformatf("merge of tracker %0d done unexpectedly", dat_mrg_done_trk));
      else merge_done();
    end
    if (dat_err_valid && !dat_rsp_valid_d4) mrg_err_events++;
    if (mrg_pending) mrg_wait++;
    if (mrg_wait > WAIT_LIMIT) begin
      fail("merge starved");
      mrg_wait = 0;
    end
    if (fix_due) fix_wait++;
    if (fix_wait > WAIT_LIMIT) begin
      fail("scrub correction never written");
      fix_wait = 0;
    end

    check_response();
    if (dat_pre_valid_d3 && !reads.exists(dat_pre_tag_d3[DT_TRK_LSB+:SERIAL_W]))
      fail("announcement with unknown tag");

    // Hit read at P4 unless ingress left this slot empty
    pipe_dat_rd_valid_p4 = 1'b0;
    if (pipe_at.exists(cycle)) begin
      int number = serial++;
      read_t item;
      item.pipe = 1'b1;
      item.scrub = 1'b0;
      item.set = pipe_set[cycle];
      item.way = pipe_way[cycle];
      item.issue_cycle = cycle;
      item.known = 1'b0;
      reads[number] = item;
      pending_d0.push_back(number);
      pipe_dat_rd_valid_p4 = 1'b1;
      pipe_dat_rd_set_p4   = SET_W'(item.set);
      pipe_dat_rd_way_p4   = WAY_W'(item.way);
      pipe_dat_rd_tag_p4   = make_tag(number, 1'b1);
      pipe_reads++;
      pipe_at.delete(cycle);
    end
    if (dat_bubble_req) begin
      bubbles++;
      if (wait_age < BUBBLE_AGE)
        fail($sformatf("empty slot asked while the oldest request had waited %0d cycles", wait_age
             ));
    end else if (traffic_on && !filling && $urandom_range(99) < pipe_pct) begin
      pipe_at[cycle+4]  = 1;
      pipe_set[cycle+4] = pick_set();
      pipe_way[cycle+4] = $urandom_range(NUM_WAYS - 1);
      if (mrg_blocks(pipe_set[cycle+4], pipe_way[cycle+4])) begin
        pipe_at.delete(cycle + 4);
        pipe_set.delete(cycle + 4);
        pipe_way.delete(cycle + 4);
      end
    end

    // Tracker read and write, each held until taken
    if (!trk_dat_rd_valid && traffic_on && !filling && $urandom_range(99) < trk_rd_pct) begin
      trk_dat_rd_valid = 1'b1;
      trk_dat_rd_set   = SET_W'(pick_set());
      trk_dat_rd_way   = WAY_W'($urandom_range(NUM_WAYS - 1));
      trk_dat_rd_tag   = make_tag(serial, 1'b0);
      serial++;
      rd_wait = 0;
      if (mrg_blocks(
              trk_dat_rd_set, trk_dat_rd_way
          ) || scrub_blocks(
              trk_dat_rd_set, trk_dat_rd_way
          ))
        trk_dat_rd_valid = 1'b0;
      else if (!scrub_busy && $urandom_range(
              99
          ) < scrub_pct && writes_queued[trk_dat_rd_set][trk_dat_rd_way] == 0 &&
              !(trk_dat_wr_valid && trk_dat_wr_set == trk_dat_rd_set &&
                trk_dat_wr_way == trk_dat_rd_way))
        start_scrub();
    end
    if (!trk_dat_wr_valid && (filling ? fill_next < NUM_SETS * NUM_WAYS :
                                        traffic_on && $urandom_range(
            99
        ) < trk_wr_pct)) begin
      if (filling) begin
        s = fill_next / NUM_WAYS;
        w = fill_next % NUM_WAYS;
        fill_next++;
      end else begin
        s = pick_set();
        w = $urandom_range(NUM_WAYS - 1);
      end
      trk_dat_wr_valid = 1'b1;
      trk_dat_wr_set = SET_W'(s);
      trk_dat_wr_way = WAY_W'(w);
      trk_dat_wr_trk = TRK_W'(next_trk);
      trk_dat_wr_data = random_line();
      next_trk = (next_trk + 1) % SCRUB_TRK;
      wr_wait = 0;
      if (mrg_blocks(s, w) || scrub_blocks(s, w)) begin
        trk_dat_wr_valid = 1'b0;
        if (filling) fill_next--;
      end
    end

    // Merge of a random line under random strobes
    if (!trk_mrg_valid && !mrg_pending && traffic_on && !filling && $urandom_range(
            99
        ) < mrg_pct) begin
      s = pick_set();
      w = $urandom_range(NUM_WAYS - 1);
      if (way_quiet(
              s, w
          ) && !(trk_dat_wr_valid && trk_dat_wr_set == s && trk_dat_wr_way == w)) begin
        mrg_set = s;
        mrg_way = w;
        mrg_trk = (mrg_trk + 1) % TRK_NUM;
        mrg_strb = random_strb();
        mrg_data = random_line();
        mrg_atomic = $urandom_range(99) < at_pct;
        mrg_dirty = $urandom_range(99) < dirty_pct;
        trk_mrg_valid = 1'b1;
        trk_mrg_set = SET_W'(s);
        trk_mrg_way = WAY_W'(w);
        trk_mrg_trk = TRK_W'(mrg_trk);
        trk_mrg_strb = mrg_strb;
        trk_mrg_full = &mrg_strb;
        trk_mrg_data = mrg_data;
        trk_mrg_atomic = mrg_atomic;
        trk_mrg_dirty = mrg_dirty;
        trk_mrg_at = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
        if (mrg_atomic) begin
          // Strobes, data and the whole-line flag must be ignored
          offer_atomic(s, w);
          trk_mrg_full = $urandom_range(1);
          mrg_strb = '0;
        end else if (mrg_strb != '1) begin
          merges_partial++;
        end
        if ($urandom_range(99) < target_ue_pct && cycle - last_write[s][w] > 2) begin
          int k = (mrg_atomic && $urandom_range(
              1
          )) ? mrg_at[AT_OFFSET_LSB+3+:3] : $urandom_range(
              WORDS - 1
          );
          inject_double(s, w, k);
        end
      end
    end
    if (trk_mrg_valid && dat_mrg_ready) begin
      mrg_accept_cycle = cycle;
      mrg_pending = 1'b1;
      mrg_wait = 0;
    end
    rd_take = trk_dat_rd_valid && dat_trk_rd_ready;
    wr_take = trk_dat_wr_valid && dat_trk_wr_ready;

    // A tracker read sees every tracker write taken before it
    if (rd_take) begin
      int number = trk_dat_rd_tag[DT_TRK_LSB+:SERIAL_W];
      // A write taken before this read lands first and clears any flip
      read_t item = expect_line(
          trk_dat_rd_set,
          trk_dat_rd_way,
          line_taken[trk_dat_rd_set][trk_dat_rd_way],
          writes_queued[trk_dat_rd_set][trk_dat_rd_way] != 0
      );
      item.pipe = 1'b0;
      item.scrub = trk_dat_rd_tag[DT_KIND_LSB+:DK_W] == DK_SCRUB;
      item.issue_cycle = cycle;
      reads[number] = item;
      trk_reads++;
    end
    if (wr_take) begin
      write_t item = '{
          trk: trk_dat_wr_trk,
          set: trk_dat_wr_set,
          way: trk_dat_wr_way,
          cycle: cycle,
          data: trk_dat_wr_data
      };
      writes.push_back(item);
      line_taken[trk_dat_wr_set][trk_dat_wr_way] = trk_dat_wr_data;
      writes_queued[trk_dat_wr_set][trk_dat_wr_way]++;
      trk_writes++;
    end
    if (trk_dat_rd_valid) rd_wait++;
    if (trk_dat_wr_valid) wr_wait++;
    if (rd_wait > WAIT_LIMIT || wr_wait > WAIT_LIMIT) fail("tracker request starved");

    wait_age = oldest_wait();
    @(posedge clk);
    #0.1;
    if (rd_take) trk_dat_rd_valid = 1'b0;
    if (wr_take) trk_dat_wr_valid = 1'b0;
    if (mrg_pending) trk_mrg_valid = 1'b0;
  endtask

  // Age of the oldest tracker request or merge the array holds. An empty
  // slot is asked for only after a queue head or the merge has waited the
  // starvation limit, so anything younger than that is a fault.
  function automatic int oldest_wait();
    int age = 0;
    foreach (reads[n])
    if (!reads[n].pipe && cycle - reads[n].issue_cycle > age) age = cycle - reads[n].issue_cycle;
    foreach (writes[i]) if (cycle - writes[i].cycle > age) age = cycle - writes[i].cycle;
    if (mrg_pending && mrg_wait > age) age = mrg_wait;
    return age;
  endfunction

  // Turn the tracker read just offered into a scrub read of its way
  task automatic start_scrub();
    int number = serial | SCRUB_TRK;
    serial = number + 1;
    trk_dat_rd_tag = make_tag(number, 1'b0);
    trk_dat_rd_tag[DT_KIND_LSB+:DK_W] = DK_SCRUB;
    scrub_busy = 1'b1;
    scrub_set = trk_dat_rd_set;
    scrub_way = trk_dat_rd_way;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Reset in the middle of traffic. Requests in flight are lost, the
  // array keeps what was written, and the first cycle after reset is used.
  task automatic reset_mid_traffic();
    int s;
    rst_n = 1'b0;
    pipe_dat_rd_valid_p4 = 1'b0;
    trk_dat_rd_valid = 1'b0;
    trk_dat_wr_valid = 1'b0;
    trk_mrg_valid = 1'b0;
    mrg_pending = 1'b0;
    scrub_busy = 1'b0;
    fix_due = 1'b0;
    reads.delete();
    pending_d0.delete();
    pending_d1.delete();
    pipe_at.delete();
    writes.delete();
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        line_taken[s][w] = line_done[s][w];
        writes_queued[s][w] = 0;
      end
    end
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    resets++;

    // Hit read, tracker read and tracker write in the first cycle
    s = pick_set();
    pipe_at[cycle+1] = 1;
    pipe_set[cycle+1] = s;
    pipe_way[cycle+1] = $urandom_range(NUM_WAYS - 1);
    trk_dat_rd_valid = 1'b1;
    trk_dat_rd_set = SET_W'((s + 1) % NUM_SETS);
    trk_dat_rd_way = WAY_W'($urandom_range(NUM_WAYS - 1));
    trk_dat_rd_tag = make_tag(serial, 1'b0);
    serial++;
    trk_dat_wr_valid = 1'b1;
    trk_dat_wr_set = SET_W'((s + 2) % NUM_SETS);
    trk_dat_wr_way = WAY_W'($urandom_range(NUM_WAYS - 1));
    trk_dat_wr_trk = TRK_W'(next_trk);
    trk_dat_wr_data = random_line();
    next_trk = (next_trk + 1) % SCRUB_TRK;
    rd_wait = 0;
    wr_wait = 0;
    step();
    if (trk_dat_rd_valid || trk_dat_wr_valid) fail("tracker request refused in the first cycle");
  endtask

  task automatic drain();
    bit was_on = traffic_on;
    traffic_on = 1'b0;
    while (trk_dat_rd_valid || trk_dat_wr_valid || trk_mrg_valid || mrg_pending || scrub_busy ||
           writes.size() > 0 || reads.size() > 0) begin
      step();
      if (cycle > 10 * CYCLES) begin
        fail("array did not drain");
        break;
      end
    end
    traffic_on = was_on;
  endtask

  // Flip one bit, or two bits of one word, of lines resting in the array
  task automatic inject(int count);
    for (int n = 0; n < count; n++) begin
      int s = pick_set();
      int w = $urandom_range(NUM_WAYS - 1);
      int k = $urandom_range(WORDS - 1);
      int first = $urandom_range(71);
      if (writes_queued[s][w] != 0 || flip_mask[s][w][k] != '0 || scrub_blocks(s, w)) continue;
      flip_bank = s % DATA_BANKS;
      flip_addr = (s / DATA_BANKS) * NUM_WAYS + w;
      flip_bit  = k * 72 + first;
      ->flip_ev;
      #0.01;
      flip_mask[s][w][k][first] ^= 1'b1;
      if ($urandom_range(1)) begin
        int second = (first + 1 + $urandom_range(70)) % 72;
        flip_bit = k * 72 + second;
        ->flip_ev;
        #0.01;
        flip_mask[s][w][k][second] ^= 1'b1;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("[data] test %s: %0d ways, %0d sets", test_name, NUM_WAYS, NUM_SETS);
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        writes_queued[s][w] = 0;
        last_write[s][w] = 0;
        for (int k = 0; k < WORDS; k++) flip_mask[s][w][k] = '0;
      end
    end
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    pipe_dat_rd_valid_p4 = 1'b0;
    pipe_dat_rd_set_p4 = '0;
    pipe_dat_rd_way_p4 = '0;
    pipe_dat_rd_tag_p4 = '0;
    trk_dat_rd_valid = 1'b0;
    trk_dat_rd_set = '0;
    trk_dat_rd_way = '0;
    trk_dat_rd_tag = '0;
    trk_dat_wr_valid = 1'b0;
    trk_dat_wr_set = '0;
    trk_dat_wr_way = '0;
    trk_dat_wr_trk = '0;
    trk_dat_wr_data = '0;
    trk_mrg_valid = 1'b0;
    trk_mrg_set = '0;
    trk_mrg_way = '0;
    trk_mrg_trk = '0;
    trk_mrg_full = 1'b0;
    trk_mrg_strb = '0;
    trk_mrg_data = '0;
    trk_mrg_atomic = 1'b0;
    trk_mrg_at = '0;
    trk_mrg_dirty = 1'b1;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;

    // Write every line once so that no read meets an unwritten line
    filling = 1'b1;
    while (fill_next < NUM_SETS * NUM_WAYS) step();
    filling = 1'b0;
    drain();
    $display("[data] %0d lines written", trk_writes);

    case (test_name)
      "random": run(CYCLES);
      "order": begin
        // Few sets, so reads and writes of one set meet in the queue
        set_pool   = 2;
        trk_rd_pct = 60;
        trk_wr_pct = 60;
        run(CYCLES);
      end
      "reset": begin
        for (int round = 0; round < 8; round++) begin
          run(500 + $urandom_range(1000));
          reset_mid_traffic();
        end
        run(500);
        if (resets == 0) fail("no reset was applied");
      end
      "hitstorm": begin
        // A hit read every cycle; tracker requests live on empty slots
        pipe_pct   = 100;
        trk_rd_pct = 50;
        trk_wr_pct = 50;
        run(CYCLES);
        if (bubbles == 0) fail("no empty slot was asked for");
      end
      "ecc": begin
        for (int round = 0; round < 100; round++) begin
          run(150);
          drain();
          inject(12);
        end
        run(2000);
        if (ce_seen == 0 || ue_seen == 0) fail("injected errors were not reported");
      end
      "merge": begin
        // Merges among hit reads and tracker traffic, with read-back
        mrg_pct  = 20;
        set_pool = 4;
        run(CYCLES);
        if (merges_partial == 0 || merges == merges_partial) fail("merge kinds not both seen");
      end
      "poison": begin
        // Merges over lines with injected single and double errors
        mrg_pct  = 30;
        set_pool = 4;
        for (int round = 0; round < 100; round++) begin
          run(150);
          drain();
          inject(24);
        end
        run(2000);
        if (poisoned == 0 || cleaned == 0) fail("no word was poisoned or cleaned by a merge");
        if (mrg_err_events == 0) fail("no merge read reported its error");
        if (ue_seen == 0) fail("no read saw a poisoned word");
      end
      "atomic": begin
        // Atomics among device merges, hit reads and tracker traffic
        mrg_pct  = 30;
        at_pct   = 70;
        set_pool = 4;
        run(CYCLES);
        for (int f = 0; f <= AT_FUNC_LAST; f++) begin
          if (at_funcs[f] == 0) fail($sformatf("no atomic of func %0d was done", f));
        end
        if (at_wrote == 0 || at_cas_miss == 0) fail("atomics did not both write and keep");
      end
      "atomic-ue": begin
        // Atomics and device merges over clean and dirty lines with
        // uncorrectable words in and beside the target word
        mrg_pct = 30;
        at_pct = 60;
        dirty_pct = 50;
        target_ue_pct = 30;
        set_pool = 4;
        for (int round = 0; round < 60; round++) begin
          run(150);
          drain();
          inject(12);
        end
        run(2000);
        if (at_errors == 0) fail("no atomic met an uncorrectable target word in a dirty line");
        if (at_other_ue == 0) fail("no atomic rewrote another uncorrectable word with poison");
        if (refetch_atomic == 0) fail("no atomic met an uncorrectable word in a clean line");
        if (refetch_stash == 0) fail("no device merge met an uncorrectable word in a clean line");
      end
      "scrub": begin
        // Scrub reads among merges and tracker traffic over injected errors
        scrub_pct = 40;
        mrg_pct   = 10;
        set_pool  = 4;
        for (int round = 0; round < 60; round++) begin
          run(150);
          drain();
          inject(16);
        end
        run(2000);
        if (fixes == 0) fail("no scrub read wrote a correction back");
        if (scrub_ue == 0) fail("no scrub read met a double-bit error");
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    $display(
        "[data] %0d merges, %0d partial, %0d words poisoned, %0d cleaned, %0d merge error events",
        merges, merges_partial, poisoned, cleaned, mrg_err_events);

    $display(
        "[data] %0d atomics, %0d wrote, %0d CAS kept, %0d target errors, %0d with other words poisoned",
        atomics, at_wrote, at_cas_miss, at_errors, at_other_ue);
    $display("[data] %0d clean lines refetched by atomics, %0d by device merges", refetch_atomic,
             refetch_stash);
    foreach (lat_min[kind])
    $display(
        "[data] merge slot, %s: done %0d cycles after acceptance at best", kind, lat_min[kind]
    );
    $display("[data] %0d hit reads, %0d tracker reads, %0d tracker writes, %0d responses",
             pipe_reads, trk_reads, trk_writes, responses);
    $display("[data] %0d scrub reads, %0d corrections written, %0d double-bit errors scrubbed",
             scrubs, fixes, scrub_ue);
    $display(
        "[data] %0d empty slots asked, longest tracker read %0d cycles, %0d ce and %0d ue reads",
        bubbles, wait_max, ce_seen, ue_seen);
    if (pipe_reads == 0 || trk_reads == 0) fail("a read source never read");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// Fabric unit testbench

`timescale 1ns / 1ps

module tb_kl_fab;

  parameter NUM_SLICES = 8;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 8;
  parameter NUM_CORES = 16;
  parameter CYCLES = 20000;

  `include "kl_params.vh"
  `include "kl_msg.vh"

  localparam WARMUP = 500;
  localparam DRAIN = 2000;
  localparam LINE_QUEUE = 16;

  // Ports
  logic                            clk;
  logic                            rst_n;
  logic [          NUM_SLICES-1:0] slice_init_done;
  logic [           NUM_CORES-1:0] core_req_valid;
  logic [     NUM_CORES*REQ_W-1:0] core_req_flit;
  logic [           NUM_CORES-1:0] core_req_credit;
  logic [           NUM_CORES-1:0] core_ursp_valid;
  logic [    NUM_CORES*URSP_W-1:0] core_ursp_flit;
  logic [           NUM_CORES-1:0] core_ursp_credit;
  logic [           NUM_CORES-1:0] core_udat_valid;
  logic [    NUM_CORES*UDAT_W-1:0] core_udat_flit;
  logic [           NUM_CORES-1:0] core_udat_credit;
  logic [           NUM_CORES-1:0] core_snp_valid;
  logic [     NUM_CORES*SNP_W-1:0] core_snp_flit;
  logic [           NUM_CORES-1:0] core_snp_credit;
  logic [           NUM_CORES-1:0] core_drsp_valid;
  logic [    NUM_CORES*DRSP_W-1:0] core_drsp_flit;
  logic [           NUM_CORES-1:0] core_drsp_credit;
  logic [           NUM_CORES-1:0] core_ddat_valid;
  logic [    NUM_CORES*DDAT_W-1:0] core_ddat_flit;
  logic [           NUM_CORES-1:0] core_ddat_credit;
  logic                            stash_ddat_valid;
  logic [              DDAT_W-1:0] stash_ddat_flit;
  logic                            stash_ddat_credit;
  logic [NUM_SLICES*NUM_CORES-1:0] fab_req_valid;
  logic [     NUM_CORES*REQ_W-1:0] fab_req_flit;
  logic [NUM_SLICES*NUM_CORES-1:0] slice_req_ready;
  logic [          NUM_SLICES-1:0] fab_ursp_valid;
  logic [   NUM_SLICES*URSP_W-1:0] fab_ursp_flit;
  logic [        NUM_SLICES*4-1:0] fab_ursp_core;
  logic [          NUM_SLICES-1:0] fab_ursp_bad_slice;
  logic [          NUM_SLICES-1:0] fab_udat_valid;
  logic [   NUM_SLICES*UDAT_W-1:0] fab_udat_flit;
  logic [        NUM_SLICES*4-1:0] fab_udat_core;
  logic [          NUM_SLICES-1:0] fab_udat_bad_slice;
  logic [          NUM_SLICES-1:0] slice_snp_valid;
  logic [        NUM_SLICES*4-1:0] slice_snp_core;
  logic [    NUM_SLICES*SNP_W-1:0] slice_snp_flit;
  logic [          NUM_SLICES-1:0] fab_snp_ready;
  logic [          NUM_SLICES-1:0] slice_drsp_valid;
  logic [        NUM_SLICES*4-1:0] slice_drsp_core;
  logic [   NUM_SLICES*DRSP_W-1:0] slice_drsp_flit;
  logic [          NUM_SLICES-1:0] fab_drsp_ready;
  logic [ NUM_SLICES*NUM_DEST-1:0] slice_dout_req;
  logic [ NUM_SLICES*NUM_DEST-1:0] fab_dout_gnt;
  logic [          NUM_SLICES-1:0] slice_dout_valid;
  logic [        NUM_SLICES*5-1:0] slice_dout_dest;
  logic [   NUM_SLICES*DDAT_W-1:0] slice_dout_flit;

  kl_fab #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_init_done   (slice_init_done),
      .core_req_valid    (core_req_valid),
      .core_req_flit     (core_req_flit),
      .core_req_credit   (core_req_credit),
      .core_ursp_valid   (core_ursp_valid),
      .core_ursp_flit    (core_ursp_flit),
      .core_ursp_credit  (core_ursp_credit),
      .core_udat_valid   (core_udat_valid),
      .core_udat_flit    (core_udat_flit),
      .core_udat_credit  (core_udat_credit),
      .core_snp_valid    (core_snp_valid),
      .core_snp_flit     (core_snp_flit),
      .core_snp_credit   (core_snp_credit),
      .core_drsp_valid   (core_drsp_valid),
      .core_drsp_flit    (core_drsp_flit),
      .core_drsp_credit  (core_drsp_credit),
      .core_ddat_valid   (core_ddat_valid),
      .core_ddat_flit    (core_ddat_flit),
      .core_ddat_credit  (core_ddat_credit),
      .stash_ddat_valid  (stash_ddat_valid),
      .stash_ddat_flit   (stash_ddat_flit),
      .stash_ddat_credit (stash_ddat_credit),
      .fab_req_valid     (fab_req_valid),
      .fab_req_flit      (fab_req_flit),
      .slice_req_ready   (slice_req_ready),
      .fab_ursp_valid    (fab_ursp_valid),
      .fab_ursp_flit     (fab_ursp_flit),
      .fab_ursp_core     (fab_ursp_core),
      .fab_ursp_bad_slice(fab_ursp_bad_slice),
      .fab_udat_valid    (fab_udat_valid),
      .fab_udat_flit     (fab_udat_flit),
      .fab_udat_core     (fab_udat_core),
      .fab_udat_bad_slice(fab_udat_bad_slice),
      .slice_snp_valid   (slice_snp_valid),
      .slice_snp_core    (slice_snp_core),
      .slice_snp_flit    (slice_snp_flit),
      .fab_snp_ready     (fab_snp_ready),
      .slice_drsp_valid  (slice_drsp_valid),
      .slice_drsp_core   (slice_drsp_core),
      .slice_drsp_flit   (slice_drsp_flit),
      .fab_drsp_ready    (fab_drsp_ready),
      .slice_dout_req    (slice_dout_req),
      .fab_dout_gnt      (fab_dout_gnt),
      .slice_dout_valid  (slice_dout_valid),
      .slice_dout_dest   (slice_dout_dest),
      .slice_dout_flit   (slice_dout_flit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Home slice computed chunk by chunk, as the specification words it
  function automatic int model_hash(logic [37:0] line);
    int sb;
    int pos;
    logic [43:0] pa;
    logic [2:0] mask;
    logic [2:0] home;
    sb = $clog2(NUM_SLICES);
    if (sb == 0) return 0;
    pa   = {line, 6'd0};
    mask = 3'((1 << sb) - 1);
    home = 3'(pa >> 6) & mask;
    for (pos = 6 + sb; pos < 44; pos += sb) begin
      home ^= 3'(pa >> pos) & mask;
    end
    return int'(home);
  endfunction

  // Check the model against the worked hash examples of the specification
  function automatic int check_hash_examples();
    logic [43:0] pa[3];
    int expect_8[3];
    int expect_4[3];
    int bad;
    pa = '{44'h000_0000_0040, 44'h123_4567_8940, 44'hABC_DEF0_1240};
    expect_8 = '{1, 5, 6};
    expect_4 = '{1, 0, 3};
    bad = 0;
    for (int i = 0; i < 3; i++) begin
      int want;
      want = (NUM_SLICES == 8) ? expect_8[i] : (NUM_SLICES == 4) ? expect_4[i] : 0;
      if (NUM_SLICES != 2 && model_hash(pa[i][43:6]) != want) begin
        $error("[fab] hash model gives slice %0d for PA %h, specification %0d", model_hash(
               pa[i][43:6]), pa[i], want);
        bad++;
      end
    end
    return bad;
  endfunction

  // Credit bookkeeping of one channel at one end
  class credit_pool;
    int held;
    int limit;
    int release_at[$];
    int init_left;

    function new(int init_credits);
      limit = init_credits;
      init_left = init_credits;
      held = 0;
    endfunction

    // Return one credit per cycle: initial ones first, then freed buffers
    function bit pulse(int cyc);
      if (init_left > 0) begin
        init_left--;
        return 1'b1;
      end
      if (release_at.size() != 0 && release_at[0] <= cyc) begin
        void'(release_at.pop_front());
        held--;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // Expected traffic and the checks against it
  class fab_scoreboard;
    int errors;
    int checks;
    int at_data_seen;
    logic [REQ_W-1:0] req_exp[NUM_CORES][$];
    int req_slice_exp[NUM_CORES][$];
    logic [URSP_W-1:0] ursp_exp[NUM_CORES][$];
    int ursp_slice_exp[NUM_CORES][$];
    logic [UDAT_W-1:0] udat_exp[NUM_CORES][$];
    int udat_slice_exp[NUM_CORES][$];
    logic [SNP_W-1:0] snp_exp[NUM_SLICES][NUM_CORES][$];
    logic [DRSP_W-1:0] drsp_exp[NUM_SLICES][NUM_CORES][$];
    logic [DDAT_W-1:0] ddat_exp[NUM_SLICES][NUM_DEST][$];

    function void fail(string msg);
      $error("[fab] %s", msg);
      errors++;
    endfunction

    function void req_seen(int s, int c, logic [REQ_W-1:0] flit);
      checks++;
      if (req_exp[c].size() == 0) begin
        fail($sformatf("REQ from core %0d at slice %0d not expected", c, s));
        return;
      end
      if (req_exp[c][0] !== flit || req_slice_exp[c][0] != s) begin
        fail($sformatf(
             "REQ from core %0d at slice %0d: %h, expected %h at slice %0d",
             c,
             s,
             flit,
             req_exp[c][0],
             req_slice_exp[c][0]
             ));
      end
      void'(req_exp[c].pop_front());
      void'(req_slice_exp[c].pop_front());
    endfunction

    function void ursp_seen(int s, int c, logic [URSP_W-1:0] flit, bit bad_slice);
      checks++;
      if (ursp_exp[c].size() == 0) begin
        fail($sformatf("RSP up from core %0d at slice %0d not expected", c, s));
        return;
      end
      if (bad_slice != (int'(ursp_exp[c][0][URSP_SLICE_LSB+:MSG_SLICE_W]) >= NUM_SLICES)) begin
        fail($sformatf("RSP up from core %0d at slice %0d: slice ID error flag %0d", c, s, bad_slice
             ));
      end
      if (ursp_exp[c][0] !== flit || ursp_slice_exp[c][0] != s) begin
        fail($sformatf(
             "RSP up from core %0d at slice %0d: %h, expected %h at slice %0d",
             c,
             s,
             flit,
             ursp_exp[c][0],
             ursp_slice_exp[c][0]
             ));
      end
      void'(ursp_exp[c].pop_front());
      void'(ursp_slice_exp[c].pop_front());
    endfunction

    function void udat_seen(int s, int c, logic [UDAT_W-1:0] flit, bit bad_slice);
      checks++;
      if (udat_exp[c].size() == 0) begin
        fail($sformatf("DAT up from core %0d at slice %0d not expected", c, s));
        return;
      end
      if (bad_slice != (int'(udat_exp[c][0][UDAT_SLICE_LSB+:MSG_SLICE_W]) >= NUM_SLICES)) begin
        fail($sformatf("DAT up from core %0d at slice %0d: slice ID error flag %0d", c, s, bad_slice
             ));
      end
      if (udat_exp[c][0] !== flit || udat_slice_exp[c][0] != s) begin
        fail($sformatf(
             "DAT up beat from core %0d at slice %0d differs (expected slice %0d)",
             c,
             s,
             udat_slice_exp[c][0]
             ));
      end
      if (flit[UDAT_KIND_BIT] == UDAT_KIND_AT) at_data_seen++;
      void'(udat_exp[c].pop_front());
      void'(udat_slice_exp[c].pop_front());
    endfunction

    function void snp_seen(int c, logic [SNP_W-1:0] flit);
      int s;
      checks++;
      s = int'(flit[SNP_SLICE_LSB+:MSG_SLICE_W]);
      if (s >= NUM_SLICES || snp_exp[s][c].size() == 0) begin
        fail($sformatf("SNP at core %0d from slice %0d not expected", c, s));
        return;
      end
      if (snp_exp[s][c][0] !== flit)
        fail($sformatf("SNP at core %0d from slice %0d reordered", c, s));
      void'(snp_exp[s][c].pop_front());
    endfunction

    function void drsp_seen(int c, logic [DRSP_W-1:0] flit);
      int s;
      checks++;
      s = int'(flit[DRSP_SLICE_LSB+:MSG_SLICE_W]);
      if (s >= NUM_SLICES || drsp_exp[s][c].size() == 0) begin
        fail($sformatf("RSP down at core %0d from slice %0d not expected", c, s));
        return;
      end
      if (drsp_exp[s][c][0] !== flit) begin
        fail($sformatf("RSP down at core %0d from slice %0d reordered", c, s));
      end
      void'(drsp_exp[s][c].pop_front());
    endfunction

    function void ddat_seen(int d, logic [DDAT_W-1:0] flit);
      int s;
      checks++;
      s = int'(flit[DDAT_SLICE_LSB+:MSG_SLICE_W]);
      if (s >= NUM_SLICES || ddat_exp[s][d].size() == 0) begin
        fail($sformatf("DAT down at destination %0d from slice %0d not expected", d, s));
        return;
      end
      if (ddat_exp[s][d][0] !== flit) begin
        fail($sformatf("DAT down beat at destination %0d from slice %0d differs", d, s));
      end
      void'(ddat_exp[s][d].pop_front());
    endfunction

    function int outstanding();
      int n;
      n = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        n += req_exp[c].size() + ursp_exp[c].size() + udat_exp[c].size();
        for (int s = 0; s < NUM_SLICES; s++) n += snp_exp[s][c].size() + drsp_exp[s][c].size();
      end
      for (int s = 0; s < NUM_SLICES; s++)
      for (int d = 0; d < NUM_DEST; d++) n += ddat_exp[s][d].size();
      return n;
    endfunction
  endclass

  // Core end: sends up, sinks down and returns its own credits
  class core_model;
    int id;
    int req_credits;
    int ursp_credits;
    int udat_credits;
    int req_seen_total;
    int ursp_seen_total;
    int udat_seen_total;
    int req_used;
    int ursp_used;
    int udat_used;
    credit_pool snp_pool;
    credit_pool drsp_pool;
    credit_pool ddat_pool;
    int up_pct;
    int at_pct;
    int release_delay;
    bit udat_beat1_due;
    logic [UDAT_W-1:0] udat_beat1;
    int last_ddat_cycle;
    int last_ddat_slice;
    bit last_ddat_beat0;

    function new(int core_id, int snp_init, int drsp_init, int ddat_init);
      id = core_id;
      snp_pool = new(snp_init);
      drsp_pool = new(drsp_init);
      ddat_pool = new(ddat_init);
      last_ddat_beat0 = 1'b0;
    endfunction
  endclass

  // Slice end: takes requests, sources snoops, responses and data lines
  class slice_model;
    int id;
    int init_cycle;
    int ready_pct;
    int down_pct;
    bit snp_valid;
    logic [3:0] snp_core;
    logic [SNP_W-1:0] snp_flit;
    bit drsp_valid;
    logic [3:0] drsp_core;
    logic [DRSP_W-1:0] drsp_flit;
    int line_dest[$];
    logic [2*BEAT_BITS-1:0] line_data[$];
    int line_seq;
    bit beat1_due;
    int cur_dest;
    logic [DDAT_W-1:0] cur_beat1;
    int rr_next;
    int busy_cycles;
    int udat_expect_core;

    function new(int slice_id);
      id = slice_id;
      udat_expect_core = -1;
    endfunction

    // Build one flit of a line for a destination
    function logic [DDAT_W-1:0] ddat_flit(int seq, int beat, logic [BEAT_BITS-1:0] data);
      logic [DDAT_W-1:0] f;
      f = '0;
      f[DDAT_OP_LSB+:DDAT_OP_W] = DDAT_OP_W'(seq % 3);
      f[DDAT_ERR_BIT] = seq[1];
      f[DDAT_BEAT_BIT] = beat[0];
      f[DDAT_RID_LSB+:MSG_RID_W] = seq[6:2];
      f[DDAT_SLICE_LSB+:MSG_SLICE_W] = id[2:0];
      f[DDAT_TRK_LSB+:MSG_TRK_W] = seq[12:7];
      f[DDAT_DATA_LSB+:MSG_DATA_W] = data;
      return f;
    endfunction
  endclass

  fab_scoreboard sb;
  core_model cores[NUM_CORES];
  slice_model slices[NUM_SLICES];
  string test_name;
  int cyc;
  int init_all_cycle;
  bit traffic_on;
  bit running;
  int measure_start;
  int measure_end;
  int pulses_before_init;

  function automatic logic [255:0] random_beat();
    logic [255:0] v;
    for (int i = 0; i < 8; i++) v[i*32+:32] = $urandom();
    return v;
  endfunction

  // Watch the credits the block returns to each core
  task automatic observe_up_credits();
    for (int c = 0; c < NUM_CORES; c++) begin
      if ((core_req_credit[c] || core_ursp_credit[c] || core_udat_credit[c]) &&
          (init_all_cycle < 0 || cyc < init_all_cycle + 1)) begin
        pulses_before_init++;
      end
      cores[c].req_credits += core_req_credit[c];
      cores[c].ursp_credits += core_ursp_credit[c];
      cores[c].udat_credits += core_udat_credit[c];
      if (cores[c].req_credits + cores[c].req_used > CREDITS_REQ + cores[c].req_seen_total)
        sb.fail($sformatf("core %0d holds more REQ credits than buffers", c));
      if (cores[c].ursp_credits + cores[c].ursp_used > CREDITS_URSP + cores[c].ursp_seen_total)
        sb.fail($sformatf("core %0d holds more RSP up credits than buffers", c));
      if (cores[c].udat_credits + cores[c].udat_used > CREDITS_UDAT + cores[c].udat_seen_total)
        sb.fail($sformatf("core %0d holds more DAT up credits than buffers", c));
    end
  endtask

  // Check what the slices receive this cycle
  task automatic observe_slices();
    for (int s = 0; s < NUM_SLICES; s++) begin
      // A flit is delivered or flagged as a slice ID error, never both
      if (fab_ursp_valid[s] && fab_ursp_bad_slice[s])
        sb.fail($sformatf("slice %0d: RSP up both delivered and flagged", s));
      if (fab_udat_valid[s] && fab_udat_bad_slice[s])
        sb.fail($sformatf("slice %0d: DAT up both delivered and flagged", s));

      if (fab_ursp_valid[s] || fab_ursp_bad_slice[s]) begin
        int c;
        c = int'(fab_ursp_core[s*4+:4]);
        sb.ursp_seen(s, c, fab_ursp_flit[s*URSP_W+:URSP_W], fab_ursp_bad_slice[s]);
        cores[c].ursp_seen_total++;
      end

      // Beat 1 of a line must follow beat 0 at once, from the same core
      if (slices[s].udat_expect_core >= 0) begin
        if (!(fab_udat_valid[s] || fab_udat_bad_slice[s]) ||
            int'(fab_udat_core[s*4+:4]) != slices[s].udat_expect_core ||
            !fab_udat_flit[s*UDAT_W+UDAT_BEAT_BIT]) begin
          sb.fail($sformatf("slice %0d: DAT up beat 1 did not follow beat 0", s));
        end
      end
      slices[s].udat_expect_core = -1;
      if (fab_udat_valid[s] || fab_udat_bad_slice[s]) begin
        int c;
        c = int'(fab_udat_core[s*4+:4]);
        sb.udat_seen(s, c, fab_udat_flit[s*UDAT_W+:UDAT_W], fab_udat_bad_slice[s]);
        cores[c].udat_seen_total++;
        if (!fab_udat_flit[s*UDAT_W+UDAT_BEAT_BIT] &&
            fab_udat_flit[s*UDAT_W+UDAT_KIND_BIT] == UDAT_KIND_LINE) begin
          slices[s].udat_expect_core = c;
        end
      end
    end
  endtask

  // Check what the cores receive this cycle
  task automatic observe_cores();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_snp_valid[c]) begin
        sb.snp_seen(c, core_snp_flit[c*SNP_W+:SNP_W]);
        if (cores[c].snp_pool.held >= cores[c].snp_pool.limit)
          sb.fail($sformatf("core %0d got a snoop without a credit", c));
        cores[c].snp_pool.held++;
        cores[c].snp_pool.release_at.push_back(cyc + cores[c].release_delay);
      end
      if (core_drsp_valid[c]) begin
        sb.drsp_seen(c, core_drsp_flit[c*DRSP_W+:DRSP_W]);
        if (cores[c].drsp_pool.held >= cores[c].drsp_pool.limit)
          sb.fail($sformatf("core %0d got a response without a credit", c));
        cores[c].drsp_pool.held++;
        cores[c].drsp_pool.release_at.push_back(cyc + cores[c].release_delay);
      end
      if (cores[c].last_ddat_beat0 && cores[c].last_ddat_cycle == cyc - 1) begin
        if (!core_ddat_valid[c] || !core_ddat_flit[c*DDAT_W+DDAT_BEAT_BIT] ||
            int'(core_ddat_flit[c*DDAT_W+DDAT_SLICE_LSB+:MSG_SLICE_W]) != cores[c].last_ddat_slice)
          sb.fail($sformatf("core %0d: DAT down beat 1 did not follow beat 0", c));
      end
      cores[c].last_ddat_beat0 = 1'b0;
      if (core_ddat_valid[c]) begin
        sb.ddat_seen(c, core_ddat_flit[c*DDAT_W+:DDAT_W]);
        if (cores[c].ddat_pool.held >= cores[c].ddat_pool.limit)
          sb.fail($sformatf("core %0d got a data beat without a credit", c));
        cores[c].ddat_pool.held++;
        cores[c].ddat_pool.release_at.push_back(cyc + cores[c].release_delay);
        cores[c].last_ddat_cycle = cyc;
        cores[c].last_ddat_slice = int'(core_ddat_flit[c*DDAT_W+DDAT_SLICE_LSB+:MSG_SLICE_W]);
        cores[c].last_ddat_beat0 = !core_ddat_flit[c*DDAT_W+DDAT_BEAT_BIT];
      end
    end
    if (stash_ddat_valid) sb.fail("data sent to the stash destination");
  endtask

  // Drive the up channels and the credit returns of every core
  task automatic drive_cores();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_model m;
      m = cores[c];

      core_snp_credit[c] = m.snp_pool.pulse(cyc);
      core_drsp_credit[c] = m.drsp_pool.pulse(cyc);
      core_ddat_credit[c] = m.ddat_pool.pulse(cyc);

      // Requests to any line, atomics among them, a few with reserved opcodes
      core_req_valid[c] = 1'b0;
      if (traffic_on && m.req_credits > 0 && ($urandom_range(99) < m.up_pct)) begin
        logic [REQ_W-1:0] f;
        int op;
        int home;
        f = '0;
        op = ($urandom_range(99) < 3) ? $urandom_range(7, REQ_ATOMIC + 1) :
            $urandom_range(REQ_ATOMIC);
        f[REQ_OP_LSB+:REQ_OP_W] = op[REQ_OP_W-1:0];
        f[REQ_RID_LSB+:MSG_RID_W] = $urandom();
        f[REQ_CLS_LSB+:MSG_CLS_W] = $urandom();
        f[REQ_LINE_LSB+:MSG_LINE_W] = {$urandom(), $urandom()};
        core_req_valid[c] = 1'b1;
        core_req_flit[c*REQ_W+:REQ_W] = f;
        sb.req_exp[c].push_back(f);
        home = (op > REQ_ATOMIC) ? 0 : model_hash(f[REQ_LINE_LSB+:MSG_LINE_W]);
        sb.req_slice_exp[c].push_back(home);
        m.req_credits--;
        m.req_used++;
      end

      // Responses, a few naming a slice that does not exist
      core_ursp_valid[c] = 1'b0;
      if (traffic_on && m.ursp_credits > 0 && ($urandom_range(99) < m.up_pct)) begin
        logic [URSP_W-1:0] f;
        int s;
        f = $urandom();
        s = ($urandom_range(99) < 3) ? $urandom_range(7) : $urandom_range(NUM_SLICES - 1);
        f[URSP_SLICE_LSB+:MSG_SLICE_W] = s[2:0];
        core_ursp_valid[c] = 1'b1;
        core_ursp_flit[c*URSP_W+:URSP_W] = f;
        sb.ursp_exp[c].push_back(f);
        sb.ursp_slice_exp[c].push_back((s < NUM_SLICES) ? s : 0);
        m.ursp_credits--;
        m.ursp_used++;
      end

      // Lines as two beats, with gaps between beats now and then, and
      // single AT_DATA flits between lines
      core_udat_valid[c] = 1'b0;
      if (m.udat_beat1_due) begin
        if (m.udat_credits > 0 && ($urandom_range(99) < 70)) begin
          core_udat_valid[c] = 1'b1;
          core_udat_flit[c*UDAT_W+:UDAT_W] = m.udat_beat1;
          sb.udat_exp[c].push_back(m.udat_beat1);
          sb.udat_slice_exp[c].push_back(
              int'(m.udat_beat1[UDAT_SLICE_LSB+:MSG_SLICE_W]) < NUM_SLICES ?
                                         int'(m.udat_beat1[UDAT_SLICE_LSB+:MSG_SLICE_W]) : 0);
          m.udat_credits--;
          m.udat_used++;
          m.udat_beat1_due = 1'b0;
        end
      end else if (traffic_on && m.udat_credits > 0 && ($urandom_range(99) < m.up_pct)) begin
        logic [UDAT_W-1:0] f;
        int s;
        s = ($urandom_range(99) < 3) ? $urandom_range(7) : $urandom_range(NUM_SLICES - 1);
        f = '0;
        f[UDAT_SLICE_LSB+:MSG_SLICE_W] = s[2:0];
        f[UDAT_TRK_LSB+:MSG_TRK_W] = $urandom();
        f[UDAT_DATA_LSB+:MSG_DATA_W] = random_beat();
        if ($urandom_range(99) < m.at_pct) f[UDAT_KIND_BIT] = UDAT_KIND_AT;
        core_udat_valid[c] = 1'b1;
        core_udat_flit[c*UDAT_W+:UDAT_W] = f;
        sb.udat_exp[c].push_back(f);
        sb.udat_slice_exp[c].push_back((s < NUM_SLICES) ? s : 0);
        m.udat_credits--;
        m.udat_used++;
        if (f[UDAT_KIND_BIT] == UDAT_KIND_LINE) begin
          f[UDAT_BEAT_BIT] = 1'b1;
          f[UDAT_DATA_LSB+:MSG_DATA_W] = random_beat();
          m.udat_beat1 = f;
          m.udat_beat1_due = 1'b1;
        end
      end
    end
  endtask

  // Drive the slice side: ready, snoops, responses and data lines
  task automatic drive_slices();
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_model m;
      m = slices[s];
      slice_init_done[s] = (cyc >= m.init_cycle);

      // A request moves at the next edge when valid meets the ready driven now
      for (int c = 0; c < NUM_CORES; c++) begin
        slice_req_ready[s*NUM_CORES+c] = ($urandom_range(99) < m.ready_pct);
        if (fab_req_valid[s*NUM_CORES+c] && slice_req_ready[s*NUM_CORES+c]) begin
          sb.req_seen(s, c, fab_req_flit[c*REQ_W+:REQ_W]);
          cores[c].req_seen_total++;
        end
      end
    end
  endtask

  task automatic offer_slices();
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_model m;
      int grants[$];
      m = slices[s];

      if (!m.snp_valid && traffic_on && ($urandom_range(99) < m.down_pct)) begin
        m.snp_valid = 1'b1;
        m.snp_core = 4'($urandom_range(NUM_CORES - 1));
        m.snp_flit = {$urandom(), $urandom()};
        m.snp_flit[SNP_SLICE_LSB+:MSG_SLICE_W] = s[2:0];
      end
      if (!m.drsp_valid && traffic_on && ($urandom_range(99) < m.down_pct)) begin
        m.drsp_valid = 1'b1;
        m.drsp_core = 4'($urandom_range(NUM_CORES - 1));
        m.drsp_flit = $urandom();
        m.drsp_flit[DRSP_SLICE_LSB+:MSG_SLICE_W] = s[2:0];
      end
      slice_snp_valid[s] = m.snp_valid;
      slice_snp_core[s*4+:4] = m.snp_core;
      slice_snp_flit[s*SNP_W+:SNP_W] = m.snp_flit;
      slice_drsp_valid[s] = m.drsp_valid;
      slice_drsp_core[s*4+:4] = m.drsp_core;
      slice_drsp_flit[s*DRSP_W+:DRSP_W] = m.drsp_flit;

      // Ready is registered in the fabric, so the handshake is known now
      if (m.snp_valid && fab_snp_ready[s]) begin
        sb.snp_exp[s][int'(m.snp_core)].push_back(m.snp_flit);
        m.snp_valid = 1'b0;
      end
      if (m.drsp_valid && fab_drsp_ready[s]) begin
        sb.drsp_exp[s][int'(m.drsp_core)].push_back(m.drsp_flit);
        m.drsp_valid = 1'b0;
      end

      // Requests show the lines held before this cycle, as the slice registers them
      for (int d = 0; d < NUM_DEST; d++) slice_dout_req[s*NUM_DEST+d] = 1'b0;
      foreach (m.line_dest[i]) slice_dout_req[s*NUM_DEST+m.line_dest[i]] = 1'b1;

      // Accept at most one grant, oldest line first, beat 1 next cycle
      slice_dout_valid[s] = 1'b0;
      if (m.beat1_due) begin
        slice_dout_valid[s] = 1'b1;
        slice_dout_dest[s*5+:5] = 5'(m.cur_dest);
        slice_dout_flit[s*DDAT_W+:DDAT_W] = m.cur_beat1;
        m.beat1_due = 1'b0;
        m.busy_cycles += (cyc >= measure_start && cyc < measure_end);
      end else begin
        for (int k = 0; k < NUM_DEST; k++) begin
          int d;
          d = (m.rr_next + k) % NUM_DEST;
          if (fab_dout_gnt[s*NUM_DEST+d] && (d inside {m.line_dest})) grants.push_back(d);
        end
        if (grants.size() != 0) begin
          int d;
          int idx[$];
          logic [DDAT_W-1:0] beat0;
          d = grants[0];
          idx = m.line_dest.find_first_index(x) with (x == d);
          beat0 = m.ddat_flit(m.line_seq, 0, m.line_data[idx[0]][BEAT_BITS-1:0]);
          m.cur_beat1 = m.ddat_flit(m.line_seq, 1, m.line_data[idx[0]][BEAT_BITS+:BEAT_BITS]);
          m.line_seq++;
          m.cur_dest = d;
          m.line_dest.delete(idx[0]);
          m.line_data.delete(idx[0]);
          m.beat1_due = 1'b1;
          m.rr_next = (d + 1) % NUM_DEST;
          slice_dout_valid[s] = 1'b1;
          slice_dout_dest[s*5+:5] = 5'(d);
          slice_dout_flit[s*DDAT_W+:DDAT_W] = beat0;
          sb.ddat_exp[s][d].push_back(beat0);
          sb.ddat_exp[s][d].push_back(m.cur_beat1);
          m.busy_cycles += (cyc >= measure_start && cyc < measure_end);
        end
      end

      // Keep the return buffer topped up, one new line per cycle at most
      if (traffic_on && m.line_dest.size() < LINE_QUEUE && ($urandom_range(
              99
          ) < ((test_name == "saturate") ? 100 : m.down_pct))) begin
        m.line_dest.push_back($urandom_range(NUM_CORES - 1));
        m.line_data.push_back({random_beat(), random_beat()});
      end
    end
  endtask

  // Per-cycle step, at the falling edge so every driven value is settled
  always @(negedge clk) begin
    if (running) begin
      if (init_all_cycle < 0 && (&slice_init_done)) init_all_cycle = cyc;
      observe_slices();
      observe_up_credits();
      observe_cores();
      drive_slices();
      offer_slices();
      drive_cores();
      cyc++;
    end
  end

  // Set up the models for the selected test
  task automatic build(bit saturate);
    sb = new();
    for (int c = 0; c < NUM_CORES; c++) begin
      cores[c] = new(c, $urandom_range(15, 1), $urandom_range(15, 1),
                     saturate ? 8 : $urandom_range(15, 2));
      cores[c].up_pct = saturate ? 0 : $urandom_range(90, 20);
      cores[c].at_pct = $urandom_range(60);
      cores[c].release_delay = saturate ? 1 : $urandom_range(12, 1);
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      slices[s] = new(s);
      slices[s].init_cycle = $urandom_range(200, 20);
      slices[s].ready_pct = $urandom_range(100, 30);
      slices[s].down_pct = saturate ? 0 : $urandom_range(60, 10);
    end
  endtask

  initial begin
    bit saturate;
    int busy_min;
    int window;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    saturate = (test_name == "saturate");
    if (test_name != "random" && !saturate) begin
      $display("TEST FAILED: unknown test %s", test_name);
      $finish;
    end
    $display("[fab] test %s, %0d slices, %0d cores", test_name, NUM_SLICES, NUM_CORES);

    build(saturate);
    sb.errors += check_hash_examples();
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    running = 1'b0;
    traffic_on = 1'b0;
    cyc = 0;
    init_all_cycle = -1;
    pulses_before_init = 0;
    measure_start = WARMUP + 300;
    measure_end = CYCLES;
    slice_init_done = '0;
    core_req_valid = '0;
    core_ursp_valid = '0;
    core_udat_valid = '0;
    core_snp_credit = '0;
    core_drsp_credit = '0;
    core_ddat_credit = '0;
    stash_ddat_credit = 1'b0;
    slice_req_ready = '0;
    slice_snp_valid = '0;
    slice_drsp_valid = '0;
    slice_dout_req = '0;
    slice_dout_valid = '0;
    repeat (5) @(posedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    // Traffic after the slices are up, then let everything drain
    wait (cyc == WARMUP);
    $display("[fab] cycle %0d: traffic starts", cyc);
    traffic_on = 1'b1;
    wait (cyc == CYCLES);
    traffic_on = 1'b0;
    $display("[fab] cycle %0d: traffic stops, draining", cyc);
    wait (cyc == CYCLES + DRAIN);
    running = 1'b0;

    // Every flit must have arrived, with credits only after initialization
    if (sb.outstanding() != 0) sb.fail($sformatf("%0d flits never arrived", sb.outstanding()));
    if (pulses_before_init != 0)
      sb.fail($sformatf("%0d credits before initialization", pulses_before_init));
    for (int c = 0; c < NUM_CORES; c++) begin
      if (cores[c].req_credits != CREDITS_REQ || cores[c].ursp_credits != CREDITS_URSP ||
          cores[c].udat_credits != CREDITS_UDAT)
        sb.fail($sformatf(
                "core %0d holds %0d/%0d/%0d credits after draining",
                c,
                cores[c].req_credits,
                cores[c].ursp_credits,
                cores[c].udat_credits
                ));
    end

    // Data-out busy under saturation
    if (saturate) begin
      window   = measure_end - measure_start;
      busy_min = window;
      for (int s = 0; s < NUM_SLICES; s++) begin
        $display("[fab] slice %0d data-out busy %0.1f%%", s,
                 100.0 * slices[s].busy_cycles / window);
        if (slices[s].busy_cycles < busy_min) busy_min = slices[s].busy_cycles;
      end
      $display("[fab] lowest data-out busy %0.1f%% (target 90%%)", 100.0 * busy_min / window);
      if (busy_min * 10 < window * 9) sb.fail("data-out busy below 90%");
    end

    // Random traffic must have carried AT_DATA flits
    $display("[fab] %0d AT_DATA flits delivered", sb.at_data_seen);
    if (!saturate && sb.at_data_seen == 0) sb.fail("no AT_DATA flit was sent");

    $display("[fab] %0d checks, %0d errors", sb.checks, sb.errors);
    if (sb.errors == 0 && sb.checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

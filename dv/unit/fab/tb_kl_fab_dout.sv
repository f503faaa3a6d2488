// Data-out and fabric testbench

`timescale 1ns / 1ps

module tb_kl_fab_dout;

  parameter NUM_SLICES = 8;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 8;
  parameter NUM_CORES = 16;
  parameter CYCLES = 20000;

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  localparam DRAIN = 3000;
  localparam MEASURE_START = 1000;

  logic                            clk;
  logic                            rst_n;
  logic [           NUM_CORES-1:0] core_ddat_valid;
  logic [    NUM_CORES*DDAT_W-1:0] core_ddat_flit;
  logic [           NUM_CORES-1:0] core_ddat_credit;
  logic                            stash_ddat_valid;
  logic [              DDAT_W-1:0] stash_ddat_flit;
  logic [ NUM_SLICES*NUM_DEST-1:0] slice_dout_req;
  logic [ NUM_SLICES*NUM_DEST-1:0] fab_dout_gnt;
  logic [          NUM_SLICES-1:0] slice_dout_valid;
  logic [        NUM_SLICES*5-1:0] slice_dout_dest;
  logic [   NUM_SLICES*DDAT_W-1:0] slice_dout_flit;

  // Slice-side stimulus, one set per slice
  logic [          NUM_SLICES-1:0] ing_rb_reserve;
  logic [          NUM_SLICES-1:0] pipe_rb_release_p4;
  logic [          NUM_SLICES-1:0] trk_rb_release;
  logic [          NUM_SLICES-1:0] dout_rb_avail;
  logic [          NUM_SLICES-1:0] dat_pre_valid_d3;
  logic [   NUM_SLICES*DTAG_W-1:0] dat_pre_tag_d3;
  logic [          NUM_SLICES-1:0] dat_rsp_valid_d4;
  logic [   NUM_SLICES*DTAG_W-1:0] dat_rsp_tag_d4;
  logic [NUM_SLICES*LINE_BITS-1:0] dat_rsp_data_d4;
  logic [          NUM_SLICES-1:0] dat_rsp_ue_d4;
  logic [          NUM_SLICES-1:0] trk_dout_valid;
  logic [   NUM_SLICES*DTAG_W-1:0] trk_dout_tag;
  logic [NUM_SLICES*LINE_BITS-1:0] trk_dout_data;
  logic [          NUM_SLICES-1:0] trk_dout_err;
  logic [          NUM_SLICES-1:0] dout_trk_ready;

  // Unused fabric channels
  logic [           NUM_CORES-1:0] unused_credit_req;
  logic [           NUM_CORES-1:0] unused_credit_ursp;
  logic [           NUM_CORES-1:0] unused_credit_udat;
  logic [           NUM_CORES-1:0] unused_snp_valid;
  logic [     NUM_CORES*SNP_W-1:0] unused_snp_flit;
  logic [           NUM_CORES-1:0] unused_drsp_valid;
  logic [    NUM_CORES*DRSP_W-1:0] unused_drsp_flit;
  logic [NUM_SLICES*NUM_CORES-1:0] unused_req_valid;
  logic [     NUM_CORES*REQ_W-1:0] unused_req_flit;
  logic [          NUM_SLICES-1:0] unused_ursp_valid;
  logic [   NUM_SLICES*URSP_W-1:0] unused_ursp_flit;
  logic [        NUM_SLICES*4-1:0] unused_ursp_core;
  logic [          NUM_SLICES-1:0] unused_udat_valid;
  logic [   NUM_SLICES*UDAT_W-1:0] unused_udat_flit;
  logic [        NUM_SLICES*4-1:0] unused_udat_core;
  logic [          NUM_SLICES-1:0] unused_snp_ready;
  logic [          NUM_SLICES-1:0] unused_drsp_ready;

  kl_fab #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fab (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_init_done  ({NUM_SLICES{1'b1}}),
      .core_req_valid   ('0),
      .core_req_flit    ('0),
      .core_req_credit  (unused_credit_req),
      .core_ursp_valid  ('0),
      .core_ursp_flit   ('0),
      .core_ursp_credit (unused_credit_ursp),
      .core_udat_valid  ('0),
      .core_udat_flit   ('0),
      .core_udat_credit (unused_credit_udat),
      .core_snp_valid   (unused_snp_valid),
      .core_snp_flit    (unused_snp_flit),
      .core_snp_credit  ('0),
      .core_drsp_valid  (unused_drsp_valid),
      .core_drsp_flit   (unused_drsp_flit),
      .core_drsp_credit ('0),
      .core_ddat_valid  (core_ddat_valid),
      .core_ddat_flit   (core_ddat_flit),
      .core_ddat_credit (core_ddat_credit),
      .stash_ddat_valid (stash_ddat_valid),
      .stash_ddat_flit  (stash_ddat_flit),
      .stash_ddat_credit(1'b0),
      .fab_req_valid    (unused_req_valid),
      .fab_req_flit     (unused_req_flit),
      .slice_req_ready  ('0),
      .fab_ursp_valid   (unused_ursp_valid),
      .fab_ursp_flit    (unused_ursp_flit),
      .fab_ursp_core    (unused_ursp_core),
      .fab_udat_valid   (unused_udat_valid),
      .fab_udat_flit    (unused_udat_flit),
      .fab_udat_core    (unused_udat_core),
      .slice_snp_valid  ('0),
      .slice_snp_core   ('0),
      .slice_snp_flit   ('0),
      .fab_snp_ready    (unused_snp_ready),
      .slice_drsp_valid ('0),
      .slice_drsp_core  ('0),
      .slice_drsp_flit  ('0),
      .fab_drsp_ready   (unused_drsp_ready),
      .slice_dout_req   (slice_dout_req),
      .fab_dout_gnt     (fab_dout_gnt),
      .slice_dout_valid (slice_dout_valid),
      .slice_dout_dest  (slice_dout_dest),
      .slice_dout_flit  (slice_dout_flit)
  );

  genvar gs;

  generate
    for (gs = 0; gs < NUM_SLICES; gs = gs + 1) begin : g_slice
      kl_dout #(
          .NUM_SLICES(NUM_SLICES),
          .NUM_SETS  (NUM_SETS),
          .NUM_WAYS  (NUM_WAYS),
          .NUM_CORES (NUM_CORES)
      ) u_dout (
          .clk               (clk),
          .rst_n             (rst_n),
          .cfg_slice_id      (3'(gs)),
          .ing_rb_reserve    (ing_rb_reserve[gs]),
          .pipe_rb_release_p4(pipe_rb_release_p4[gs]),
          .trk_rb_release    (trk_rb_release[gs]),
          .dout_rb_avail     (dout_rb_avail[gs]),
          .dat_pre_valid_d3  (dat_pre_valid_d3[gs]),
          .dat_pre_tag_d3    (dat_pre_tag_d3[gs*DTAG_W+:DTAG_W]),
          .dat_rsp_valid_d4  (dat_rsp_valid_d4[gs]),
          .dat_rsp_tag_d4    (dat_rsp_tag_d4[gs*DTAG_W+:DTAG_W]),
          .dat_rsp_data_d4   (dat_rsp_data_d4[gs*LINE_BITS+:LINE_BITS]),
          .dat_rsp_ue_d4     (dat_rsp_ue_d4[gs]),
          .trk_dout_valid    (trk_dout_valid[gs]),
          .trk_dout_tag      (trk_dout_tag[gs*DTAG_W+:DTAG_W]),
          .trk_dout_data     (trk_dout_data[gs*LINE_BITS+:LINE_BITS]),
          .trk_dout_err      (trk_dout_err[gs]),
          .dout_trk_ready    (dout_trk_ready[gs]),
          .trk_fwd_pre       (1'b0),
          .trk_fwd_valid     (1'b0),
          .trk_fwd_tag       ({DTAG_W{1'b0}}),
          .trk_fwd_data      ({LINE_BITS{1'b0}}),
          .trk_fwd_err       (1'b0),
          .dout_fwd_take     (),
          .trk_at_valid      (1'b0),
          .trk_at_tag        ({DTAG_W{1'b0}}),
          .trk_at_old        ({AT_OPND_W{1'b0}}),
          .trk_at_err        (1'b0),
          .dout_at_ready     (),
          .slice_dout_req    (slice_dout_req[gs*NUM_DEST+:NUM_DEST]),
          .fab_dout_gnt      (fab_dout_gnt[gs*NUM_DEST+:NUM_DEST]),
          .slice_dout_valid  (slice_dout_valid[gs]),
          .slice_dout_dest   (slice_dout_dest[gs*5+:5]),
          .slice_dout_flit   (slice_dout_flit[gs*DDAT_W+:DDAT_W])
      );
    end
  endgenerate

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // A line the slice will send, as the core should see it
  class line_item;
    int slice;
    int dest;
    bit hit;
    bit err;
    bit op;
    logic [LINE_BITS-1:0] data;
    int d4_cycle;
    int p0_cycle;
  endclass

  // Events scheduled for one slice
  class slice_stim;
    int id;
    int seq;
    int p4_due[$];
    bit p4_hit[$];
    int p0_of[$];
    line_item d4_at[int];
    int held_reservations;
    line_item trk_line;
    int keep_release_at[$];

    function new(int slice_id);
      id = slice_id;
      seq = 0;
      held_reservations = 0;
    endfunction

    // Tag fields carry a sequence number, so every line is unique
    function logic [DTAG_W-1:0] tag_of(line_item item, int kind, int number);
      logic [DTAG_W-1:0] t;
      t = '0;
      t[DT_KIND_LSB+:DK_W] = kind[DK_W-1:0];
      t[DT_TRK_LSB+:TRK_W] = number[TRK_W-1:0];
      t[DT_DEST_LSB+:DOUT_DEST_W] = item.dest[DOUT_DEST_W-1:0];
      t[DT_OP_BIT] = item.op;
      t[DT_RID_LSB+:MSG_RID_W] = number[TRK_W+:MSG_RID_W];
      t[DT_EVB_LSB+:EVB_W] = $urandom();
      t[DT_HIT_BIT] = item.hit;
      return t;
    endfunction
  endclass

  // Lines in flight, keyed by slice, tracker and request ID
  line_item expected[int];
  slice_stim stim[NUM_SLICES];
  string test_name;
  int cyc;
  bit running;
  bit traffic_on;
  int errors;
  int lines_done;
  int hit_lat_min;
  int hit_lat_max;
  int hit_lat_sum;
  int hits_done;
  int fills_done;
  int busy[NUM_SLICES];
  int read_pct;
  int hit_pct;
  int keep_pct;
  int fill_pct;
  int credit_init;
  int credit_delay;
  int core_held[NUM_CORES];
  int core_release[NUM_CORES][$];
  int core_init_left[NUM_CORES];
  logic [BEAT_BITS-1:0] core_beat0[NUM_CORES];
  int core_beat0_key[NUM_CORES];
  int fill_dest_limit;

  function automatic int key_of(int s, logic [DDAT_W-1:0] f);
    return (s << 11) | (int'(f[DDAT_RID_LSB+:MSG_RID_W]) << TRK_W) |
        int'(f[DDAT_TRK_LSB+:MSG_TRK_W]);
  endfunction

  function automatic logic [LINE_BITS-1:0] random_data();
    logic [LINE_BITS-1:0] v;
    for (int i = 0; i < LINE_BITS / 32; i++) v[i*32+:32] = $urandom();
    return v;
  endfunction

  function automatic void fail(string msg);
    $error("[dout] %s", msg);
    errors++;
  endfunction

  // Make a new line for a slice and remember what the core should get
  function automatic line_item new_line(int s, bit hit, int dest_limit);
    line_item item;
    int number;
    item = new();
    item.slice = s;
    item.dest = $urandom_range(dest_limit - 1);
    item.hit = hit;
    item.err = ($urandom_range(99) < 5);
    item.op = $urandom();
    item.data = random_data();
    number = stim[s].seq % 2048;
    stim[s].seq++;
    expected[(s<<11)|number] = item;
    return item;
  endfunction

  // Drive one slice: reads with reservations, D3/D4 lines, tracker lines
  task automatic drive_slice(int s);
    slice_stim m;
    m = stim[s];

    ing_rb_reserve[s] = 1'b0;
    pipe_rb_release_p4[s] = 1'b0;
    trk_rb_release[s] = 1'b0;
    dat_pre_valid_d3[s] = 1'b0;
    dat_rsp_valid_d4[s] = 1'b0;
    dat_rsp_tag_d4[s*DTAG_W+:DTAG_W] = '0;

    // Admit a read at P0 when the buffer has room; single reads are spread out
    if (traffic_on && dout_rb_avail[s] && ($urandom_range(
            99
        ) < read_pct) &&
            (test_name != "latency" || (cyc % 16 == 0 && (cyc / 16) % NUM_SLICES == s))) begin
      ing_rb_reserve[s] = 1'b1;
      m.p4_due.push_back(cyc + 4);
      m.p4_hit.push_back($urandom_range(99) < hit_pct);
      m.p0_of.push_back(cyc);
    end

    // Decide at P4: a hit reads the array, a snoop keeps the reservation
    if (m.p4_due.size() != 0 && m.p4_due[0] == cyc) begin
      bit hit;
      int p0;
      hit = m.p4_hit[0];
      p0  = m.p0_of[0];
      if (hit) begin
        line_item item;
        item = new_line(s, 1'b1, NUM_CORES);
        item.p0_cycle = p0;
        item.d4_cycle = cyc + 4;
        m.d4_at[cyc+4] = item;
      end else if ($urandom_range(99) < keep_pct) begin
        m.keep_release_at.push_back(cyc + $urandom_range(60, 10));
      end else begin
        pipe_rb_release_p4[s] = 1'b1;
      end
      void'(m.p4_due.pop_front());
      void'(m.p4_hit.pop_front());
      void'(m.p0_of.pop_front());
    end

    // A kept reservation ends in a release or in a line of its own
    if (m.keep_release_at.size() != 0 && m.keep_release_at[0] <= cyc) begin
      if ($urandom_range(1) && !m.d4_at.exists(cyc + 2)) begin
        line_item item;
        item = new_line(s, 1'b0, NUM_CORES);
        item.d4_cycle = cyc + 2;
        item.p0_cycle = -1;
        m.d4_at[cyc+2] = item;
        void'(m.keep_release_at.pop_front());
      end else if (!pipe_rb_release_p4[s]) begin
        trk_rb_release[s] = 1'b1;
        void'(m.keep_release_at.pop_front());
      end
    end

    // Announce at D3, deliver at D4; other kinds pass by unused
    if (m.d4_at.exists(cyc + 1)) begin
      line_item item;
      int number;
      item   = m.d4_at[cyc+1];
      number = (m.seq - 1) % 2048;
      foreach (expected[k]) if (expected[k] == item) number = k & 2047;
      dat_pre_valid_d3[s] = 1'b1;
      dat_pre_tag_d3[s*DTAG_W+:DTAG_W] = m.tag_of(item, DK_CORE, number);
    end
    if (m.d4_at.exists(cyc)) begin
      line_item item;
      int number;
      item   = m.d4_at[cyc];
      number = 0;
      foreach (expected[k]) if (expected[k] == item) number = k & 2047;
      dat_rsp_valid_d4[s] = 1'b1;
      dat_rsp_tag_d4[s*DTAG_W+:DTAG_W] = m.tag_of(item, DK_CORE, number);
      dat_rsp_data_d4[s*LINE_BITS+:LINE_BITS] = item.data;
      dat_rsp_ue_d4[s] = item.err;
      m.d4_at.delete(cyc);
    end else if ($urandom_range(99) < 10) begin
      dat_rsp_valid_d4[s] = 1'b1;
      dat_rsp_tag_d4[s*DTAG_W+:DTAG_W] = '0;
      dat_rsp_tag_d4[s*DTAG_W+DT_KIND_LSB+:DK_W] = ($urandom_range(1)) ? DK_EVB : DK_TRK;
      dat_rsp_data_d4[s*LINE_BITS+:LINE_BITS] = random_data();
      dat_rsp_ue_d4[s] = 1'b0;
    end

    // Fill lines from the trackers wait for room; ready is registered, so the
    // handshake at the next edge is known once valid is driven
    if (m.trk_line == null && traffic_on && ($urandom_range(99) < fill_pct)) begin
      m.trk_line = new_line(s, 1'b0, fill_dest_limit);
      m.trk_line.p0_cycle = -1;
      m.trk_line.d4_cycle = -1;
    end
    trk_dout_valid[s] = (m.trk_line != null);
    if (m.trk_line != null) begin
      int number;
      number = 0;
      foreach (expected[k]) if (expected[k] == m.trk_line) number = k & 2047;
      trk_dout_tag[s*DTAG_W+:DTAG_W] = m.tag_of(m.trk_line, DK_TRK, number);
      trk_dout_data[s*LINE_BITS+:LINE_BITS] = m.trk_line.data;
      trk_dout_err[s] = m.trk_line.err;
      if (dout_trk_ready[s]) m.trk_line = null;
    end
  endtask

  // Cores take the beats, check each line and return their credits
  task automatic drive_cores();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_ddat_valid[c]) begin
        logic [DDAT_W-1:0] f;
        int s;
        int k;
        f = core_ddat_flit[c*DDAT_W+:DDAT_W];
        s = int'(f[DDAT_SLICE_LSB+:MSG_SLICE_W]);
        k = key_of(s, f);
        if (core_held[c] >= credit_init) fail($sformatf("core %0d got a beat without a credit", c));
        core_held[c]++;
        core_release[c].push_back(cyc + credit_delay);
        if (!f[DDAT_BEAT_BIT]) begin
          core_beat0[c] = f[DDAT_DATA_LSB+:MSG_DATA_W];
          core_beat0_key[c] = k;
          if (!expected.exists(k)) begin
            fail($sformatf("core %0d got a line nobody sent (slice %0d key %0h)", c, s, k));
          end else begin
            line_item item;
            item = expected[k];
            if (item.dest != c)
              fail($sformatf("line for core %0d arrived at core %0d", item.dest, c));
            if (f[DDAT_ERR_BIT] !== item.err || f[DDAT_OP_LSB] !== item.op)
              fail($sformatf(
                   "core %0d line flags err %0b op %0b, expected %0b %0b",
                   c,
                   f[DDAT_ERR_BIT],
                   f[DDAT_OP_LSB],
                   item.err,
                   item.op
                   ));
            if (item.hit) begin
              int lat;
              lat = cyc - item.d4_cycle;
              hits_done++;
              hit_lat_sum += lat;
              if (lat < hit_lat_min) hit_lat_min = lat;
              if (lat > hit_lat_max) hit_lat_max = lat;
              if (lat < 2) fail($sformatf("hit reached core %0d %0d cycles after D4", c, lat));
            end else begin
              fills_done++;
            end
          end
        end else begin
          if (core_beat0_key[c] != k || !expected.exists(k)) begin
            fail($sformatf("core %0d beat 1 belongs to another line", c));
          end else begin
            if ({f[DDAT_DATA_LSB+:MSG_DATA_W], core_beat0[c]} !== expected[k].data)
              fail($sformatf("core %0d line data differs (slice %0d)", c, s));
            expected.delete(k);
            lines_done++;
          end
        end
      end

      // Initial credits first, then one per freed beat
      core_ddat_credit[c] = 1'b0;
      if (core_init_left[c] > 0) begin
        core_ddat_credit[c] = 1'b1;
        core_init_left[c]--;
      end else if (core_release[c].size() != 0 && core_release[c][0] <= cyc) begin
        core_ddat_credit[c] = 1'b1;
        void'(core_release[c].pop_front());
        core_held[c]--;
      end
    end
    if (stash_ddat_valid) fail("data sent to the stash destination");
  endtask

  always @(negedge clk) begin
    if (running) begin
      drive_cores();
      for (int s = 0; s < NUM_SLICES; s++) begin
        busy[s] += slice_dout_valid[s] && (cyc >= MEASURE_START) && (cyc < CYCLES);
        drive_slice(s);
      end
      cyc++;
    end
  end

  initial begin
    int busy_min;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    fill_dest_limit = NUM_CORES;
    case (test_name)
      // Single hits far apart: every first beat meets the fixed timing
      "latency": begin
        read_pct = 100;
        hit_pct = 100;
        keep_pct = 0;
        fill_pct = 0;
        credit_init = 2;
        credit_delay = 1;
      end
      // Hits at one per two cycles in every slice
      "saturate": begin
        read_pct = 50;
        hit_pct = 100;
        keep_pct = 0;
        fill_pct = 0;
        credit_init = 8;
        credit_delay = 1;
      end
      // Hits, fills, kept reservations and slow cores together
      "random": begin
        read_pct = 40;
        hit_pct = 60;
        keep_pct = 30;
        fill_pct = 20;
        credit_init = $urandom_range(15, 2);
        credit_delay = $urandom_range(10, 1);
      end
      // Fills stream to half the cores while hits go everywhere
      "mixed": begin
        read_pct = 30;
        hit_pct = 100;
        keep_pct = 0;
        fill_pct = 60;
        credit_init = 8;
        credit_delay = 2;
        fill_dest_limit = (NUM_CORES > 1) ? NUM_CORES / 2 : 1;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    $display("[dout] test %s, %0d slices, %0d cores", test_name, NUM_SLICES, NUM_CORES);

    for (int s = 0; s < NUM_SLICES; s++) begin
      stim[s] = new(s);
      busy[s] = 0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_held[c] = 0;
      core_init_left[c] = credit_init;
      core_beat0_key[c] = -1;
    end
    errors = 0;
    lines_done = 0;
    hits_done = 0;
    fills_done = 0;
    hit_lat_min = 1 << 30;
    hit_lat_max = 0;
    hit_lat_sum = 0;
    cyc = 0;
    running = 1'b0;
    traffic_on = 1'b0;
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    core_ddat_credit = '0;
    ing_rb_reserve = '0;
    pipe_rb_release_p4 = '0;
    trk_rb_release = '0;
    dat_pre_valid_d3 = '0;
    dat_pre_tag_d3 = '0;
    dat_rsp_valid_d4 = '0;
    dat_rsp_tag_d4 = '0;
    dat_rsp_data_d4 = '0;
    dat_rsp_ue_d4 = '0;
    trk_dout_valid = '0;
    trk_dout_tag = '0;
    trk_dout_data = '0;
    trk_dout_err = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    running = 1'b1;
    wait (cyc == 50);
    traffic_on = 1'b1;
    $display("[dout] cycle %0d: traffic starts", cyc);
    wait (cyc == CYCLES);
    traffic_on = 1'b0;
    $display("[dout] cycle %0d: traffic stops, draining", cyc);
    wait (cyc == CYCLES + DRAIN);
    running = 1'b0;

    if (expected.size() != 0) begin
      int shown;
      shown = 0;
      fail($sformatf("%0d lines never arrived", expected.size()));
      foreach (expected[k]) begin
        if (shown < 8)
          $display(
              "[dout] missing: slice %0d dest %0d hit %0b d4 %0d",
              expected[k].slice,
              expected[k].dest,
              expected[k].hit,
              expected[k].d4_cycle
          );
        shown++;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (stim[s].keep_release_at.size() != 0) fail($sformatf("slice %0d kept reservations", s));
    end
    if (hits_done != 0) begin
      $display("[dout] %0d hits: first beat %0d to %0d cycles after D4, mean %0.2f", hits_done,
               hit_lat_min, hit_lat_max, 1.0 * hit_lat_sum / hits_done);
    end
    $display("[dout] %0d lines delivered, %0d fills", lines_done, fills_done);

    // Unloaded, the first beat is at the core port two cycles after D4 (P0 + 10)
    if (test_name == "latency" && (hit_lat_max != 2 || hit_lat_min != 2))
      fail(
          $sformatf(
          "unloaded hit first beat %0d to %0d cycles after D4, expected 2", hit_lat_min, hit_lat_max
          ));
    if (test_name == "saturate") begin
      busy_min = CYCLES;
      for (int s = 0; s < NUM_SLICES; s++) begin
        $display("[dout] slice %0d data-out busy %0.1f%%", s,
                 100.0 * busy[s] / (CYCLES - MEASURE_START));
        if (busy[s] < busy_min) busy_min = busy[s];
      end
      $display("[dout] lowest data-out busy %0.1f%% (target 90%%)",
               100.0 * busy_min / (CYCLES - MEASURE_START));
      if (busy_min * 10 < (CYCLES - MEASURE_START) * 9) fail("data-out busy below 90%");
    end

    $display("[dout] %0d errors", errors);
    if (errors == 0 && lines_done > 50) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

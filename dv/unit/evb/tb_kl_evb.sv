// Eviction buffer and memory master unit testbench

`timescale 1ns / 1ps

module tb_kl_evb;

  parameter NUM_SLICES = 8;
  parameter NUM_SETS = 256;
  parameter NUM_WAYS = 16;
  parameter NUM_CORES = 16;
  parameter CYCLES = 20000;

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  localparam DRAIN = 3000;

  logic                  clk;
  logic                  rst_n;
  logic [           2:0] cfg_slice_id;

  // Tracker and pipeline side
  logic                  trk_evb_alloc_valid;
  logic [    LINE_W-1:0] trk_evb_alloc_line;
  logic                  evb_alloc_ready;
  logic [     EVB_W-1:0] evb_alloc_idx;
  logic                  trk_evb_wr_valid;
  logic [     EVB_W-1:0] trk_evb_wr_idx;
  logic [ LINE_BITS-1:0] trk_evb_wr_data;
  logic                  evb_trk_wr_ready;
  logic                  dat_rsp_valid_d4;
  logic [    DTAG_W-1:0] dat_rsp_tag_d4;
  logic [ LINE_BITS-1:0] dat_rsp_data_d4;
  logic                  trk_evb_commit_valid;
  logic [     EVB_W-1:0] trk_evb_commit_idx;
  logic                  trk_evb_commit_drop;
  logic                  evb_free_valid;
  logic [     EVB_W-1:0] evb_free_idx;
  logic                  pipe_cmp_valid_p1;
  logic [    LINE_W-1:0] pipe_cmp_line_p1;
  logic                  evb_cmp_hit_p2;
  logic [     EVB_W-1:0] evb_cmp_idx_p2;
  logic [   EVB_NUM-1:0] evb_busy;
  logic                  evb_ev_writeback;
  logic                  evb_err_valid;
  logic [ERR_TYPE_W-1:0] evb_err_type;
  logic [     SET_W-1:0] evb_err_set;
  logic [     WAY_W-1:0] evb_err_way;
  logic [    LINE_W-1:0] evb_err_line;
  logic [ ERR_SYN_W-1:0] evb_err_syn;
  logic                  trk_ar_valid;
  logic [     TRK_W-1:0] trk_ar_id;
  logic [    LINE_W-1:0] trk_ar_line;
  logic                  axim_ar_ready;
  logic                  axim_r_valid;
  logic [     TRK_W-1:0] axim_r_id;
  logic                  axim_r_beat;
  logic [ BEAT_BITS-1:0] axim_r_data;
  logic                  axim_r_err;
  logic [           1:0] axim_r_resp;

  // Between the two units
  logic                  evb_aw_valid;
  logic [     EVB_W-1:0] evb_aw_idx;
  logic [    LINE_W-1:0] evb_aw_line;
  logic                  axim_aw_ready;
  logic                  evb_w_valid;
  logic [ BEAT_BITS-1:0] evb_w_data;
  logic [BEAT_BYTES-1:0] evb_w_strb;
  logic                  evb_w_last;
  logic                  axim_w_ready;
  logic                  axim_b_valid;
  logic [     EVB_W-1:0] axim_b_id;
  logic                  axim_b_err;
  logic [           1:0] axim_b_resp;

  // AXI4
  logic                  mem_arvalid;
  logic                  mem_arready;
  logic [           5:0] mem_arid;
  logic [          43:0] mem_araddr;
  logic [           7:0] mem_arlen;
  logic [           2:0] mem_arsize;
  logic [           1:0] mem_arburst;
  logic                  mem_rvalid;
  logic                  mem_rready;
  logic [           5:0] mem_rid;
  logic [         255:0] mem_rdata;
  logic [           1:0] mem_rresp;
  logic                  mem_rlast;
  logic                  mem_awvalid;
  logic                  mem_awready;
  logic [           5:0] mem_awid;
  logic [          43:0] mem_awaddr;
  logic [           7:0] mem_awlen;
  logic [           2:0] mem_awsize;
  logic [           1:0] mem_awburst;
  logic                  mem_wvalid;
  logic                  mem_wready;
  logic [         255:0] mem_wdata;
  logic [          31:0] mem_wstrb;
  logic                  mem_wlast;
  logic                  mem_bvalid;
  logic                  mem_bready;
  logic [           5:0] mem_bid;
  logic [           1:0] mem_bresp;

  kl_evb #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_evb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_evb_alloc_valid (trk_evb_alloc_valid),
      .trk_evb_alloc_line  (trk_evb_alloc_line),
      .evb_alloc_ready     (evb_alloc_ready),
      .evb_alloc_idx       (evb_alloc_idx),
      .trk_evb_wr_valid    (trk_evb_wr_valid),
      .trk_evb_wr_idx      (trk_evb_wr_idx),
      .trk_evb_wr_data     (trk_evb_wr_data),
      .trk_evb_wr_strb     ('1),
      .evb_trk_wr_ready    (evb_trk_wr_ready),
      .dat_rsp_valid_d4    (dat_rsp_valid_d4),
      .dat_rsp_tag_d4      (dat_rsp_tag_d4),
      .dat_rsp_data_d4     (dat_rsp_data_d4),
      .trk_evb_commit_valid(trk_evb_commit_valid),
      .trk_evb_commit_idx  (trk_evb_commit_idx),
      .trk_evb_commit_drop (trk_evb_commit_drop),
      .evb_free_valid      (evb_free_valid),
      .evb_free_idx        (evb_free_idx),
      .evb_free_err        (),
      .pipe_cmp_valid_p1   (pipe_cmp_valid_p1),
      .pipe_cmp_line_p1    (pipe_cmp_line_p1),
      .evb_cmp_hit_p2      (evb_cmp_hit_p2),
      .evb_cmp_idx_p2      (evb_cmp_idx_p2),
      .evb_busy            (evb_busy),
      .evb_aw_valid        (evb_aw_valid),
      .evb_aw_idx          (evb_aw_idx),
      .evb_aw_line         (evb_aw_line),
      .axim_aw_ready       (axim_aw_ready),
      .evb_w_valid         (evb_w_valid),
      .evb_w_data          (evb_w_data),
      .evb_w_strb          (evb_w_strb),
      .evb_w_last          (evb_w_last),
      .axim_w_ready        (axim_w_ready),
      .axim_b_valid        (axim_b_valid),
      .axim_b_id           (axim_b_id),
      .axim_b_err          (axim_b_err),
      .axim_b_resp         (axim_b_resp),
      .evb_ev_writeback    (evb_ev_writeback),
      .evb_err_valid       (evb_err_valid),
      .evb_err_type        (evb_err_type),
      .evb_err_set         (evb_err_set),
      .evb_err_way         (evb_err_way),
      .evb_err_line        (evb_err_line),
      .evb_err_syn         (evb_err_syn)
  );

  kl_axim #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_axim (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_slice_id (cfg_slice_id),
      .trk_ar_valid (trk_ar_valid),
      .trk_ar_id    (trk_ar_id),
      .trk_ar_line  (trk_ar_line),
      .axim_ar_ready(axim_ar_ready),
      .axim_r_valid (axim_r_valid),
      .axim_r_id    (axim_r_id),
      .axim_r_beat  (axim_r_beat),
      .axim_r_data  (axim_r_data),
      .axim_r_err   (axim_r_err),
      .axim_r_resp  (axim_r_resp),
      .evb_aw_valid (evb_aw_valid),
      .evb_aw_idx   (evb_aw_idx),
      .evb_aw_line  (evb_aw_line),
      .axim_aw_ready(axim_aw_ready),
      .evb_w_valid  (evb_w_valid),
      .evb_w_data   (evb_w_data),
      .evb_w_strb   (evb_w_strb),
      .evb_w_last   (evb_w_last),
      .axim_w_ready (axim_w_ready),
      .axim_b_valid (axim_b_valid),
      .axim_b_id    (axim_b_id),
      .axim_b_err   (axim_b_err),
      .axim_b_resp  (axim_b_resp),
      .mem_arvalid  (mem_arvalid),
      .mem_arready  (mem_arready),
      .mem_arid     (mem_arid),
      .mem_araddr   (mem_araddr),
      .mem_arlen    (mem_arlen),
      .mem_arsize   (mem_arsize),
      .mem_arburst  (mem_arburst),
      .mem_rvalid   (mem_rvalid),
      .mem_rready   (mem_rready),
      .mem_rid      (mem_rid),
      .mem_rdata    (mem_rdata),
      .mem_rresp    (mem_rresp),
      .mem_rlast    (mem_rlast),
      .mem_awvalid  (mem_awvalid),
      .mem_awready  (mem_awready),
      .mem_awid     (mem_awid),
      .mem_awaddr   (mem_awaddr),
      .mem_awlen    (mem_awlen),
      .mem_awsize   (mem_awsize),
      .mem_awburst  (mem_awburst),
      .mem_wvalid   (mem_wvalid),
      .mem_wready   (mem_wready),
      .mem_wdata    (mem_wdata),
      .mem_wstrb    (mem_wstrb),
      .mem_wlast    (mem_wlast),
      .mem_bvalid   (mem_bvalid),
      .mem_bready   (mem_bready),
      .mem_bid      (mem_bid),
      .mem_bresp    (mem_bresp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef enum {
    E_FREE,
    E_ALLOC,
    E_WRITING,
    E_WRITTEN,
    E_COMMITTED,
    E_SENT,
    E_FREEING
  } entry_state_t;

  // One eviction-buffer entry as the trackers see it
  class evb_entry;
    entry_state_t state;
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    int ready_cycle;
    bit dropped;
  endclass

  // A read burst the memory still owes
  class read_burst;
    int id;
    logic [43:0] addr;
    int due;
  endclass

  // A write the memory has taken and will answer
  class write_burst;
    int id;
    logic [43:0] addr;
    logic [LINE_BITS-1:0] data;
    int beats;
    int due;
    bit err;
  endclass

  // Expected behaviour of both units and the checks against it
  class evb_scoreboard;
    int errors;
    int checks;
    evb_entry entries[EVB_NUM];
    int commit_order[$];
    write_burst aw_seen[$];
    logic [BEAT_BITS-1:0] w_data[$];
    logic [BEAT_BYTES-1:0] w_strb[$];
    bit w_last[$];
    write_burst b_pending[$];
    bit err_expect[$];
    logic [LINE_W-1:0] err_line_expect[$];
    int frees_expected[$];
    read_burst ar_pending[$];
    read_burst r_active;
    int r_beat;
    bit read_out[TRK_NUM];
    logic [BEAT_BITS-1:0] r_expect_data[$];
    int r_expect_id[$];
    int r_expect_beat[$];
    bit r_expect_err[$];
    int lines_written;
    int lines_dropped;
    int mem_errors_sent;
    int reads_done;
    int cmp_hits;
    int drop_compares;

    function new();
      foreach (entries[i]) begin
        entries[i] = new();
        entries[i].state = E_FREE;
      end
    endfunction

    function void fail(string msg);
      $error("[evb] %s", msg);
      errors++;
    endfunction

    function bit line_in_use(logic [LINE_W-1:0] line);
      foreach (entries[i]) if (entries[i].state != E_FREE && entries[i].line == line) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  evb_scoreboard sb;
  string test_name;
  int cyc;
  bit running;
  bit traffic_on;
  int ready_pct;
  int b_err_pct;
  int r_err_pct;
  int mem_latency;
  bit cmp_pending;
  bit cmp_expect_hit;
  int cmp_expect_idx;
  bit drop_last;
  logic [LINE_W-1:0] drop_last_line;

  function automatic logic [LINE_BITS-1:0] random_line_data();
    logic [LINE_BITS-1:0] v;
    for (int i = 0; i < LINE_BITS / 32; i++) v[i*32+:32] = $urandom();
    return v;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    return {$urandom(), $urandom()};
  endfunction

  // Check the compare answer of the previous cycle, then ask a new one
  task automatic step_compare();
    if (cmp_pending) begin
      sb.checks++;
      if (evb_cmp_hit_p2 !== cmp_expect_hit ||
          (cmp_expect_hit && evb_cmp_idx_p2 !== EVB_W'(cmp_expect_idx)))
        sb.fail($sformatf(
                "compare: hit %0b idx %0d, expected hit %0b idx %0d",
                evb_cmp_hit_p2,
                evb_cmp_idx_p2,
                cmp_expect_hit,
                cmp_expect_idx
                ));
      sb.cmp_hits += cmp_expect_hit;
    end
    pipe_cmp_valid_p1 = ($urandom_range(99) < 70);
    cmp_pending = pipe_cmp_valid_p1;
    cmp_expect_hit = 1'b0;
    cmp_expect_idx = 0;
    pipe_cmp_line_p1 = random_line();
    if ($urandom_range(99) < 60) begin
      int busy[$];
      foreach (sb.entries[i]) if (sb.entries[i].state != E_FREE) busy.push_back(i);
      if (busy.size() != 0) pipe_cmp_line_p1 = sb.entries[busy[$urandom_range(busy.size()-1)]].line;
    end

    // Look up every dropped line in the cycle after its drop, when the entry
    // is still busy but must no longer match
    if (drop_last) begin
      pipe_cmp_valid_p1 = 1'b1;
      cmp_pending = 1'b1;
      pipe_cmp_line_p1 = drop_last_line;
      sb.drop_compares++;
    end

    foreach (sb.entries[i]) begin
      if (sb.entries[i].state != E_FREE && !sb.entries[i].dropped &&
          sb.entries[i].line == pipe_cmp_line_p1) begin
        cmp_expect_hit = 1'b1;
        cmp_expect_idx = i;
      end
    end
  endtask

  // Busy flags and the free pulse against the model
  task automatic step_free();
    for (int i = 0; i < EVB_NUM; i++) begin
      if (evb_busy[i] !== (sb.entries[i].state != E_FREE))
        sb.fail($sformatf(
                "entry %0d busy %0b, model state %s", i, evb_busy[i], sb.entries[i].state.name()));
    end
    if (evb_free_valid) begin
      int idx[$];
      sb.checks++;
      idx = sb.frees_expected.find_first_index(x) with (x == int'(evb_free_idx));
      if (idx.size() == 0) begin
        sb.fail($sformatf("entry %0d freed without a write response or drop", evb_free_idx));
      end else begin
        sb.frees_expected.delete(idx[0]);
        sb.entries[evb_free_idx].state = E_FREE;
      end
    end
    if (evb_err_valid) begin
      sb.checks++;
      if (sb.err_expect.size() == 0) begin
        sb.fail("write error logged without an error response");
      end else begin
        if (evb_err_type !== ERR_MEM_WR || evb_err_line !== sb.err_line_expect[0] ||
            evb_err_set !== sb.err_line_expect[0][SLICE_BITS+:SET_W])
          sb.fail($sformatf(
                  "write error logged as type %0d line %h, expected line %h",
                  evb_err_type,
                  evb_err_line,
                  sb.err_line_expect[0]
                  ));
        void'(sb.err_expect.pop_front());
        void'(sb.err_line_expect.pop_front());
      end
    end
  endtask

  // Tracker side: reserve, fill from D4 or the tracker, commit or drop
  task automatic step_trackers();
    int writable[$];
    int committable[$];

    // Reserve an entry for a fresh line
    trk_evb_alloc_valid = 1'b0;
    if (traffic_on && evb_alloc_ready && ($urandom_range(99) < 40)) begin
      logic [LINE_W-1:0] line;
      line = random_line();
      if (!sb.line_in_use(line)) begin
        if (sb.entries[evb_alloc_idx].state != E_FREE)
          sb.fail($sformatf("entry %0d offered while in use", evb_alloc_idx));
        trk_evb_alloc_valid = 1'b1;
        trk_evb_alloc_line = line;
        sb.entries[evb_alloc_idx].state = E_ALLOC;
        sb.entries[evb_alloc_idx].line = line;
        sb.entries[evb_alloc_idx].dropped = 1'b0;
      end
    end

    foreach (sb.entries[i]) begin
      if (sb.entries[i].state == E_ALLOC && !(trk_evb_alloc_valid && evb_alloc_idx == i))
        writable.push_back(i);
      if (sb.entries[i].state == E_WRITTEN && sb.entries[i].ready_cycle <= cyc)
        committable.push_back(i);
    end
    writable.shuffle();
    committable.shuffle();

    // Victim data from an array read at D4
    dat_rsp_valid_d4 = 1'b0;
    dat_rsp_tag_d4   = '0;
    if (writable.size() != 0 && ($urandom_range(99) < 40)) begin
      int e;
      e = writable.pop_front();
      dat_rsp_valid_d4 = 1'b1;
      dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] = DK_EVB;
      dat_rsp_tag_d4[DT_EVB_LSB+:EVB_W] = e;
      dat_rsp_tag_d4[DT_TRK_LSB+:TRK_W] = $urandom();
      sb.entries[e].data = random_line_data();
      dat_rsp_data_d4 = sb.entries[e].data;
      sb.entries[e].state = E_WRITTEN;
      sb.entries[e].ready_cycle = cyc + 1;
    end else if ($urandom_range(99) < 20) begin
      // Lines for other units pass by
      dat_rsp_valid_d4 = 1'b1;
      dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] = ($urandom_range(1)) ? DK_CORE : DK_TRK;
      dat_rsp_tag_d4[DT_EVB_LSB+:EVB_W] = $urandom();
      dat_rsp_data_d4 = random_line_data();
    end

    // Snoop data written by a tracker
    trk_evb_wr_valid = 1'b0;
    if (writable.size() != 0 && evb_trk_wr_ready && ($urandom_range(99) < 50)) begin
      int e;
      e = writable.pop_front();
      trk_evb_wr_valid = 1'b1;
      trk_evb_wr_idx = e;
      sb.entries[e].data = random_line_data();
      trk_evb_wr_data = sb.entries[e].data;
      sb.entries[e].state = E_WRITTEN;
      sb.entries[e].ready_cycle = cyc + 1 + $urandom_range(1);
    end

    // Commit a written entry, or drop one that never got data
    trk_evb_commit_valid = 1'b0;
    trk_evb_commit_drop  = 1'b0;
    drop_last = 1'b0;
    if (writable.size() != 0 && ($urandom_range(99) < 3)) begin
      int e;
      e = writable.pop_front();
      trk_evb_commit_valid = 1'b1;
      trk_evb_commit_drop = 1'b1;
      trk_evb_commit_idx = e;
      drop_last = 1'b1;
      drop_last_line = sb.entries[e].line;
      sb.entries[e].state = E_FREEING;
      sb.entries[e].dropped = 1'b1;
      sb.frees_expected.push_back(e);
      sb.lines_dropped++;
    end else if (committable.size() != 0 && ($urandom_range(99) < 60)) begin
      int e;
      e = committable.pop_front();
      trk_evb_commit_valid = 1'b1;
      trk_evb_commit_idx = e;
      sb.entries[e].state = E_COMMITTED;
      sb.commit_order.push_back(e);
    end
  endtask

  // Memory write side: AW, both W beats, then B after a while
  task automatic step_mem_write();
    mem_awready = ($urandom_range(99) < ready_pct);
    mem_wready  = ($urandom_range(99) < ready_pct);

    if (mem_awvalid && mem_awready) begin
      write_burst w;
      int e;
      sb.checks++;
      w = new();
      w.id = int'(mem_awid);
      w.addr = mem_awaddr;
      w.beats = 0;
      if (sb.commit_order.size() == 0) begin
        sb.fail($sformatf("write of entry %0d was never committed", mem_awid));
      end else begin
        e = sb.commit_order.pop_front();
        if (e != w.id) sb.fail($sformatf("write of entry %0d out of order, expected %0d", w.id, e));
        if (w.addr !== {sb.entries[w.id].line, 6'd0})
          sb.fail($sformatf(
                  "entry %0d written to %h, expected line %h", w.id, w.addr, sb.entries[w.id].line
                  ));
        sb.entries[w.id].state = E_SENT;
      end
      if (mem_awlen !== 8'd1 || mem_awsize !== 3'd5 || mem_awburst !== 2'd1)
        sb.fail("write burst is not two 32-byte INCR beats");
      sb.aw_seen.push_back(w);
    end

    // Data may run ahead of its address, so pair them in order
    if (mem_wvalid && mem_wready) begin
      sb.w_data.push_back(mem_wdata);
      sb.w_strb.push_back(mem_wstrb);
      sb.w_last.push_back(mem_wlast);
    end
    while (sb.aw_seen.size() != 0 && sb.w_data.size() >= 2) begin
      write_burst w;
      w = sb.aw_seen.pop_front();
      for (int b = 0; b < 2; b++) begin
        sb.checks++;
        if (sb.w_data[0] !== sb.entries[w.id].data[b*BEAT_BITS+:BEAT_BITS])
          sb.fail($sformatf("entry %0d beat %0d data differs", w.id, b));
        if (sb.w_strb[0] !== '1)
          sb.fail($sformatf("entry %0d beat %0d strobes %h", w.id, b, sb.w_strb[0]));
        if (sb.w_last[0] !== (b == 1))
          sb.fail($sformatf("entry %0d beat %0d wlast wrong", w.id, b));
        void'(sb.w_data.pop_front());
        void'(sb.w_strb.pop_front());
        void'(sb.w_last.pop_front());
      end
      w.due = cyc + $urandom_range(mem_latency, 1);
      w.err = ($urandom_range(99) < b_err_pct);
      sb.b_pending.push_back(w);
      sb.lines_written++;
    end

    // Answer one write per cycle once it is due, in any order
    mem_bvalid = 1'b0;
    if (sb.b_pending.size() != 0) begin
      int pick;
      pick = $urandom_range(sb.b_pending.size() - 1);
      if (sb.b_pending[pick].due <= cyc) begin
        write_burst w;
        w = sb.b_pending[pick];
        sb.b_pending.delete(pick);
        mem_bvalid = 1'b1;
        mem_bid = w.id;
        mem_bresp = w.err ? 2'b10 : 2'b00;
        if (!mem_bready) sb.fail("BREADY low after reset");
        sb.entries[w.id].state = E_FREEING;
        sb.frees_expected.push_back(w.id);
        if (w.err) begin
          sb.err_expect.push_back(1'b1);
          sb.err_line_expect.push_back(sb.entries[w.id].line);
          sb.mem_errors_sent++;
        end
      end
    end
  endtask

  // Memory read side: AR, then the two beats of one burst back to back
  task automatic step_mem_read();
    // Issue reads for trackers with none outstanding
    if (!(trk_ar_valid && !axim_ar_ready)) begin
      trk_ar_valid = 1'b0;
      if (traffic_on && ($urandom_range(99) < 30)) begin
        int id;
        id = $urandom_range(TRK_NUM - 1);
        if (!sb.read_out[id]) begin
          trk_ar_valid = 1'b1;
          trk_ar_id = id;
          trk_ar_line = random_line();
        end
      end
    end
    if (trk_ar_valid && axim_ar_ready) sb.read_out[trk_ar_id] = 1'b1;

    mem_arready = ($urandom_range(99) < ready_pct);
    if (mem_arvalid && mem_arready) begin
      read_burst r;
      sb.checks++;
      r = new();
      r.id = int'(mem_arid);
      r.addr = mem_araddr;
      r.due = cyc + $urandom_range(mem_latency, 1);
      if (mem_arlen !== 8'd1 || mem_arsize !== 3'd5 || mem_arburst !== 2'd1 ||
          mem_araddr[5:0] !== 6'd0)
        sb.fail("read burst is not two aligned 32-byte INCR beats");
      sb.ar_pending.push_back(r);
    end

    mem_rvalid = 1'b0;
    if (sb.r_active == null && sb.ar_pending.size() != 0) begin
      int pick;
      pick = $urandom_range(sb.ar_pending.size() - 1);
      if (sb.ar_pending[pick].due <= cyc) begin
        sb.r_active = sb.ar_pending[pick];
        sb.ar_pending.delete(pick);
        sb.r_beat = 0;
      end
    end
    if (sb.r_active != null && ($urandom_range(99) < 80)) begin
      logic [BEAT_BITS-1:0] d;
      bit err;
      d = random_line_data();
      err = ($urandom_range(99) < r_err_pct);
      mem_rvalid = 1'b1;
      mem_rid = sb.r_active.id;
      mem_rdata = d;
      mem_rresp = err ? 2'b10 : 2'b00;
      mem_rlast = (sb.r_beat == 1);
      if (!mem_rready) sb.fail("RREADY low after reset");
      sb.r_expect_data.push_back(d);
      sb.r_expect_id.push_back(sb.r_active.id);
      sb.r_expect_beat.push_back(sb.r_beat);
      sb.r_expect_err.push_back(err);
      sb.r_beat++;
      if (sb.r_beat == 2) sb.r_active = null;
    end
  endtask

  // Read beats handed to the trackers
  task automatic check_read_beats();
    if (axim_r_valid) begin
      sb.checks++;
      if (sb.r_expect_id.size() == 0) begin
        sb.fail("read beat without a memory beat");
      end else begin
        if (axim_r_id !== TRK_W'(sb.r_expect_id[0]) || axim_r_beat !== sb.r_expect_beat[0][0] ||
            axim_r_data !== sb.r_expect_data[0] || axim_r_err !== sb.r_expect_err[0])
          sb.fail($sformatf(
                  "read beat id %0d beat %0d err %0b, expected id %0d beat %0d err %0b",
                  axim_r_id,
                  axim_r_beat,
                  axim_r_err,
                  sb.r_expect_id[0],
                  sb.r_expect_beat[0],
                  sb.r_expect_err[0]
                  ));
        if (sb.r_expect_beat[0] == 1) begin
          sb.read_out[sb.r_expect_id[0]] = 1'b0;
          sb.reads_done++;
        end
        void'(sb.r_expect_id.pop_front());
        void'(sb.r_expect_beat.pop_front());
        void'(sb.r_expect_data.pop_front());
        void'(sb.r_expect_err.pop_front());
      end
    end
  endtask

  always @(negedge clk) begin
    if (running) begin
      check_read_beats();
      step_free();
      step_compare();
      step_mem_write();
      step_trackers();
      step_mem_read();
      cyc++;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    case (test_name)
      "random": begin
        ready_pct   = 70;
        b_err_pct   = 5;
        r_err_pct   = 5;
        mem_latency = 120;
      end
      "stream": begin
        ready_pct   = 100;
        b_err_pct   = 0;
        r_err_pct   = 0;
        mem_latency = 4;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    $display("[evb] test %s", test_name);

    sb = new();
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    running = 1'b0;
    traffic_on = 1'b0;
    cyc = 0;
    cmp_pending = 1'b0;
    drop_last = 1'b0;
    cfg_slice_id = 3'd0;
    trk_evb_alloc_valid = 1'b0;
    trk_evb_wr_valid = 1'b0;
    dat_rsp_valid_d4 = 1'b0;
    trk_evb_commit_valid = 1'b0;
    trk_evb_commit_drop = 1'b0;
    pipe_cmp_valid_p1 = 1'b0;
    trk_ar_valid = 1'b0;
    mem_arready = 1'b0;
    mem_rvalid = 1'b0;
    mem_awready = 1'b0;
    mem_wready = 1'b0;
    mem_bvalid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    running = 1'b1;
    traffic_on = 1'b1;
    $display("[evb] traffic starts");

    wait (cyc == CYCLES);
    traffic_on = 1'b0;
    $display("[evb] cycle %0d: traffic stops, draining", cyc);

    // Commit whatever is still open so that everything drains
    wait (cyc == CYCLES + DRAIN);
    running = 1'b0;
    foreach (sb.entries[i]) begin
      if (sb.entries[i].state != E_FREE && sb.entries[i].state != E_ALLOC)
        sb.fail($sformatf("entry %0d stuck in %s", i, sb.entries[i].state.name()));
    end
    if (sb.r_expect_id.size() != 0 || sb.ar_pending.size() != 0 || sb.r_active != null)
      sb.fail("reads still outstanding");
    if (sb.err_expect.size() != 0) sb.fail("write errors not logged");

    $display("[evb] %0d lines written, %0d dropped, %0d write errors, %0d reads, %0d compare hits",
             sb.lines_written, sb.lines_dropped, sb.mem_errors_sent, sb.reads_done, sb.cmp_hits);
    $display("[evb] %0d lookups of a line in the cycle after its drop", sb.drop_compares);
    $display("[evb] %0d checks, %0d errors", sb.checks, sb.errors);
    if (sb.errors == 0 && sb.lines_written > 100 && sb.reads_done > 100 && sb.drop_compares > 10)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// Stash unit testbench

`timescale 1ns / 1ps

module tb_kl_stash;

  parameter NUM_SLICES = 8;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 8;
  parameter NUM_CORES = 4;

  `include "kl_params.vh"
  `include "kl_msg.vh"

  localparam WATCHDOG = 200000;
  localparam SLICE_QUEUE = 4;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // Ports
  logic                         clk;
  logic                         rst_n;
  logic [       NUM_SLICES-1:0] slice_init_done;
  logic [                  3:0] cfg_stash_class;
  logic                         awvalid;
  logic                         awready;
  logic [                  7:0] awid;
  logic [                 43:0] awaddr;
  logic [                  7:0] awlen;
  logic [                  2:0] awsize;
  logic [                  1:0] awburst;
  logic                         awuser;
  logic                         wvalid;
  logic                         wready;
  logic [                255:0] wdata;
  logic [                 31:0] wstrb;
  logic                         wlast;
  logic                         bvalid;
  logic                         bready;
  logic [                  7:0] bid;
  logic [                  1:0] bresp;
  logic                         arvalid;
  logic                         arready;
  logic [                  7:0] arid;
  logic [                 43:0] araddr;
  logic [                  7:0] arlen;
  logic [                  2:0] arsize;
  logic [                  1:0] arburst;
  logic                         rvalid;
  logic                         rready;
  logic [                  7:0] rid;
  logic [                255:0] rdata;
  logic [                  1:0] rresp;
  logic                         rlast;
  logic [       NUM_SLICES-1:0] stq_valid;
  logic [            STQ_W-1:0] stq_flit;
  logic [       NUM_SLICES-1:0] slice_stq_credit;
  logic [       NUM_SLICES-1:0] slice_stc_valid;
  logic [ NUM_SLICES*STC_W-1:0] slice_stc_flit;
  logic                         ddat_valid;
  logic [           DDAT_W-1:0] ddat_flit;
  logic                         ddat_credit;

  kl_stash #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_init_done  (slice_init_done),
      .cfg_stash_class  (cfg_stash_class),
      .stash_awvalid    (awvalid),
      .stash_awready    (awready),
      .stash_awid       (awid),
      .stash_awaddr     (awaddr),
      .stash_awlen      (awlen),
      .stash_awsize     (awsize),
      .stash_awburst    (awburst),
      .stash_awuser     (awuser),
      .stash_wvalid     (wvalid),
      .stash_wready     (wready),
      .stash_wdata      (wdata),
      .stash_wstrb      (wstrb),
      .stash_wlast      (wlast),
      .stash_bvalid     (bvalid),
      .stash_bready     (bready),
      .stash_bid        (bid),
      .stash_bresp      (bresp),
      .stash_arvalid    (arvalid),
      .stash_arready    (arready),
      .stash_arid       (arid),
      .stash_araddr     (araddr),
      .stash_arlen      (arlen),
      .stash_arsize     (arsize),
      .stash_arburst    (arburst),
      .stash_rvalid     (rvalid),
      .stash_rready     (rready),
      .stash_rid        (rid),
      .stash_rdata      (rdata),
      .stash_rresp      (rresp),
      .stash_rlast      (rlast),
      .stq_valid        (stq_valid),
      .stq_flit         (stq_flit),
      .slice_stq_credit (slice_stq_credit),
      .slice_stc_valid  (slice_stc_valid),
      .slice_stc_flit   (slice_stc_flit),
      .stash_ddat_valid (ddat_valid),
      .stash_ddat_flit  (ddat_flit),
      .stash_ddat_credit(ddat_credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test knobs
  string       test_name;
  int          n_write_bursts;
  int          n_read_bursts;
  int          n_ids;
  int          max_len;
  int          refuse_pct;
  int          wrap_pct;
  int          full_pct;
  int          zero_pct;
  int          hint_pct;
  int          aw_pct;
  int          w_pct;
  int          ar_pct;
  int          b_pct;
  int          r_pct;
  int          stq_pct;
  int          lat_min;
  int          lat_max;
  bit          err_on;
  bit          stream;
  int          reset_at;
  int          stall_slice;
  int          stall_target;
  int          force_slice;
  int          force_id;

  // Counters
  int          cycle;
  int          errors;
  int          checks;
  int          open_cycle;

  task automatic fail(string msg);
    $error("[stash] cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // Home slice, chunk by chunk as the specification words it
  function automatic int model_hash(logic [37:0] line);
    int sb;
    logic [43:0] pa;
    logic [2:0] mask;
    logic [2:0] home;
    sb = $clog2(NUM_SLICES);
    if (sb == 0) return 0;
    pa   = {line, 6'd0};
    mask = 3'((1 << sb) - 1);
    home = 3'(pa >> 6) & mask;
    for (int pos = 6 + sb; pos < 44; pos += sb) home ^= 3'(pa >> pos) & mask;
    return int'(home);
  endfunction

  // Read data and errors that the slice stand-ins answer with
  function automatic logic [255:0] mem_beat(logic [37:0] line, int half);
    logic [255:0] d;
    for (int k = 0; k < 8; k++) d[k*32+:32] = line[31:0] ^ (32'h9E37_79B9 * (k + 1 + 8 * half));
    return d;
  endfunction

  function automatic bit beat_error(logic [37:0] line, int half);
    return err_on && (((line[15:0] * 7 + half * 3) % 23) == 5);
  endfunction

  function automatic bit write_error(logic [37:0] line);
    return err_on && ((line[15:0] * 5) % 17 == 3);
  endfunction

  // Move a line onto a chosen home slice by its low bits
  function automatic logic [37:0] line_on(logic [37:0] line, int target);
    int sb;
    sb = $clog2(NUM_SLICES);
    if (sb == 0) return line;
    line[2:0] = line[2:0] ^ (3'(model_hash(line) ^ target) & 3'((1 << sb) - 1));
    return line;
  endfunction

  function automatic bit refused(logic [1:0] burst, logic [2:0] size, logic [7:0] len);
    if (size != 3'd5 || burst == 2'd0 || burst == 2'd3) return 1'b1;
    if (burst == 2'd2 && !(len == 1 || len == 3 || len == 7 || len == 15)) return 1'b1;
    return 1'b0;
  endfunction

  // Byte address of beat i, from the AXI rules
  function automatic logic [43:0] beat_pa(logic [43:0] addr, logic [7:0] len, logic [1:0] burst,
                                          int i);
    logic [43:0] a;
    logic [43:0] block;
    logic [43:0] base;
    a = {addr[43:5], 5'd0};
    if (burst == 2'd2) begin
      block = 44'(32 * (int'(len) + 1));
      base  = a & ~(block - 1);
      return base + ((a - base + 44'(32 * i)) % block);
    end
    return a + 44'(32 * i);
  endfunction

  // Expected line operations and responses
  typedef struct {
    int          burst;
    logic [37:0] line;
    logic [63:0] strb;
    logic [511:0] data;
    bit          hint;
  } wop_t;

  typedef struct {
    logic [7:0]   id;
    logic [255:0] data;
    logic [1:0]   resp;
    bit           last;
    bit           zero;
  } rbeat_t;

  typedef struct {
    int          handle;
    bit          write;
    logic [37:0] line;
    int          id;
    int          due;
  } pend_t;

  wop_t        wop_exp     [256][$];
  int          wb_ops      [$];
  int          wb_done     [$];
  bit          wb_err      [$];
  bit          wb_refused  [$];
  int          wb_w_end    [$];
  int          wb_line_end [$];
  bit          wb_empty    [$];
  int          b_exp       [256][$];
  int          id_prev_end [256];
  bit          id_busy     [256];
  int          id_of_handle[64];
  bit          handle_busy [64];
  logic [37:0] rop_exp     [$];
  rbeat_t      r_exp       [$];
  pend_t       pend        [NUM_SLICES][$];
  pend_t       slice_queue [NUM_SLICES][$];
  int          init_credits[NUM_SLICES];
  logic [37:0] ddat_lines  [$];
  int          ddat_handles[$];

  // Device-side queues
  typedef struct {
    logic [7:0]  id;
    logic [43:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    bit          user;
  } aw_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    bit           last;
    int           burst;
  } w_t;

  aw_t         aw_q        [$];
  w_t          w_q         [$];
  aw_t         ar_q        [$];

  // Statistics
  int          writes_sent;
  int          reads_sent;
  int          w_beats;
  int          w_first;
  int          w_last_cycle;
  int          max_busy_ids;
  int          max_busy_slices;
  int          lines_done;
  int          ddat_credits;
  int          b_seen;
  int          r_seen;

  // Build one write burst and its expected line operations
  task automatic make_write(int serial);
    aw_t a;
    int nbeats;
    bit wb_ref;
    int wb_count;
    int bidx;
    logic [63:0] seg_strb;
    logic [511:0] seg_data;
    bit seg_open;
    logic [37:0] seg_line;
    a.id = stream ? 8'(serial % n_ids) : 8'($urandom_range(0, n_ids - 1) * 37);
    if (force_id >= 0) a.id = 8'(force_id);
    a.addr = {$urandom(), $urandom()};
    a.addr[43:40] = 4'($urandom_range(0, 3));
    a.size = 3'd5;
    a.burst = ($urandom_range(0, 99) < wrap_pct) ? 2'd2 : 2'd1;
    a.user = ($urandom_range(0, 99) < hint_pct);
    if (a.burst == 2'd2) begin
      a.len = 8'((2 << $urandom_range(0, 3)) - 1);
    end else begin
      a.len = 8'($urandom_range(0, max_len - 1));
    end
    if (stream) begin
      a.addr[5:0] = 6'd0;
      a.burst = 2'd1;
      a.len = 8'(max_len - 1);
      a.user = 1'b1;
    end
    if (force_slice >= 0) begin
      a.addr = {line_on(a.addr[43:6], force_slice), 6'd0};
      a.burst = 2'd1;
      a.len = 8'd1;
    end
    if (force_slice < 0 && $urandom_range(0, 99) < refuse_pct) begin
      case ($urandom_range(0, 3))
        0: a.burst = 2'd0;
        1: a.burst = 2'd3;
        2: a.size = 3'($urandom_range(0, 4));
        default: begin
          a.burst = 2'd2;
          a.len = 8'd2;
        end
      endcase
    end
    nbeats = int'(a.len) + 1;
    wb_ref = refused(a.burst, a.size, a.len);
    wb_count = 0;
    bidx = wb_ops.size();
    seg_open = 1'b0;
    wb_empty.push_back(1'b0);
    for (int i = 0; i < nbeats; i++) begin
      w_t w;
      logic [43:0] pa;
      int half;
      int kind;
      w.data = {serial[15:0], 8'(i), 8'(a.id), 224'({$urandom(), $urandom(), $urandom()})};
      kind = $urandom_range(0, 99);
      if (kind < full_pct) w.strb = '1;
      else if (kind < full_pct + zero_pct) w.strb = '0;
      else w.strb = $urandom();
      w.last = (i == nbeats - 1);
      w.burst = bidx;
      w_q.push_back(w);
      if (wb_ref) continue;
      pa = beat_pa(a.addr, a.len, a.burst, i);
      half = int'(pa[5]);
      if (!seg_open) begin
        seg_open = 1'b1;
        seg_line = pa[43:6];
        seg_strb = '0;
        seg_data = '0;
      end
      seg_strb[half*32+:32] = w.strb;
      seg_data[half*256+:256] = w.data;
      if (pa[5] || w.last) begin
        seg_open = 1'b0;
        if (seg_strb == '0) wb_empty[bidx] = 1'b1;
        if (seg_strb != '0) begin
          wop_t op;
          op.burst = bidx;
          op.line = seg_line;
          op.strb = seg_strb;
          op.data = seg_data;
          op.hint = a.user;
          wop_exp[a.id].push_back(op);
          wb_count++;
        end
      end
    end
    wb_ops.push_back(wb_count);
    wb_done.push_back(0);
    wb_err.push_back(1'b0);
    wb_refused.push_back(wb_ref);
    wb_w_end.push_back(-1);
    wb_line_end.push_back(0);
    b_exp[a.id].push_back(bidx);
    aw_q.push_back(a);
  endtask

  // Build one read burst and its expected line reads and beats
  task automatic make_read();
    aw_t a;
    bit ref_burst;
    bit seg_open;
    a.id = 8'($urandom_range(0, n_ids - 1) * 53);
    a.addr = {$urandom(), $urandom()};
    a.addr[43:40] = 4'($urandom_range(0, 3));
    a.size = 3'd5;
    a.burst = ($urandom_range(0, 99) < wrap_pct) ? 2'd2 : 2'd1;
    a.user = 1'b0;
    if (a.burst == 2'd2) a.len = 8'((2 << $urandom_range(0, 3)) - 1);
    else a.len = 8'($urandom_range(0, max_len - 1));
    if (force_slice >= 0) begin
      a.addr = {line_on(a.addr[43:6], force_slice), 6'd0};
      a.burst = 2'd1;
      a.len = 8'd1;
    end
    if (force_slice < 0 && $urandom_range(0, 99) < refuse_pct) begin
      a.burst = ($urandom_range(0, 1) != 0) ? 2'd0 : 2'd1;
      a.size  = 3'd4;
    end
    ref_burst = refused(a.burst, a.size, a.len);
    seg_open = 1'b0;
    for (int i = 0; i <= int'(a.len); i++) begin
      rbeat_t r;
      logic [43:0] pa;
      pa = beat_pa(a.addr, a.len, a.burst, i);
      r.id = a.id;
      r.last = (i == int'(a.len));
      r.zero = ref_burst;
      if (ref_burst) begin
        r.data = '0;
        r.resp = SLVERR;
      end else begin
        r.data = mem_beat(pa[43:6], int'(pa[5]));
        r.resp = beat_error(pa[43:6], int'(pa[5])) ? SLVERR : OKAY;
        if (!seg_open) rop_exp.push_back(pa[43:6]);
        seg_open = !(pa[5] || r.last);
      end
      r_exp.push_back(r);
    end
    ar_q.push_back(a);
  endtask

  // Drop every expectation, as a reset does
  task automatic forget_all();
    for (int i = 0; i < 256; i++) begin
      wop_exp[i].delete();
      b_exp[i].delete();
      id_busy[i] = 1'b0;
      id_prev_end[i] = 0;
    end
    for (int h = 0; h < 64; h++) handle_busy[h] = 1'b0;
    wb_ops.delete();
    wb_done.delete();
    wb_err.delete();
    wb_refused.delete();
    wb_w_end.delete();
    wb_line_end.delete();
    wb_empty.delete();
    rop_exp.delete();
    r_exp.delete();
    for (int s = 0; s < NUM_SLICES; s++) begin
      pend[s].delete();
      slice_queue[s].delete();
      init_credits[s] = SLICE_QUEUE;
    end
    ddat_lines.delete();
    ddat_handles.delete();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    ddat_credits = 0;
  endtask

  // Check one line operation taken by slice s
  task automatic take_op(int s, logic [STQ_W-1:0] f);
    logic [3:0] op;
    int handle;
    logic [37:0] line;
    logic [63:0] strb;
    logic [511:0] data;
    pend_t p;
    op = f[STQ_OP_LSB+:OP_W];
    handle = int'(f[STQ_HANDLE_LSB+:STQ_HANDLE_W]);
    line = f[STQ_LINE_LSB+:LINE_W];
    strb = f[STQ_STRB_LSB+:64];
    data = f[STQ_DATA_LSB+:512];
    checks++;
    if (model_hash(line) != s) fail($sformatf("line %h sent to slice %0d, home %0d", line, s,
                                              model_hash(line)));
    if (handle_busy[handle]) fail($sformatf("handle %0d reused while outstanding", handle));
    handle_busy[handle] = 1'b1;
    p.handle = handle;
    p.line = line;
    p.due = 0;
    if (op == OP_DEV_RD) begin
      p.write = 1'b0;
      p.id = -1;
      if (handle >= STQ_RD_HANDLES) fail($sformatf("read with handle %0d", handle));
      if (strb != '0 || f[STQ_FULL_BIT]) fail("read operation carries strobes or whole-line flag");
      if (f[STQ_CLS_LSB+:4] != cfg_stash_class)
        fail($sformatf("class %0d on line read %h", f[STQ_CLS_LSB+:4], line));
      // Line reads of different bursts may be issued in any order
      begin
        int hit[$];
        hit = rop_exp.find_first_index(x) with (x === line);
        if (hit.size() == 0) fail($sformatf("line read %h not expected", line));
        else rop_exp.delete(hit[0]);
      end
      reads_sent++;
    end else begin
      int found;
      found = -1;
      p.write = 1'b1;
      if (handle < STQ_RD_HANDLES) fail($sformatf("write with read handle %0d", handle));
      if (op != OP_DEV_WR && op != OP_STASH_WR) fail($sformatf("opcode %0d", op));
      for (int id = 0; id < 256; id++) begin
        if (wop_exp[id].size() != 0 && wop_exp[id][0].line == line &&
            wop_exp[id][0].strb == strb) begin
          bit same;
          same = 1'b1;
          for (int k = 0; k < 64; k++)
          if (strb[k] && data[k*8+:8] !== wop_exp[id][0].data[k*8+:8]) same = 1'b0;
          if (same) found = id;
        end
      end
      if (found < 0) begin
        fail($sformatf("write of line %h strobes %h matches no ID's next line", line, strb));
      end else begin
        wop_t e;
        e = wop_exp[found].pop_front();
        if (id_busy[found]) fail($sformatf("ID %0d has two lines in the slices", found));
        id_busy[found] = 1'b1;
        p.id = found;
        p.line = line;
        id_of_handle[handle] = e.burst;
        if ((op == OP_STASH_WR) != e.hint) fail($sformatf("hint lost on line %h", line));
        if (f[STQ_CLS_LSB+:4] != cfg_stash_class)
          fail($sformatf("class %0d on line %h", f[STQ_CLS_LSB+:4], line));
        if (f[STQ_FULL_BIT] != (&strb)) fail($sformatf("whole-line flag wrong on %h", line));
      end
      writes_sent++;
    end
    if (slice_queue[s].size() >= SLICE_QUEUE)
      fail($sformatf("line operation sent to slice %0d with its queue full", s));
    slice_queue[s].push_back(p);
  endtask

  // Cycle in which a burst had all its W beats and all its lines performed.
  // A line with no strobe is performed in its place in the order of its ID,
  // so not before the bursts of its ID answered ahead of it finished. It
  // retires inside the unit a cycle after the line before it, which
  // B_MARGIN covers.
  localparam B_MARGIN = 8;

  function automatic int finish_of(int bi, int id);
    int finish;
    if (wb_w_end[bi] < 0 || wb_done[bi] != wb_ops[bi]) return -1;
    finish = (wb_w_end[bi] > wb_line_end[bi]) ? wb_w_end[bi] : wb_line_end[bi];
    if (wb_empty[bi] && id_prev_end[id] > finish) finish = id_prev_end[id];
    return finish;
  endfunction

  // B of different IDs in the order the bursts finished: no burst at the
  // head of another ID may have finished clearly before this one
  task automatic check_b_order(int id, int bi);
    int mine;
    mine = finish_of(bi, id);
    for (int other = 0; other < 256; other++) begin
      int head;
      int theirs;
      if (other == id || b_exp[other].size() == 0) continue;
      head = b_exp[other][0];
      theirs = finish_of(head, other);
      if (theirs >= 0 && theirs + B_MARGIN < mine)
        fail($sformatf("B for ID %0d (finished at %0d) before ID %0d (finished at %0d)", id,
                       mine, other, theirs));
    end
  endtask

  // Count IDs and slices with work in the slices
  task automatic sample_overlap();
    int ids;
    int slices;
    ids = 0;
    slices = 0;
    for (int i = 0; i < 256; i++) if (id_busy[i]) ids++;
    for (int s = 0; s < NUM_SLICES; s++)
    if (pend[s].size() != 0 || slice_queue[s].size() != 0) slices++;
    if (ids > max_busy_ids) max_busy_ids = ids;
    if (slices > max_busy_slices) max_busy_slices = slices;
  endtask

  // Device, slice stand-ins and fabric, one step per clock
  bit          in_reset;
  int          first_aw_cycle;
  int          first_ar_cycle;
  int          ddat_beat;
  logic [37:0] ddat_line;
  int          ddat_handle;

  always @(posedge clk) begin
    bit aw_go;
    bit w_go;
    bit ar_go;
    cycle <= cycle + 1;
    if (!rst_n || in_reset) begin
      if (!rst_n && (awready || wready || arready || bvalid || rvalid || (|stq_valid) ||
                     ddat_credit))
        fail("port active in reset");
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      slice_stc_valid <= '0;
      slice_stq_credit <= '0;
      ddat_valid <= 1'b0;
      ddat_beat = -1;
    end else begin
      // Readiness before the port opens
      if ((awready || wready || arready) && (open_cycle < 0 || cycle < open_cycle))
        fail("stash port ready before the sweep ended");

      // AW, W and AR handshakes
      if (awvalid && awready) begin
        void'(aw_q.pop_front());
        if (first_aw_cycle < 0) first_aw_cycle = cycle;
      end
      if (wvalid && wready) begin
        if (w_q[0].last) wb_w_end[w_q[0].burst] = cycle;
        void'(w_q.pop_front());
        w_beats++;
        if (w_first < 0) w_first = cycle;
        w_last_cycle = cycle;
      end
      if (arvalid && arready) begin
        void'(ar_q.pop_front());
        if (first_ar_cycle < 0) first_ar_cycle = cycle;
      end

      // Line operations, each taken into its slice's queue
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (stq_valid[s]) take_op(s, stq_flit);
      end
      if (!$onehot0(stq_valid)) fail("line operation offered to several slices");

      // B responses
      if (bvalid && bready) begin
        b_seen++;
        checks++;
        if (b_exp[bid].size() == 0) fail($sformatf("B for ID %0d not expected", bid));
        else begin
          int bi;
          bi = b_exp[bid].pop_front();
          if (wb_done[bi] != wb_ops[bi])
            fail($sformatf("B for ID %0d after %0d of %0d lines", bid, wb_done[bi], wb_ops[bi]));
          if (bresp != ((wb_err[bi] || wb_refused[bi]) ? SLVERR : OKAY))
            fail($sformatf("BRESP %0d for ID %0d, burst %0d", bresp, bid, bi));
          check_b_order(bid, bi);
          if (finish_of(bi, bid) > id_prev_end[bid]) id_prev_end[bid] = finish_of(bi, bid);
        end
      end

      // R beats
      if (rvalid && rready) begin
        r_seen++;
        checks++;
        if (r_exp.size() == 0) fail("R beat not expected");
        else begin
          rbeat_t e;
          e = r_exp.pop_front();
          if (rid != e.id || rlast != e.last || rresp != e.resp)
            fail($sformatf("R beat ID %0d last %0d resp %0d, expected %0d %0d %0d", rid, rlast,
                           rresp, e.id, e.last, e.resp));
          else if ((e.resp == OKAY || e.zero) && rdata !== e.data)
            fail($sformatf("R data of ID %0d differs", rid));
        end
      end

      // Credits from the unit
      if (ddat_credit) ddat_credits++;

      // Keep a transfer offered until it is taken
      aw_go = (awvalid && !awready) || (aw_q.size() != 0 && $urandom_range(0, 99) < aw_pct);
      w_go  = (wvalid && !wready) || (w_q.size() != 0 && $urandom_range(0, 99) < w_pct);
      ar_go = (arvalid && !arready) || (ar_q.size() != 0 && $urandom_range(0, 99) < ar_pct);
      awvalid <= aw_go;
      wvalid  <= w_go;
      arvalid <= ar_go;
      if (aw_go) begin
        awid <= aw_q[0].id;
        awaddr <= aw_q[0].addr;
        awlen <= aw_q[0].len;
        awsize <= aw_q[0].size;
        awburst <= aw_q[0].burst;
        awuser <= aw_q[0].user;
      end
      if (w_go) begin
        wdata <= w_q[0].data;
        wstrb <= w_q[0].strb;
        wlast <= w_q[0].last;
      end
      if (ar_go) begin
        arid <= ar_q[0].id;
        araddr <= ar_q[0].addr;
        arlen <= ar_q[0].len;
        arsize <= ar_q[0].size;
        arburst <= ar_q[0].burst;
      end
      bready <= ($urandom_range(0, 99) < b_pct);
      rready <= ($urandom_range(0, 99) < r_pct);
      // Grant each queue's credits after the sweep, then take queued
      // operations at random and return a credit for each
      for (int s = 0; s < NUM_SLICES; s++) begin
        slice_stq_credit[s] <= 1'b0;
        if (slice_init_done[s] && init_credits[s] > 0) begin
          init_credits[s]--;
          slice_stq_credit[s] <= 1'b1;
        end else if (slice_queue[s].size() != 0 && s != stall_slice &&
                     $urandom_range(0, 99) < stq_pct) begin
          pend_t p;
          p = slice_queue[s].pop_front();
          p.due = cycle + $urandom_range(lat_min, lat_max);
          pend[s].push_back(p);
          slice_stq_credit[s] <= 1'b1;
        end
      end

      // Complete one due operation per slice
      for (int s = 0; s < NUM_SLICES; s++) begin
        slice_stc_valid[s] <= 1'b0;
        for (int k = 0; k < pend[s].size(); k++) begin
          if (pend[s][k].due <= cycle) begin
            pend_t p;
            p = pend[s][k];
            pend[s].delete(k);
            if (p.write) begin
              bit err;
              err = write_error(p.line);
              slice_stc_valid[s] <= 1'b1;
              slice_stc_flit[s*STC_W+:STC_W] <= {err ? SLVERR : OKAY, 6'(p.handle)};
              if (p.id >= 0) begin
                id_busy[p.id] = 1'b0;
                wb_done[id_of_handle[p.handle]]++;
                wb_line_end[id_of_handle[p.handle]] = cycle + 1;
                if (err) wb_err[id_of_handle[p.handle]] = 1'b1;
              end
              lines_done++;
              handle_busy[p.handle] = 1'b0;
            end else begin
              ddat_lines.push_back(p.line);
              ddat_handles.push_back(p.handle);
            end
            break;
          end
        end
      end

      // Send read lines toward the unit, two beats back to back, on credits
      ddat_valid <= 1'b0;
      if (ddat_beat == 1) begin
        ddat_valid <= 1'b1;
        ddat_flit <= make_ddat(ddat_line, ddat_handle, 1);
        handle_busy[ddat_handle] = 1'b0;
        ddat_beat = -1;
      end else if (ddat_lines.size() != 0 && ddat_credits >= 2 && $urandom_range(0, 3) != 0) begin
        ddat_line = ddat_lines.pop_front();
        ddat_handle = ddat_handles.pop_front();
        ddat_credits -= 2;
        ddat_valid <= 1'b1;
        ddat_flit <= make_ddat(ddat_line, ddat_handle, 0);
        ddat_beat = 1;
      end
      sample_overlap();
    end
  end

  function automatic logic [DDAT_W-1:0] make_ddat(logic [37:0] line, int handle, int beat);
    logic [DDAT_W-1:0] f;
    f = '0;
    f[DDAT_OP_LSB] = 1'b0;
    f[DDAT_ERR_BIT] = beat_error(line, beat);
    f[DDAT_BEAT_BIT] = beat[0];
    f[DDAT_RID_LSB+:MSG_RID_W] = 5'(handle);
    f[DDAT_TRK_LSB+:MSG_TRK_W] = 6'($urandom());
    f[DDAT_DATA_LSB+:256] = beat_error(line, beat) ? 256'($urandom()) : mem_beat(line, beat);
    return f;
  endfunction

  // Everything expected has been seen
  function automatic int left_over();
    int n;
    n = r_exp.size() + rop_exp.size() + aw_q.size() + w_q.size() + ar_q.size();
    for (int i = 0; i < 256; i++) n += wop_exp[i].size() + b_exp[i].size();
    return n;
  endfunction

  task automatic wait_drain(int limit);
    int start;
    start = cycle;
    while (left_over() != 0 && cycle - start < limit) @(posedge clk);
    if (left_over() != 0) begin
      fail($sformatf("%0d expected transfers still missing after %0d cycles", left_over(),
                     limit));
      for (int i = 0; i < 256; i++)
      if (b_exp[i].size() != 0 || wop_exp[i].size() != 0)
        $display("[stash]   ID %0d: %0d lines, %0d B left", i, wop_exp[i].size(),
                 b_exp[i].size());
      $display("[stash]   %0d reads, %0d R beats, %0d AW, %0d W, %0d AR left", rop_exp.size(),
               r_exp.size(), aw_q.size(), w_q.size(), ar_q.size());
    end
  endtask

  // Reset the unit and open the port after a sweep of init_cycles
  task automatic reset_unit(int init_cycles);
    in_reset = 1'b1;
    rst_n <= 1'b0;
    slice_init_done <= '0;
    open_cycle = -1;
    repeat (4) @(posedge clk);
    forget_all();
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 1'b0;
    first_aw_cycle = -1;
    first_ar_cycle = -1;
    make_write(9000);
    make_read();
    repeat (init_cycles) @(posedge clk);
    slice_init_done <= '1;
    // The port opens two cycles after the last slice finishes
    open_cycle = cycle + 3;
  endtask

  // Check that the first open cycle takes the write and the read offered
  // during the sweep
  task automatic check_first_cycle();
    while (cycle <= open_cycle + 1) @(posedge clk);
    if (first_aw_cycle != open_cycle || first_ar_cycle != open_cycle)
      fail($sformatf("port opened at cycle %0d, took AW at %0d and AR at %0d", open_cycle,
                     first_aw_cycle, first_ar_cycle));
    else note($sformatf("port opened at cycle %0d and took the waiting bursts", open_cycle));
  endtask

  task automatic note(string msg);
    $display("[stash] cycle %0d: %s", cycle, msg);
  endtask

  // Pick any slice but the held one
  function automatic int other_slice();
    return (stall_target + 1 + $urandom_range(0, NUM_SLICES - 2)) % NUM_SLICES;
  endfunction

  // Hold one slice's queue while IDs 0 to 3 write to it and IDs 4 to 15
  // write elsewhere, with reads of both behind a read of the held slice.
  // The other slices must go on taking operations.
  task automatic run_stall();
    int start;
    int lines_before;
    int missing;
    note($sformatf("slice %0d takes no operations from now on", stall_target));
    start = cycle;
    lines_before = lines_done;
    for (int i = 1; i < 4; i++) begin
      force_id = i;
      force_slice = stall_target;
      make_write(1000 + i);
    end
    force_slice = stall_target;
    make_read();
    for (int i = 0; i < 12; i++) begin
      force_slice = other_slice();
      make_read();
    end
    for (int i = 0; i < n_write_bursts; i++) begin
      while (aw_q.size() >= 4) @(posedge clk);
      force_id = 4 + i % 12;
      force_slice = other_slice();
      make_write(i);
      if (i % 60 == 59) note($sformatf("%0d write bursts for the other slices offered", i + 1));
    end

    // Wait for the other slices' work, then check that all of it was done
    while (cycle - start < 20000) begin
      missing = 0;
      for (int id = 4; id < 16; id++) missing += b_exp[id].size() + wop_exp[id].size();
      foreach (rop_exp[i]) if (model_hash(rop_exp[i]) != stall_target) missing++;
      if (missing == 0) break;
      @(posedge clk);
    end
    checks++;
    if (missing != 0)
      fail($sformatf("%0d writes and line reads for the other slices left while slice %0d held",
                     missing, stall_target));
    for (int id = 0; id < 4; id++)
    if (b_exp[id].size() == 0) fail($sformatf("ID %0d answered while its slice was held", id));
    note($sformatf("other slices done in %0d cycles, %0d lines performed, %0.3f lines per cycle",
                   cycle - start, lines_done - lines_before,
                   real'(lines_done - lines_before) / real'(cycle - start)));
    repeat (200) @(posedge clk);
    note($sformatf("slice %0d takes operations again", stall_target));
    stall_slice = -1;
    force_slice = -1;
    force_id = -1;
  endtask

  // Offer bursts at the device queues' pace
  task automatic run_traffic(int writes, int reads);
    int wi;
    int ri;
    wi = 0;
    ri = 0;
    while (wi < writes || ri < reads) begin
      if (wi < writes && aw_q.size() < 4) begin
        make_write(wi);
        wi++;
      end
      if (ri < reads && ar_q.size() < 4) begin
        make_read();
        ri++;
      end
      @(posedge clk);
      if (reset_at > 0 && cycle >= reset_at) return;
      if ((wi + ri) % 200 == 0 && (wi + ri) > 0)
        note($sformatf("%0d write and %0d read bursts offered", wi, ri));
    end
  endtask

  // Knobs of each test
  task automatic set_knobs();
    n_write_bursts = 300;
    n_read_bursts = 300;
    n_ids = 6;
    max_len = 8;
    refuse_pct = 5;
    wrap_pct = 25;
    full_pct = 50;
    zero_pct = 5;
    hint_pct = 50;
    aw_pct = 70;
    w_pct = 80;
    ar_pct = 60;
    b_pct = 70;
    r_pct = 70;
    stq_pct = 70;
    lat_min = 2;
    lat_max = 60;
    err_on = 1'b0;
    stream = 1'b0;
    reset_at = 0;
    case (test_name)
      "split": n_read_bursts = 0;
      "read": n_write_bursts = 0;
      "errors": begin
        err_on = 1'b1;
        refuse_pct = 20;
      end
      "order": begin
        n_ids = 2;
        max_len = 16;
        lat_max = 120;
      end
      "long": begin
        n_write_bursts = 60;
        n_read_bursts = 60;
        max_len = 256;
        wrap_pct = 10;
        n_ids = 3;
      end
      "backpressure": begin
        b_pct = 10;
        r_pct = 10;
        stq_pct = 25;
      end
      "stream": begin
        stream = 1'b1;
        n_ids = 16;
        max_len = 4;
        n_write_bursts = 400;
        n_read_bursts = 0;
        aw_pct = 100;
        w_pct = 100;
        b_pct = 100;
        stq_pct = 100;
        lat_min = 12;
        lat_max = 20;
        void'($value$plusargs("STREAM_LEN=%d", max_len));
        void'($value$plusargs("LAT_MIN=%d", lat_min));
        void'($value$plusargs("LAT_MAX=%d", lat_max));
        refuse_pct = 0;
        full_pct = 100;
        zero_pct = 0;
      end
      "reset": begin
        err_on = 1'b1;
      end
      "stall": begin
        // The first write and read of the reset sequence go to the held slice
        n_write_bursts = 240;
        stall_target = $urandom_range(0, NUM_SLICES - 1);
        stall_slice = stall_target;
        force_slice = stall_target;
        force_id = 0;
        full_pct = 70;
        zero_pct = 0;
      end
      default: ;
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    cycle = 0;
    errors = 0;
    checks = 0;
    w_beats = 0;
    w_first = -1;
    max_busy_ids = 0;
    max_busy_slices = 0;
    in_reset = 1'b1;
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    slice_init_done = '0;
    cfg_stash_class = 4'($urandom_range(0, 15));
    slice_stq_credit = '0;
    stall_slice = -1;
    stall_target = -1;
    force_slice = -1;
    force_id = -1;
    slice_stc_valid = '0;
    slice_stc_flit = '0;
    ddat_valid = 1'b0;
    ddat_flit = '0;
    bready = 1'b0;
    rready = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    open_cycle = -1;
    set_knobs();
    note($sformatf("test %s, %0d slices, stash class %0d", test_name, NUM_SLICES,
                   cfg_stash_class));

    reset_unit($urandom_range(20, 200));
    check_first_cycle();

    if (test_name == "reset") begin
      // Reset in mid-traffic, then start again from a fresh model
      reset_at = cycle + 3000;
      run_traffic(n_write_bursts, n_read_bursts);
      note("reset in mid-traffic");
      reset_at = 0;
      reset_unit($urandom_range(20, 200));
      check_first_cycle();
      run_traffic(n_write_bursts / 2, n_read_bursts / 2);
    end else if (test_name == "stall") begin
      run_stall();
      run_traffic(n_write_bursts / 4, n_read_bursts / 4);
    end else begin
      run_traffic(n_write_bursts, n_read_bursts);
    end
    wait_drain(50000);

    note($sformatf("%0d line writes, %0d line reads, %0d B, %0d R beats, %0d checks",
                   writes_sent, reads_sent, b_seen, r_seen, checks));
    note($sformatf("at most %0d IDs and %0d slices busy at once", max_busy_ids,
                   max_busy_slices));

    // Different IDs overlap in the slices
    if (test_name != "read" && n_ids > 1 && max_busy_ids < 2)
      fail("write lines of different IDs never overlapped");
    if (NUM_SLICES > 1 && max_busy_slices < 2) fail("never more than one slice busy");

    // A beat per cycle for whole-line writes over several IDs
    if (test_name == "stream") begin
      real rate;
      rate = real'(w_beats) / real'(w_last_cycle - w_first + 1);
      note($sformatf("W beats per cycle %0.3f, lines per cycle %0.3f", rate, rate / 2.0));
      if (rate < 0.95) fail($sformatf("W beat rate %0.3f under 0.95", rate));
    end

    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "TEST FAILED: watchdog at %0d cycles", WATCHDOG);
  end

endmodule

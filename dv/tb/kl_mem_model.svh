// AXI4 memory model

// Backing store shared by every slice
class kl_mem_store;
  bit [LINE_BITS-1:0] lines[longint];

  function bit [LINE_BITS-1:0] read(longint line);
    if (lines.exists(line)) return lines[line];
    return kl_mem_init(line);
  endfunction

  function void write(longint line, bit [LINE_BITS-1:0] value, bit [LINE_BITS/8-1:0] strb);
    bit [LINE_BITS-1:0] merged;
    merged = read(line);
    for (int b = 0; b < LINE_BITS / 8; b++) if (strb[b]) merged[b*8+:8] = value[b*8+:8];
    lines[line] = merged;
  endfunction

  function void clear();
    lines.delete();
  endfunction
endclass

// Service limit shared by every slice's port: each line burst waits in one
// queue and is served at a line rate for the whole block, on top of the
// round trip
class kl_mem_service;
  int rate_x256;
  int depth;
  real free_at;
  longint done_q[$];
  longint served;
  longint peak;

  function new();
    rate_x256 = 0;
    depth = 0;
    reset();
  endfunction

  function void reset();
    free_at = 0.0;
    done_q.delete();
    served = 0;
    peak = 0;
  endfunction

  function bit on();
    return rate_x256 > 0;
  endfunction

  // Bursts still queued for service in cycle cyc
  function int queued(longint cyc);
    while (done_q.size() != 0 && done_q[0] <= cyc) void'(done_q.pop_front());
    return done_q.size();
  endfunction

  function bit full(longint cyc);
    return on() && depth > 0 && queued(cyc) >= depth;
  endfunction

  // Queue one line and return the cycle its service ends
  function longint admit(longint cyc);
    longint done;
    if (free_at < real'(cyc)) free_at = real'(cyc);
    free_at += 256.0 / real'(rate_x256);
    done = longint'($ceil(free_at));
    done_q.push_back(done);
    served++;
    if (queued(cyc) > peak) peak = queued(cyc);
    return done;
  endfunction
endclass

class kl_mem_cfg;
  int rd_latency = 128;
  int wr_latency = 128;

  // Extra latency of each burst, drawn from 0 to these
  int rd_jitter = 0;
  int wr_jitter = 0;

  // Return reads in the order they fall due rather than the order of their
  // addresses, as a memory may do across IDs
  bit rd_reorder = 0;

  // Directed error responses by line
  int rd_err_line[longint];
  int wr_err_line[longint];

  // Read errors on the last beat only, after an OKAY first beat
  int rd_err_last_line[longint];

  // Lines whose write responses are held back while others pass
  bit hold_b_line[longint];

  // Lines whose read data is held back; others pass only with rd_reorder
  bit hold_r_line[longint];

  // Idle cycles between the two R beats of every burst
  int r_beat_gap = 0;
endclass

class kl_axi_burst;
  int id;
  longint addr;
  int len;
  int resp;
  int first_resp;
  int beat;
  longint due;
  bit [LINE_BITS-1:0] data;
  bit [LINE_BITS/8-1:0] strb;
endclass

class kl_mem_model;
  int slice;
  virtual kl_mem_if vif;
  kl_mem_store store;
  kl_scoreboard sb;
  kl_mem_cfg cfg;
  kl_mem_service service;
  kl_axi_seq seq;
  longint cyc;
  int errors;
  bit verbose;

  kl_axi_burst rd_q[$];
  kl_axi_burst aw_q[$];
  kl_axi_burst b_q[$];
  bit [MSG_DATA_W-1:0] w_data_q[$];
  bit [MSG_DATA_W/8-1:0] w_strb_q[$];
  bit w_last_q[$];

  // Values driven for the coming edge
  bit out_arready;
  bit out_awready;
  bit out_wready;
  bit out_rvalid;
  bit out_bvalid;
  int b_index;
  int r_index;

  // Cycles each channel still withholds its ready or valid
  int wait_left[5];

  // Counters
  longint reads;
  longint writes;
  longint read_errors;
  longint write_errors;
  longint last_activity;

  // Cycle of the latest write response of each line
  longint b_cyc[longint];

  // Reads and writes of each line from address to last beat or response
  int reads_out[longint];
  int writes_out[longint];

  function new(int slice, virtual kl_mem_if vif, kl_mem_store store, kl_scoreboard sb);
    this.slice = slice;
    this.vif = vif;
    this.store = store;
    this.sb = sb;
    cfg = new();
    service = new();
    seq = new();
    errors = 0;
    verbose = 0;
    reset();
  endfunction

  function void set_scoreboard(kl_scoreboard sb);
    this.sb = sb;
  endfunction

  function void reset();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    out_arready = 0;
    out_awready = 0;
    out_wready  = 0;
    out_rvalid  = 0;
    out_bvalid  = 0;
    b_index = 0;
    r_index = 0;
    b_cyc.delete();
    reads_out.delete();
    writes_out.delete();
    foreach (wait_left[c]) wait_left[c] = 0;
    reads = 0;
    writes = 0;
    read_errors = 0;
    write_errors = 0;
    last_activity = 0;
    cyc = 0;
    service.reset();
    drive();
  endfunction

  function bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0 && w_data_q.size() == 0;
  endfunction

  function void fail(string msg);
    errors++;
    $error("[MEM%0d] cycle %0d: %s", slice, cyc, msg);
  endfunction

  // Pick the response of a new burst
  function int pick_resp(longint line, bit is_write);
    string problem;
    int resp;
    if (is_write && cfg.wr_err_line.exists(line)) return cfg.wr_err_line[line];
    if (!is_write && cfg.rd_err_line.exists(line)) return cfg.rd_err_line[line];
    resp = seq.next_resp_code(is_write, problem);
    if (problem != "") fail(problem);
    return resp;
  endfunction

  // Start the wait before the next handshake of a channel
  function void next_wait(kl_axi_chan_e chan);
    string problem;
    wait_left[chan] = seq.next_wait(chan, problem);
    if (problem != "") fail(problem);
  endfunction

  function void check_burst(string chan, longint addr, int len, int size, int burst);
    if (len != 1 || size != 5 || burst != 1 || addr[5:0] != 0)
      fail($sformatf(
           "%s burst addr %h len %0d size %0d burst %0d is not one line",
           chan,
           addr,
           len,
           size,
           burst
           ));
  endfunction

  function void sample (longint now);
    cyc = now;
    take_ar();
    take_r();
    take_aw();
    take_w();
    complete_writes();
    take_b();
    choose_outputs();
  endfunction

  // Cycle from which a new burst's round trip counts
  function longint start_of_trip();
    if (!service.on()) return cyc;
    return service.admit(cyc);
  endfunction

  // Take the read data from the store when the address is accepted
  function void take_ar();
    kl_axi_burst b;
    if (!(out_arready && vif.arvalid === 1'b1)) return;
    b = new();
    b.id = vif.arid;
    b.addr = vif.araddr;
    b.len = vif.arlen;
    b.beat = 0;
    check_burst("read", b.addr, vif.arlen, vif.arsize, vif.arburst);
    b.resp = pick_resp(b.addr >> 6, 0);
    b.first_resp = b.resp;
    if (b.resp == AXI_OKAY) b.data = store.read(b.addr >> 6);
    else b.data = seq.junk;

    // Send good data on the first beat and fail the last one
    if (cfg.rd_err_last_line.exists(b.addr >> 6)) begin
      b.resp = cfg.rd_err_last_line[b.addr>>6];
      b.first_resp = AXI_OKAY;
      b.data = store.read(b.addr >> 6);
    end
    b.due = start_of_trip() + cfg.rd_latency +
        ((cfg.rd_jitter > 0) ? $urandom_range(cfg.rd_jitter) : 0);
    rd_q.push_back(b);
    if (writes_out.exists(b.addr >> 6))
      fail($sformatf("read of line %h while a write of the line is outstanding", b.addr >> 6));
    reads_out[b.addr>>6]++;
    reads++;
    last_activity = cyc;
    if (verbose) $display("[MEM%0d] %0d: read id %0d addr %h", slice, cyc, b.id, b.addr);
    sb.mem_read(slice, cyc, b.id, b.addr);
  endfunction

  function void take_r();
    kl_axi_burst b;
    if (!(out_rvalid && vif.rready === 1'b1)) return;
    b = rd_q[r_index];
    last_activity = cyc;
    if (b.beat == b.len) begin
      rd_q.delete(r_index);
      if (--reads_out[b.addr>>6] == 0) reads_out.delete(b.addr >> 6);
      if (b.resp != AXI_OKAY) read_errors++;
      sb.mem_read_done(slice, cyc, b.id, b.resp != AXI_OKAY);
    end else b.beat++;
  endfunction

  function void take_aw();
    kl_axi_burst b;
    if (!(out_awready && vif.awvalid === 1'b1)) return;
    b = new();
    b.id = vif.awid;
    b.addr = vif.awaddr;
    b.len = vif.awlen;
    b.beat = 0;
    b.data = '0;
    b.strb = '0;
    check_burst("write", b.addr, vif.awlen, vif.awsize, vif.awburst);
    aw_q.push_back(b);
    if (reads_out.exists(b.addr >> 6))
      fail($sformatf("write of line %h while a read of the line is outstanding", b.addr >> 6));
    if (writes_out.exists(b.addr >> 6))
      fail($sformatf("write of line %h while another write of it is outstanding", b.addr >> 6));
    writes_out[b.addr>>6]++;
    last_activity = cyc;
  endfunction

  function void take_w();
    if (!(out_wready && vif.wvalid === 1'b1)) return;
    w_data_q.push_back(vif.wdata);
    w_strb_q.push_back(vif.wstrb);
    w_last_q.push_back(vif.wlast);
    last_activity = cyc;
  endfunction

  // Match write data to its address in order
  function void complete_writes();
    kl_axi_burst b;
    int offset;
    bit last;
    while (aw_q.size() != 0 && w_data_q.size() > aw_q[0].len) begin
      b = aw_q.pop_front();
      for (int i = 0; i <= b.len; i++) begin
        offset = (b.addr[5] + i) & 1;
        b.data[offset*MSG_DATA_W+:MSG_DATA_W] = w_data_q.pop_front();
        b.strb[offset*(MSG_DATA_W/8)+:MSG_DATA_W/8] = w_strb_q.pop_front();
        last = w_last_q.pop_front();
        if (last != (i == b.len))
          fail($sformatf("WLAST wrong on beat %0d of write id %0d", i, b.id));
      end
      b.resp = pick_resp(b.addr >> 6, 1);
      if (b.resp == AXI_OKAY) store.write(b.addr >> 6, b.data, b.strb);
      b.due = start_of_trip() + cfg.wr_latency +
          ((cfg.wr_jitter > 0) ? $urandom_range(cfg.wr_jitter) : 0);
      b_q.push_back(b);
      writes++;
      if (verbose) $display("[MEM%0d] %0d: write id %0d addr %h", slice, cyc, b.id, b.addr);
      sb.mem_write(slice, cyc, b.id, b.addr, b.data, b.strb);
    end
  endfunction

  function void take_b();
    kl_axi_burst b;
    if (!(out_bvalid && vif.bready === 1'b1)) return;
    b = b_q[b_index];
    b_q.delete(b_index);
    if (--writes_out[b.addr>>6] == 0) writes_out.delete(b.addr >> 6);
    b_cyc[b.addr >> 6] = cyc;
    last_activity = cyc;
    if (b.resp != AXI_OKAY) write_errors++;
    sb.mem_write_resp(slice, cyc, b.id, b.resp != AXI_OKAY);
  endfunction

  // Hold every valid until it is taken, and withhold each handshake for its
  // drawn wait
  function void choose_outputs();
    bit r_taken;
    bit b_taken;
    r_taken = out_rvalid && vif.rready === 1'b1;
    b_taken = out_bvalid && vif.bready === 1'b1;
    foreach (wait_left[c]) if (wait_left[c] > 0) wait_left[c]--;
    if (out_arready && vif.arvalid === 1'b1) next_wait(AXI_AR);
    if (out_awready && vif.awvalid === 1'b1) next_wait(AXI_AW);
    if (out_wready && vif.wvalid === 1'b1) next_wait(AXI_W);
    if (r_taken) next_wait(AXI_R);
    if (r_taken && rd_q.size() > r_index && rd_q[r_index].beat != 0 &&
        cfg.r_beat_gap > wait_left[AXI_R])
      wait_left[AXI_R] = cfg.r_beat_gap;
    if (b_taken) next_wait(AXI_B);
    out_arready = wait_left[AXI_AR] == 0 && !service.full(cyc + 1);
    out_awready = wait_left[AXI_AW] == 0 && !service.full(cyc + 1);
    out_wready  = wait_left[AXI_W] == 0;
    if (!out_rvalid || r_taken) begin
      out_rvalid = 0;
      if (rd_q.size() > r_index && rd_q[r_index].beat != 0) begin
        // Finish the burst in flight before any other
        out_rvalid = wait_left[AXI_R] == 0;
      end else if (wait_left[AXI_R] == 0) begin
        foreach (rd_q[i]) begin
          if (rd_q[i].due <= cyc + 1 && !cfg.hold_r_line.exists(rd_q[i].addr >> 6)) begin
            r_index = i;
            out_rvalid = 1;
            break;
          end
          if (!cfg.rd_reorder) break;
        end
      end
    end
    if (!out_bvalid || b_taken) begin
      out_bvalid = 0;
      if (wait_left[AXI_B] == 0)
        foreach (b_q[i])
        if (b_q[i].due <= cyc + 1 && !cfg.hold_b_line.exists(b_q[i].addr >> 6)) begin
          b_index = i;
          out_bvalid = 1;
          break;
        end
    end
  endfunction

  function void drive();
    kl_axi_burst b;
    int offset;
    vif.arready = out_arready;
    vif.awready = out_awready;
    vif.wready  = out_wready;
    vif.rvalid  = out_rvalid;
    if (out_rvalid) begin
      b = rd_q[r_index];
      offset = (b.addr[5] + b.beat) & 1;
      vif.rid = b.id;
      vif.rdata = b.data[offset*MSG_DATA_W+:MSG_DATA_W];
      vif.rresp = (b.beat == b.len) ? b.resp : b.first_resp;
      vif.rlast = b.beat == b.len;
    end else begin
      vif.rid   = '0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 0;
    end
    vif.bvalid = out_bvalid;
    if (out_bvalid) begin
      vif.bid   = b_q[b_index].id;
      vif.bresp = b_q[b_index].resp;
    end else begin
      vif.bid   = '0;
      vif.bresp = '0;
    end
  endfunction
endclass

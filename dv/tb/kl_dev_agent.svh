// Device master on the stash port

// AXI burst types
localparam int AXI_FIXED = 0;
localparam int AXI_INCR = 1;
localparam int AXI_WRAP = 2;

// One device burst, drawn by randomize() before the traffic starts
class kl_dev_burst;
  rand bit write;
  rand bit [7:0] id;
  rand int unsigned line_index;
  rand int unsigned start_beat;
  rand bit [7:0] len;
  rand bit [1:0] kind;
  rand bit [2:0] size;
  rand bit hint;
  rand bit full_strobes;
  rand int unsigned gap;
  rand bit cold;
  rand bit hot;

  // Limits set by the sequence before it draws
  int num_ids = 4;
  int num_lines = 64;
  int max_len = 7;
  int hint_pct = 60;
  int full_pct = 50;
  int max_gap = 8;
  bit allow_illegal = 0;

  // Lines from cold_first on are written by the device alone
  int cold_first = 1 << 30;
  int cold_pct = 0;

  // Share of bursts on the first hot_lines lines, so that IDs meet there.
  // Writes there take their hint from the ID, so that IDs of different
  // parity may write a hot line together.
  int hot_lines = 0;
  int hot_pct = 0;

  // Filled after the draw
  longint addr;
  bit [255:0] wdata[$];
  bit [31:0] wstrb[$];

  // Responses as the device took them
  bit done;
  int bresp;
  bit [255:0] rdata[$];
  int rresp[$];

  constraint c_legal {
    if (!allow_illegal) {
      size == 5;
      kind inside {AXI_INCR, AXI_WRAP};
    } else {
      size inside {[4 : 6]};
      kind inside {AXI_FIXED, AXI_INCR, AXI_WRAP};
    }
  }

  constraint c_id {id < num_ids;}

  constraint c_line {line_index < num_lines;}

  // WRAP takes 2, 4, 8 or 16 beats, INCR up to max_len + 1
  constraint c_len {
    if (kind == AXI_WRAP) len inside {1, 3, 7, 15};
    else len <= max_len;
    len <= 15;
  }

  // A WRAP burst starts at any beat of its window
  constraint c_start {
    start_beat <= 15;
    if (kind == AXI_WRAP) start_beat <= len;
    else start_beat <= 1;
  }

  constraint c_hint {hint dist {1 := hint_pct, 0 := 100 - hint_pct};}

  constraint c_full {full_strobes dist {1 := full_pct, 0 := 100 - full_pct};}

  constraint c_gap {gap <= max_gap;}

  // A cold burst reads or writes part of one device-only line, so that it
  // misses and reads memory unless it is a write without the hint
  constraint c_cold {
    cold dist {
      1 := cold_pct,
      0 := 100 - cold_pct
    };
    if (cold) {
      !full_strobes;
      line_index >= cold_first;
      len <= 1;
      if (kind == AXI_INCR) start_beat + len <= 1;
    } else {
      line_index < cold_first;
    }
  }

  constraint c_hot {
    hot dist {
      1 := hot_pct,
      0 := 100 - hot_pct
    };
    if (hot) {
      !cold;
      line_index < hot_lines;
    }
    if (hot && write) hint == id[0];
  }

  function string describe();
    return $sformatf(
        "%s id %0d addr %h len %0d burst %0d size %0d hint %0d",
        write ? "write" : "read",
        id,
        addr,
        len,
        kind,
        size,
        hint
    );
  endfunction

  // Beat address as the AXI rules give it
  function longint beat_addr(int beat);
    longint window;
    longint base;
    if (kind == AXI_FIXED) return addr;
    if (kind == AXI_INCR) return addr + 32 * beat;
    window = 32 * (longint'(len) + 1);
    base   = addr - (addr % window);
    return base + ((addr - base + 32 * beat) % window);
  endfunction

  // Payload, with random strobes unless the burst covers whole lines
  function void fill_payload();
    wdata.delete();
    wstrb.delete();
    for (int beat = 0; beat <= len; beat++) begin
      bit [255:0] data;
      bit [ 31:0] strb;
      for (int w = 0; w < 8; w++) data[w*32+:32] = $urandom();
      if (full_strobes) strb = '1;
      else begin
        strb = $urandom();
        if ($urandom_range(3) == 0) strb = '1;
        if ($urandom_range(7) == 0) strb = '0;
      end
      wdata.push_back(data);
      wstrb.push_back(strb);
    end
  endfunction
endclass

// Ready delays and traffic shape of the device
class kl_dev_cfg;
  rand int unsigned bready_pct;
  rand int unsigned rready_pct;
  rand int unsigned hold_max;

  constraint c_ready {
    bready_pct inside {[20 : 100]};
    rready_pct inside {[20 : 100]};
  }

  // A ready may also be held low for a stretch of up to hold_max cycles
  constraint c_hold {hold_max <= 40;}

  function void no_backpressure();
    bready_pct = 100;
    rready_pct = 100;
    hold_max   = 0;
  endfunction
endclass

class kl_dev_agent;
  virtual kl_stash_if vif;
  kl_scoreboard sb;
  kl_dev_cfg cfg;
  longint cyc;
  int errors;
  bit verbose;

  // Tests that leave the port to the agent enable it; others drive it alone
  bit enabled;

  // Bursts waiting for their address handshake, and write data to send
  kl_dev_burst aw_q[$];
  kl_dev_burst ar_q[$];
  kl_dev_burst w_q[$];
  int w_beat;
  longint aw_ready_at;
  longint ar_ready_at;

  // Outstanding responses per ID, and the lines each burst touches
  int b_owed[int];
  int r_owed[int];
  kl_dev_burst b_wait[int][$];
  kl_dev_burst r_wait[int][$];
  int line_writes[longint][int];

  // Values driven for the coming edge
  bit out_awvalid;
  bit out_wvalid;
  bit out_arvalid;
  bit out_bready;
  bit out_rready;
  int b_hold;
  int r_hold;

  // Counters and the first handshake after reset
  longint writes_accepted;
  longint reads_accepted;
  longint w_beats;
  longint w_stalls;
  longint aw_stalls;
  longint r_beats;
  longint b_seen;
  longint b_errors;
  longint r_errors;
  longint first_aw_cyc;
  longint first_ready_cyc;
  longint ready_during_reset;
  longint last_activity;

  function new(virtual kl_stash_if vif, kl_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    cfg = new();
    cfg.no_backpressure();
    errors = 0;
    verbose = 0;
    enabled = 0;
    reset();
  endfunction

  function void set_scoreboard(kl_scoreboard sb);
    this.sb = sb;
  endfunction

  function void reset();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    w_beat = 0;
    b_owed.delete();
    r_owed.delete();
    b_wait.delete();
    r_wait.delete();
    line_writes.delete();
    out_awvalid = 0;
    out_wvalid = 0;
    out_arvalid = 0;
    out_bready = 0;
    out_rready = 0;
    b_hold = 0;
    r_hold = 0;
    writes_accepted = 0;
    reads_accepted = 0;
    w_beats = 0;
    w_stalls = 0;
    aw_stalls = 0;
    r_beats = 0;
    b_seen = 0;
    b_errors = 0;
    r_errors = 0;
    first_aw_cyc = -1;
    first_ready_cyc = -1;
    ready_during_reset = 0;
    last_activity = 0;
    aw_ready_at = 0;
    ar_ready_at = 0;
    cyc = 0;
    drive();
  endfunction

  function void fail(string msg);
    errors++;
    $error("[DEV] cycle %0d: %s", cyc, msg);
  endfunction

  // Lines of a burst, once each
  function void burst_lines(kl_dev_burst b, ref longint lines[$]);
    bit seen[longint];
    lines.delete();
    for (int beat = 0; beat <= b.len; beat++) begin
      longint line;
      line = (b.beat_addr(beat) >> 6) & ((longint'(1) << 38) - 1);
      if (!seen.exists(line)) lines.push_back(line);
      seen[line] = 1;
    end
  endfunction

  // Writes of two IDs to one line with the same opcode look alike where a
  // slice admits them, so such a burst waits until the other one is answered
  function bit conflicts(kl_dev_burst b);
    longint lines[$];
    if (!b.write) return 0;
    burst_lines(b, lines);
    foreach (lines[i]) begin
      if (!line_writes.exists(lines[i])) continue;
      foreach (line_writes[lines[i]][writer])
        if (writer / 2 != b.id && writer % 2 == b.hint) return 1;
    end
    return 0;
  endfunction

  // Writers of each line, by ID and hint
  function void hold_lines(kl_dev_burst b, int step);
    longint lines[$];
    int writer;
    if (!b.write) return;
    burst_lines(b, lines);
    writer = 2 * b.id + b.hint;
    foreach (lines[i]) begin
      if (!line_writes.exists(lines[i]) || !line_writes[lines[i]].exists(writer))
        line_writes[lines[i]][writer] = 0;
      line_writes[lines[i]][writer] += step;
      if (line_writes[lines[i]][writer] == 0) line_writes[lines[i]].delete(writer);
      if (line_writes[lines[i]].num() == 0) line_writes.delete(lines[i]);
    end
  endfunction

  // Queue a burst; its gap counts from when it reaches the head
  function void send(kl_dev_burst b);
    if (b.write && b.wdata.size() == 0) b.fill_payload();
    hold_lines(b, 1);
    if (b.write) begin
      aw_q.push_back(b);
      b_wait[b.id].push_back(b);
    end else begin
      ar_q.push_back(b);
      r_wait[b.id].push_back(b);
    end
  endfunction

  function int outstanding();
    int n;
    n = aw_q.size() + ar_q.size() + w_q.size();
    foreach (b_owed[id]) n += b_owed[id];
    foreach (r_owed[id]) n += r_owed[id];
    return n;
  endfunction

  function bit idle();
    return outstanding() == 0;
  endfunction

  // Readies of the block while it is in reset or sweeping
  function void check_held(string when);
    if (!enabled) return;
    if (vif.awready === 1'b1 || vif.wready === 1'b1 || vif.arready === 1'b1) begin
      ready_during_reset++;
      fail($sformatf("stash port ready (aw %b w %b ar %b) %s", vif.awready, vif.wready,
                     vif.arready, when));
    end
    if (vif.bvalid === 1'b1 || vif.rvalid === 1'b1) fail($sformatf("stash port answers %s", when));
  endfunction

  function void sample (longint now);
    bit aw_taken;
    bit w_taken;
    bit ar_taken;
    cyc = now;
    if (!enabled) return;
    if (first_ready_cyc < 0 && (vif.awready === 1'b1 || vif.arready === 1'b1))
      first_ready_cyc = cyc;
    aw_taken = out_awvalid && vif.awready === 1'b1;
    w_taken = out_wvalid && vif.wready === 1'b1;
    if (out_awvalid && !aw_taken) aw_stalls++;
    if (out_wvalid && !w_taken) w_stalls++;
    ar_taken = out_arvalid && vif.arready === 1'b1;

    // Address handshakes
    if (aw_taken) begin
      kl_dev_burst b;
      b = aw_q.pop_front();
      w_q.push_back(b);
      b_owed[b.id] = b_owed.exists(b.id) ? b_owed[b.id] + 1 : 1;
      writes_accepted++;
      last_activity = cyc;
      if (first_aw_cyc < 0) first_aw_cyc = cyc;
      if (verbose) $display("[DEV] %0d: AW %s", cyc, b.describe());
      sb.stash.dev_write_accepted(cyc, b.id, b.addr, b.len, b.kind, b.size, b.hint, b.wdata, b.wstrb);
      aw_ready_at = cyc + 1;
    end
    if (ar_taken) begin
      kl_dev_burst b;
      b = ar_q.pop_front();
      r_owed[b.id] = r_owed.exists(b.id) ? r_owed[b.id] + 1 : 1;
      reads_accepted++;
      last_activity = cyc;
      if (verbose) $display("[DEV] %0d: AR %s", cyc, b.describe());
      sb.stash.dev_read_accepted(cyc, b.id, b.addr, b.len, b.kind, b.size);
      ar_ready_at = cyc + 1;
    end

    // Write data, in address order
    if (w_taken) begin
      w_beats++;
      last_activity = cyc;
      if (w_beat == w_q[0].len) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end else w_beat++;
    end

    // Responses
    if (out_bready && vif.bvalid === 1'b1) take_b();
    if (out_rready && vif.rvalid === 1'b1) take_r();

    choose_outputs();
  endfunction

  function void take_b();
    int id;
    id = vif.bid;
    last_activity = cyc;
    b_seen++;
    if (vif.bresp !== 2'b00) b_errors++;
    if (!b_owed.exists(id) || b_owed[id] == 0) fail($sformatf("BRESP for ID %0d with no write", id));
    else begin
      kl_dev_burst b;
      b_owed[id]--;
      if (b_owed[id] == 0) b_owed.delete(id);
      b = b_wait[id].pop_front();
      b.bresp = vif.bresp;
      b.done = 1;
      hold_lines(b, -1);
    end
    if (verbose) $display("[DEV] %0d: B id %0d resp %0d", cyc, id, vif.bresp);
    sb.stash.dev_bresp(cyc, id, vif.bresp);
  endfunction

  function void take_r();
    int id;
    id = vif.rid;
    last_activity = cyc;
    r_beats++;
    if (vif.rresp !== 2'b00) r_errors++;
    if (!r_owed.exists(id) || r_owed[id] == 0) fail($sformatf("R beat for ID %0d with no read", id));
    else begin
      r_wait[id][0].rdata.push_back(vif.rdata);
      r_wait[id][0].rresp.push_back(vif.rresp);
      if (vif.rlast === 1'b1) begin
        kl_dev_burst b;
        r_owed[id]--;
        if (r_owed[id] == 0) r_owed.delete(id);
        b = r_wait[id].pop_front();
        b.done = 1;
        hold_lines(b, -1);
      end
    end
    if (verbose)
      $display("[DEV] %0d: R id %0d resp %0d last %0d", cyc, id, vif.rresp, vif.rlast);
    sb.stash.dev_rbeat(cyc, id, vif.rdata, vif.rresp, vif.rlast);
  endfunction

  // Offer the queued bursts at once, also while the block is in reset
  function void prime();
    aw_ready_at = cyc;
    ar_ready_at = cyc;
    if (aw_q.size() != 0) aw_q[0].gap = 0;
    if (ar_q.size() != 0) ar_q[0].gap = 0;
    choose_outputs();
  endfunction

  // Valids stay up until taken; readies follow the configured delays
  function void choose_outputs();
    out_awvalid = aw_q.size() != 0 && cyc >= aw_ready_at + aw_q[0].gap;
    out_arvalid = ar_q.size() != 0 && cyc >= ar_ready_at + ar_q[0].gap;
    out_wvalid = w_q.size() != 0;
    if (b_hold > 0) begin
      b_hold--;
      out_bready = 0;
    end else begin
      out_bready = $urandom_range(99) < cfg.bready_pct;
      if (!out_bready && cfg.hold_max > 0) b_hold = $urandom_range(cfg.hold_max);
    end
    if (r_hold > 0) begin
      r_hold--;
      out_rready = 0;
    end else begin
      out_rready = $urandom_range(99) < cfg.rready_pct;
      if (!out_rready && cfg.hold_max > 0) r_hold = $urandom_range(cfg.hold_max);
    end
  endfunction

  function void drive();
    kl_dev_burst b;
    if (!enabled) return;
    vif.awvalid = out_awvalid;
    if (out_awvalid) begin
      b = aw_q[0];
      vif.awid = b.id;
      vif.awaddr = b.addr;
      vif.awlen = b.len;
      vif.awsize = b.size;
      vif.awburst = b.kind;
      vif.awuser = b.hint;
    end
    vif.arvalid = out_arvalid;
    if (out_arvalid) begin
      b = ar_q[0];
      vif.arid = b.id;
      vif.araddr = b.addr;
      vif.arlen = b.len;
      vif.arsize = b.size;
      vif.arburst = b.kind;
    end
    vif.wvalid = out_wvalid;
    if (out_wvalid) begin
      b = w_q[0];
      vif.wdata = b.wdata[w_beat];
      vif.wstrb = b.wstrb[w_beat];
      vif.wlast = w_beat == b.len;
    end else begin
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.wlast = 0;
    end
    vif.bready = out_bready;
    vif.rready = out_rready;
  endfunction
endclass

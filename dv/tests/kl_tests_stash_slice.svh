// Stash line operations through the stash port, one line per burst

// Each burst is one line, so every write, read, completion and beat of the
// slice flows can be told apart by its AXI ID. The reference model does not
// know stash operations yet, so the scoreboard runs silent here and the test
// checks core data, memory, responses and read data itself.
class kl_test_stash_slice extends kl_test_base;
  bit [1:0] bresp[int];
  bit [1:0][255:0] beats[int];
  bit [1:0][1:0] rresp[int];
  int beat_count[int];
  int b_seen;
  int b_errors;
  bit repeat_ids = 0;

  // Record B responses and R beats by ID
  task monitor();
    forever begin
      @(posedge env.sys.clk);
      #(SAMPLE_DELAY);
      if (env.stash.bvalid && env.stash.bready) begin
        int id;
        id = int'(env.stash.bid);
        if (bresp.exists(id) && !repeat_ids) fail($sformatf("second B response for ID %0d", id));
        if (env.stash.bresp != 2'd0) b_errors++;
        bresp[id] = env.stash.bresp;
        b_seen++;
      end
      if (env.stash.rvalid && env.stash.rready) begin
        int id;
        int beat;
        id   = int'(env.stash.rid);
        beat = beat_count.exists(id) ? beat_count[id] : 0;
        if (beat == 0) begin
          beats[id] = '0;
          rresp[id] = '0;
        end
        if (beat < 2) begin
          beats[id][beat] = env.stash.rdata;
          rresp[id][beat] = env.stash.rresp;
        end
        if (env.stash.rlast != (beat == 1))
          fail($sformatf("RLAST wrong on beat %0d of ID %0d", beat, id));
        beat_count[id] = beat + 1;
      end
    end
  endtask

  // Wait until a channel's valid is taken, sampling ready late in each cycle
  task wait_taken(string chan);
    bit taken;
    forever begin
      #(SAMPLE_DELAY - DRIVE_DELAY);
      case (chan)
        "aw": taken = env.stash.awready;
        "w": taken = env.stash.wready;
        default: taken = env.stash.arready;
      endcase
      @(posedge env.sys.clk);
      #(DRIVE_DELAY);
      if (taken) break;
    end
    case (chan)
      "aw": env.stash.awvalid = 1'b0;
      "w": env.stash.wvalid = 1'b0;
      default: env.stash.arvalid = 1'b0;
    endcase
  endtask

  // Write one line: address, then both beats
  task send_write(int id, bit hint, longint line, bit [63:0] strb, bit [511:0] data);
    @(posedge env.sys.clk);
    #(DRIVE_DELAY);
    env.stash.awid = 8'(id);
    env.stash.awaddr = 44'(line << 6);
    env.stash.awlen = 8'd1;
    env.stash.awsize = 3'd5;
    env.stash.awburst = 2'd1;
    env.stash.awuser = hint;
    env.stash.awvalid = 1'b1;
    wait_taken("aw");
    for (int beat = 0; beat < 2; beat++) begin
      env.stash.wdata  = data[beat*256+:256];
      env.stash.wstrb  = strb[beat*32+:32];
      env.stash.wlast  = (beat == 1);
      env.stash.wvalid = 1'b1;
      wait_taken("w");
    end
  endtask

  task send_read(int id, longint line);
    @(posedge env.sys.clk);
    #(DRIVE_DELAY);
    env.stash.arid = 8'(id);
    env.stash.araddr = 44'(line << 6);
    env.stash.arlen = 8'd1;
    env.stash.arsize = 3'd5;
    env.stash.arburst = 2'd1;
    env.stash.arvalid = 1'b1;
    wait_taken("ar");
  endtask

  // Wait for the B response of one write and check it
  task wait_b(int id, bit [1:0] want, string what);
    int waited;
    waited = 0;
    while (!bresp.exists(
        id
    ) && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!bresp.exists(id)) fail($sformatf("%s: no B response for ID %0d", what, id));
    else if (bresp[id] != want)
      fail($sformatf("%s: BRESP %0d, expected %0d", what, bresp[id], want));
    else note($sformatf("%s: BRESP %0d after %0d cycles", what, want, waited));
    bresp.delete(id);
  endtask

  // Wait for both beats of a read and check them
  task wait_read(int id, bit [511:0] want, bit want_err, string what);
    int waited;
    bit [1:0] want_resp;
    waited = 0;
    want_resp = want_err ? 2'd2 : 2'd0;
    while ((!beat_count.exists(
        id
    ) || beat_count[id] < 2) && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!beat_count.exists(id) || beat_count[id] != 2) begin
      fail($sformatf(
           "%s: %0d beats for ID %0d", what, beat_count.exists(id) ? beat_count[id] : 0, id));
      return;
    end

    // A failed beat carries no data, so only a good line is compared. Both
    // beats sit in one packed word per ID because Verilator stops on a read
    // of a wide element of an unpacked array held in an associative array.
    if (!want_err && beats[id] != want) fail($sformatf("%s: wrong data", what));
    if (rresp[id][0] != want_resp || rresp[id][1] != want_resp)
      fail($sformatf("%s: RRESP %0d %0d, expected %0d", what, rresp[id][0], rresp[id][1], want_resp
           ));
    note($sformatf("%s: both beats after %0d cycles", what, waited));
    beat_count.delete(id);
  endtask

  function bit [511:0] random_line();
    bit [511:0] v;
    for (int i = 0; i < 16; i++) v[i*32+:32] = $urandom();
    return v;
  endfunction

  function bit [511:0] merge(bit [511:0] old, bit [511:0] data, bit [63:0] strb);
    for (int b = 0; b < 64; b++) if (strb[b]) old[b*8+:8] = data[b*8+:8];
    return old;
  endfunction

  task expect_core_data(int core, longint line, bit [511:0] want, string what);
    request(core, REQ_RD_SHARED, line);
    if (env.cores[core].get_data(line) != want)
      fail($sformatf("%s: core %0d read wrong data", what, core));
    else note($sformatf("%s: core %0d reads the written line", what, core));
  endtask

  virtual task run(kl_env env);
    int s;
    longint a;
    longint b;
    longint c;
    longint d;
    longint e;
    longint f;
    longint g;
    bit [511:0] v;
    bit [511:0] w;
    bit [63:0] part;
    super.run(env);
    env.sb.set_silent(1);
    fork
      monitor();
    join_none
    s = env.num_slices - 1;
    a = env.amap.make_line(s, 3, 'h21);
    b = env.amap.make_line(s, 4, 'h22);
    c = env.amap.make_line(s, 5, 'h23);
    d = env.amap.make_line(s, 6, 'h24);
    e = env.amap.make_line(s, 7, 'h25);
    f = env.amap.make_line(s, 8, 'h26);
    part = 64'h0000_ff00_0000_00f0;

    note("hinted whole-line write allocates a line that no one holds");
    v = random_line();
    send_write(1, 1, a, '1, v);
    wait_b(1, 2'd0, "stash write miss");
    expect_core_data(0, a, v, "stash write miss");

    note("hinted whole-line write invalidates the core copy");
    v = random_line();
    send_write(2, 1, a, '1, v);
    wait_b(2, 2'd0, "stash write hit");
    if (env.cores[0].get_state(a) != LINE_I) fail("core 0 kept its copy of the stashed line");
    expect_core_data(1, a, v, "stash write hit");

    note("device write to a line that is not resident goes to memory");
    w = random_line();
    send_write(3, 0, b, '1, w);
    wait_b(3, 2'd0, "device write miss");
    env.drain();
    if (env.store.read(b) != w) fail("device write miss: memory does not hold the line");

    note("partial device write to a line that is not resident carries its strobes");
    w = random_line();
    send_write(4, 0, e, part, w);
    wait_b(4, 2'd0, "partial device write miss");
    env.drain();
    if (env.store.read(e) != merge(kl_mem_init(e), w, part))
      fail("partial device write miss: memory is not merged under the strobes");

    note("device write updates a resident line");
    v = random_line();
    send_write(5, 0, a, '1, v);
    wait_b(5, 2'd0, "device write hit");
    expect_core_data(2, a, v, "device write hit");

    note("device read of a resident line held shared");
    send_read(6, a);
    wait_read(6, v, 0, "device read hit");

    note("device read of a line that is not resident");
    send_read(7, c);
    wait_read(7, kl_mem_init(c), 0, "device read miss");

    note("device read of a line a core holds in M");
    request(3, REQ_RD_UNIQUE, f);
    env.cores[3].store(f);
    w = env.cores[3].get_data(f);
    send_read(8, f);
    wait_read(8, w, 0, "device read of an M line");
    expect_core_data(0, f, w, "line after the device read");

    note("partial hinted write into a resident line merges in the array");
    w = random_line();
    send_write(9, 1, a, part, w);
    wait_b(9, 2'd0, "partial stash write hit");
    v = merge(v, w, part);
    expect_core_data(1, a, v, "partial stash write hit");

    note("partial hinted write into a line a core holds in M merges over its data");
    request(2, REQ_RD_UNIQUE, a);
    env.cores[2].store(a);
    v = env.cores[2].get_data(a);
    w = random_line();
    send_write(10, 1, a, part, w);
    wait_b(10, 2'd0, "partial stash write over M");
    v = merge(v, w, part);
    expect_core_data(0, a, v, "partial stash write over M");

    note("partial hinted write allocates and merges over memory");
    w = random_line();
    send_write(11, 1, d, part, w);
    wait_b(11, 2'd0, "partial stash write miss");
    expect_core_data(3, d, merge(kl_mem_init(d), w, part), "partial stash write miss");

    note("partial hinted write whose merge read fails sends the device bytes to memory");
    g = env.amap.make_line(s, 9, 'h27);
    env.mems[s].cfg.rd_err_line[g] = AXI_SLVERR;
    w = random_line();
    send_write(12, 1, g, part, w);
    wait_b(12, 2'd0, "failed merge read");
    env.drain();
    if (env.store.read(g) != merge(kl_mem_init(g), w, part))
      fail("failed merge read: memory does not hold the device bytes");
    env.mems[s].cfg.rd_err_line.delete(g);
    expect_core_data(0, g, merge(kl_mem_init(g), w, part), "failed merge read");

    note("the same, and memory refuses the write too");
    g = env.amap.make_line(s, 10, 'h28);
    env.mems[s].cfg.rd_err_line[g] = AXI_SLVERR;
    env.mems[s].cfg.wr_err_line[g] = AXI_SLVERR;
    send_write(13, 1, g, part, random_line());
    wait_b(13, 2'd2, "failed merge read and write");
    env.mems[s].cfg.rd_err_line.delete(g);
    env.mems[s].cfg.wr_err_line.delete(g);

    note("device read whose memory read fails");
    g = env.amap.make_line(s, 11, 'h29);
    env.mems[s].cfg.rd_err_line[g] = AXI_SLVERR;
    send_read(14, g);
    wait_read(14, kl_mem_init(g), 1, "failed device read");
    env.mems[s].cfg.rd_err_line.delete(g);

    // The injector watches the array of slice 0
    if (s == 0) begin
      kl_ded_injector injector;
      int bits[$];
      int errors_before;
      injector = new(env);
      g = env.amap.make_line(0, 12, 'h2a);
      note("partial write over a word with a double-bit error poisons it");
      bits = '{3, 17};
      injector.arm(12, -1, 0, bits);
      v = random_line();
      send_write(15, 1, g, '1, v);
      wait_b(15, 2'd0, "stash write before the flip");
      env.wait_cycles(20);
      if (!injector.fired) fail("the flip never reached the array");

      // The strobes leave bytes 0 to 3 of word 0 to the lost old value
      w = random_line();
      send_write(17, 1, g, part, w);
      wait_b(17, 2'd0, "partial write over the bad word");
      errors_before = env.cores[1].data_errors;
      request(1, REQ_RD_SHARED, g);
      if (env.cores[1].data_errors != errors_before + 1)
        fail("core 1 read the poisoned line without the error flag");
      if (env.cores[1].get_state(g) != LINE_I) fail("core 1 kept the poisoned line");

      note("whole-word writes clear the poison");
      send_write(18, 1, g, '1, v);
      wait_b(18, 2'd0, "whole-line write over the poison");
      errors_before = env.cores[2].data_errors;
      expect_core_data(2, g, v, "whole-line write over the poison");
      if (env.cores[2].data_errors != errors_before)
        fail("the cleaned line still has the error flag");
    end

    env.drain();
    note($sformatf("%0d B responses seen", b_seen));
    if (b_seen != ((s == 0) ? 13 : 10))
      fail($sformatf("%0d B responses, expected %0d", b_seen, (s == 0) ? 13 : 10));

    // Drop the silent scoreboard's findings and retire it with a reset, so
    // that the closing checks start from a clean model
    env.sb.errors = 0;
    env.reset();
    env.wait_ready();
  endtask
endclass

// Stream of whole-line hinted writes over several IDs, for throughput
class kl_test_stash_stream extends kl_test_stash_slice;
  int bursts = 64;
  int lines_per_burst = 4;
  int ids = 16;
  longint first_w;
  longint last_w;
  int w_beats;
  int aw_done;

  task drive_aw();
    for (int i = 0; i < bursts; i++) begin
      longint line;
      line = longint'('h4000 + i * lines_per_burst);
      @(posedge env.sys.clk);
      #(DRIVE_DELAY);
      env.stash.awid = 8'(i % ids);
      env.stash.awaddr = 44'(line << 6);
      env.stash.awlen = 8'(2 * lines_per_burst - 1);
      env.stash.awsize = 3'd5;
      env.stash.awburst = 2'd1;
      env.stash.awuser = 1'b1;
      env.stash.awvalid = 1'b1;
      wait_taken("aw");
      aw_done++;
    end
  endtask

  // Offer a beat in every cycle and count the cycles in which one is taken
  task drive_w();
    int beat;
    int total;
    bit taken;
    total = bursts * lines_per_burst * 2;
    beat  = 0;
    @(posedge env.sys.clk);
    #(DRIVE_DELAY);
    while (beat < total) begin
      env.stash.wdata  = {8{32'(beat)}};
      env.stash.wstrb  = '1;
      env.stash.wlast  = (beat % (2 * lines_per_burst)) == (2 * lines_per_burst - 1);
      env.stash.wvalid = 1'b1;
      #(SAMPLE_DELAY - DRIVE_DELAY);
      taken = env.stash.wready;
      @(posedge env.sys.clk);
      #(DRIVE_DELAY);
      if (taken) begin
        if (beat == 0) first_w = env.cyc;
        last_w = env.cyc;
        beat++;
        w_beats++;
      end
    end
    env.stash.wvalid = 1'b0;
  endtask

  virtual task run(kl_env env);
    real per_cycle;
    longint span;
    this.env   = env;
    repeat_ids = 1;
    start();
    env.sb.set_silent(1);
    fork
      monitor();
    join_none
    note($sformatf("%0d bursts of %0d lines over %0d IDs", bursts, lines_per_burst, ids));
    fork
      drive_aw();
      drive_w();
    join
    for (int i = 0; i < 20000 && b_seen < bursts; i++) env.wait_cycles(1);
    span = last_w - first_w + 1;
    per_cycle = real'(w_beats) / real'(span);
    $display("[TEST] stash stream: %0d W beats in %0d cycles, %.3f beats and %.3f lines per cycle",
             w_beats, span, per_cycle, per_cycle / 2.0);
    if (b_seen != bursts) fail($sformatf("%0d B responses, expected %0d", b_seen, bursts));
    if (b_errors != 0) fail($sformatf("%0d B responses with an error", b_errors));
    if (w_beats != span)
      fail($sformatf("W took %0d beats in %0d cycles, not one a cycle", w_beats, span));
    env.drain();
    env.sb.errors = 0;
    env.reset();
    env.wait_ready();
  endtask
endclass

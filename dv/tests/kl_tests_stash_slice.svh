// Slice stash ports driven straight from the test

// Line operations go into each slice's stash port without the stash unit.
// The reference model does not know these operations, so the scoreboard
// runs silent here and the test checks core data, memory, completions and
// device read beats itself.
class kl_test_stash_slice extends kl_test_base;
  bit [1:0] stc_resp[int];
  bit [255:0] beats[int][2];
  bit beat_err[int][2];
  int beat_count[int];
  int credits_owed;
  int stc_seen;

  // Record completions and device read beats, and return one credit a beat
  task monitor();
    forever begin
      @(posedge env.sys.clk);
      #(SAMPLE_DELAY);
      for (int s = 0; s < env.num_slices; s++) begin
        virtual kl_stq_if vif;
        vif = kl_stq_pkg::vifs[s];
        if (vif.stc_valid) begin
          int key;
          key = s * 64 + int'(vif.stc_flit[STC_HANDLE_LSB+:STQ_HANDLE_W]);
          if (stc_resp.exists(key))
            fail($sformatf("second completion for slice %0d handle %0d", s, key % 64));
          stc_resp[key] = vif.stc_flit[STC_RESP_LSB+:2];
          stc_seen++;
        end
      end
      if (kl_stq_pkg::vifs[0].ddat_valid) begin
        bit [DDAT_W-1:0] f;
        int rid;
        int beat;
        f = kl_stq_pkg::vifs[0].ddat_flit;
        rid = int'(f[DDAT_RID_LSB+:MSG_RID_W]);
        beat = int'(f[DDAT_BEAT_BIT]);
        beats[rid][beat] = f[DDAT_DATA_LSB+:MSG_DATA_W];
        beat_err[rid][beat] = f[DDAT_ERR_BIT];
        beat_count[rid] = beat_count.exists(rid) ? beat_count[rid] + 1 : 1;
        credits_owed++;
      end
    end
  endtask

  task credit_return();
    forever begin
      @(posedge env.sys.clk);
      #(DRIVE_DELAY);
      kl_stq_pkg::vifs[0].ddat_credit = (credits_owed > 0);
      if (credits_owed > 0) credits_owed--;
    end
  endtask

  // Send one line operation and wait until the slice takes it
  task send(int s, int op, int handle, int cls, longint line, bit [63:0] strb, bit [511:0] data);
    virtual kl_stq_if vif;
    bit [STQ_W-1:0] f;
    bit taken;
    vif = kl_stq_pkg::vifs[s];
    f = '0;
    f[STQ_OP_LSB+:OP_W] = op;
    f[STQ_HANDLE_LSB+:STQ_HANDLE_W] = handle;
    f[STQ_CLS_LSB+:MSG_CLS_W] = cls;
    f[STQ_FULL_BIT] = &strb;
    f[STQ_LINE_LSB+:MSG_LINE_W] = line;
    f[STQ_STRB_LSB+:64] = strb;
    f[STQ_DATA_LSB+:512] = data;
    @(posedge env.sys.clk);
    #(DRIVE_DELAY);
    vif.valid = 1'b1;
    vif.flit  = f;
    forever begin
      #(SAMPLE_DELAY - DRIVE_DELAY);
      taken = vif.ready;
      @(posedge env.sys.clk);
      #(DRIVE_DELAY);
      if (taken) break;
    end
    vif.valid = 1'b0;
  endtask

  // Wait for the completion of one write and check its response
  task wait_stc(int s, int handle, bit [1:0] want, string what);
    int key;
    int waited;
    key = s * 64 + handle;
    waited = 0;
    while (!stc_resp.exists(
        key
    ) && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!stc_resp.exists(key)) fail($sformatf("%s: no completion for handle %0d", what, handle));
    else if (stc_resp[key] != want)
      fail($sformatf("%s: response %0d, expected %0d", what, stc_resp[key], want));
    else note($sformatf("%s: completed with response %0d after %0d cycles", what, want, waited));
    stc_resp.delete(key);
  endtask

  // Wait for both beats of a device read and check them
  task wait_read(int handle, bit [511:0] want, bit want_err, string what);
    int waited;
    waited = 0;
    while ((!beat_count.exists(
        handle
    ) || beat_count[handle] < 2) && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!beat_count.exists(handle) || beat_count[handle] != 2) begin
      fail($sformatf(
           "%s: %0d beats for handle %0d",
           what,
           beat_count.exists(
               handle
           ) ? beat_count[handle] : 0,
           handle
           ));
      return;
    end
    // Memory sends no data with an error, so only a good line is compared
    if (!want_err && {beats[handle][1], beats[handle][0]} != want)
      fail($sformatf("%s: wrong data", what));
    if (beat_err[handle][0] != want_err || beat_err[handle][1] != want_err)
      fail($sformatf(
           "%s: error flags %b%b, expected %b",
           what,
           beat_err[handle][1],
           beat_err[handle][0],
           want_err
           ));
    note($sformatf("%s: both beats after %0d cycles", what, waited));
    beat_count.delete(handle);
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
      credit_return();
    join_none

    // Give the stash destination its credits
    credits_owed = 8;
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
    send(s, OP_STASH_WR, 1, 0, a, '1, v);
    wait_stc(s, 1, STC_OKAY, "stash write miss");
    expect_core_data(0, a, v, "stash write miss");

    note("hinted whole-line write invalidates the core copy");
    v = random_line();
    send(s, OP_STASH_WR, 2, 0, a, '1, v);
    wait_stc(s, 2, STC_OKAY, "stash write hit");
    if (env.cores[0].get_state(a) != LINE_I) fail("core 0 kept its copy of the stashed line");
    expect_core_data(1, a, v, "stash write hit");

    note("device write to a line that is not resident goes to memory");
    w = random_line();
    send(s, OP_DEV_WR, 3, 0, b, '1, w);
    wait_stc(s, 3, STC_OKAY, "device write miss");
    env.drain();
    if (env.store.read(b) != w) fail("device write miss: memory does not hold the line");

    note("partial device write to a line that is not resident carries its strobes");
    w = random_line();
    send(s, OP_DEV_WR, 4, 0, e, part, w);
    wait_stc(s, 4, STC_OKAY, "partial device write miss");
    env.drain();
    if (env.store.read(e) != merge(kl_mem_init(e), w, part))
      fail("partial device write miss: memory is not merged under the strobes");

    note("device write updates a resident line");
    v = random_line();
    send(s, OP_DEV_WR, 5, 0, a, '1, v);
    wait_stc(s, 5, STC_OKAY, "device write hit");
    expect_core_data(2, a, v, "device write hit");

    note("device read of a resident line held shared");
    send(s, OP_DEV_RD, 6, 0, a, '0, '0);
    wait_read(6, v, 0, "device read hit");

    note("device read of a line that is not resident");
    send(s, OP_DEV_RD, 7, 0, c, '0, '0);
    wait_read(7, kl_mem_init(c), 0, "device read miss");

    note("device read of a line a core holds in M");
    request(3, REQ_RD_UNIQUE, f);
    env.cores[3].store(f);
    w = env.cores[3].get_data(f);
    send(s, OP_DEV_RD, 8, 0, f, '0, '0);
    wait_read(8, w, 0, "device read of an M line");
    expect_core_data(0, f, w, "line after the device read");

    note("partial hinted write into a resident line merges in the array");
    w = random_line();
    send(s, OP_STASH_WR, 9, 0, a, part, w);
    wait_stc(s, 9, STC_OKAY, "partial stash write hit");
    v = merge(v, w, part);
    expect_core_data(1, a, v, "partial stash write hit");

    note("partial hinted write into a line a core holds in M merges over its data");
    request(2, REQ_RD_UNIQUE, a);
    env.cores[2].store(a);
    v = env.cores[2].get_data(a);
    w = random_line();
    send(s, OP_STASH_WR, 10, 0, a, part, w);
    wait_stc(s, 10, STC_OKAY, "partial stash write over M");
    v = merge(v, w, part);
    expect_core_data(0, a, v, "partial stash write over M");

    note("partial hinted write allocates and merges over memory");
    w = random_line();
    send(s, OP_STASH_WR, 11, 0, d, part, w);
    wait_stc(s, 11, STC_OKAY, "partial stash write miss");
    expect_core_data(3, d, merge(kl_mem_init(d), w, part), "partial stash write miss");

    note("partial hinted write whose merge read fails sends the device bytes to memory");
    g = env.amap.make_line(s, 9, 'h27);
    env.mems[s].cfg.rd_err_line[g] = AXI_SLVERR;
    w = random_line();
    send(s, OP_STASH_WR, 12, 0, g, part, w);
    wait_stc(s, 12, STC_OKAY, "failed merge read");
    env.drain();
    if (env.store.read(g) != merge(kl_mem_init(g), w, part))
      fail("failed merge read: memory does not hold the device bytes");
    env.mems[s].cfg.rd_err_line.delete(g);
    expect_core_data(0, g, merge(kl_mem_init(g), w, part), "failed merge read");

    note("the same, and memory refuses the write too");
    g = env.amap.make_line(s, 10, 'h28);
    env.mems[s].cfg.rd_err_line[g] = AXI_SLVERR;
    env.mems[s].cfg.wr_err_line[g] = AXI_SLVERR;
    send(s, OP_STASH_WR, 13, 0, g, part, random_line());
    wait_stc(s, 13, STC_SLVERR, "failed merge read and write");
    env.mems[s].cfg.rd_err_line.delete(g);
    env.mems[s].cfg.wr_err_line.delete(g);

    note("device read whose memory read fails");
    g = env.amap.make_line(s, 11, 'h29);
    env.mems[s].cfg.rd_err_line[g] = AXI_SLVERR;
    send(s, OP_DEV_RD, 14, 0, g, '0, '0);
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
      send(0, OP_STASH_WR, 15, 0, g, '1, v);
      wait_stc(0, 15, STC_OKAY, "stash write before the flip");
      env.wait_cycles(20);
      if (!injector.fired) fail("the flip never reached the array");

      // The strobes leave bytes 0 to 3 of word 0 to the lost old value
      w = random_line();
      send(0, OP_STASH_WR, 17, 0, g, part, w);
      wait_stc(0, 17, STC_OKAY, "partial write over the bad word");
      errors_before = env.cores[1].data_errors;
      request(1, REQ_RD_SHARED, g);
      if (env.cores[1].data_errors != errors_before + 1)
        fail("core 1 read the poisoned line without the error flag");
      if (env.cores[1].get_state(g) != LINE_I) fail("core 1 kept the poisoned line");

      note("whole-word writes clear the poison");
      send(0, OP_STASH_WR, 18, 0, g, '1, v);
      wait_stc(0, 18, STC_OKAY, "whole-line write over the poison");
      errors_before = env.cores[2].data_errors;
      expect_core_data(2, g, v, "whole-line write over the poison");
      if (env.cores[2].data_errors != errors_before)
        fail("the cleaned line still has the error flag");
    end

    env.drain();
    note($sformatf("%0d completions seen", stc_seen));
    if (stc_seen != ((s == 0) ? 13 : 10))
      fail($sformatf("%0d completions, expected %0d", stc_seen, (s == 0) ? 13 : 10));

    // Drop the silent scoreboard's findings and retire it with a reset, so
    // that the closing checks start from a clean model
    env.sb.errors = 0;
    env.reset();
    env.wait_ready();
  endtask
endclass

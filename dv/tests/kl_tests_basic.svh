// Smoke, latency, random traffic and reset tests

class kl_test_smoke extends kl_test_base;
  virtual task run(kl_env env);
    longint line;
    int slice;
    longint hits_before;
    super.run(env);
    slice = env.num_slices - 1;
    line  = env.amap.make_line(slice, 3, 'h15);

    // Miss, then check the line against memory
    note($sformatf("core 0 reads line %h in slice %0d", line, slice));
    request(0, REQ_RD_SHARED, line);
    expect_state(0, line, LINE_E);
    if (env.cores[0].get_data(line) != kl_mem_init(line)) fail("first read returned wrong data");

    // Hit after an evict
    note("core 0 evicts the line and reads it again");
    request(0, REQ_EVICT, line);
    expect_state(0, line, LINE_I);
    hits_before = env.probes[slice].hits;
    request(0, REQ_RD_SHARED, line);
    expect_state(0, line, LINE_E);
    if (env.probes[slice].hits != hits_before + 1) fail("second read did not hit");
    if (env.cores[0].get_data(line) != kl_mem_init(line)) fail("second read returned wrong data");
  endtask
endclass

// Read-hit latency with nothing else running
class kl_test_hit_latency extends kl_test_base;
  int lines_per_slice = 4;
  int limit = 12;

  virtual task run(kl_env env);
    longint lines[$];
    int worst;
    int samples;
    super.run(env);
    for (int s = 0; s < env.num_slices; s++)
      for (int i = 0; i < lines_per_slice; i++)
        lines.push_back(env.amap.make_line(s, 5 + 3 * i, 'h40 + i));

    // Fill every line, then drop it silently
    note($sformatf("filling %0d lines", lines.size()));
    foreach (lines[i]) begin
      request(0, REQ_RD_SHARED, lines[i]);
      env.cores[0].drop(lines[i]);
    end

    // Each read now hits, one at a time
    note("reading them again one at a time");
    foreach (lines[i]) begin
      request(0, REQ_RD_SHARED, lines[i]);
      env.cores[0].drop(lines[i]);
      env.wait_cycles(4);
    end

    samples = env.stats.samples(0);
    worst   = env.stats.max_latency(0);
    $display("[TEST] unloaded read-hit latency: min %0d, max %0d cycles over %0d hits (limit %0d)",
             env.stats.min_latency(0), worst, samples, limit);
    if (samples != lines.size())
      fail($sformatf("%0d hits measured, expected %0d", samples, lines.size()));
    if (worst > limit) fail($sformatf("read-hit latency %0d cycles is above %0d", worst, limit));
  endtask
endclass

// Random traffic from every core against the scoreboard
class kl_test_random extends kl_test_base;
  int cycles = 20000;
  int private_lines = 24;
  int shared_lines = 32;
  int set_span = 4;
  int num_classes = 4;

  // Regulator settings of every class, drawn as traffic starts, and the
  // chance in percent that one class gets new settings every 1000 cycles
  kl_mbw_seq mbw_seq;
  int mbw_change_pct = 30;

  // Shared lines crowd a few sets so that victims and back-invalidations occur
  virtual function void setup_pools();
    int weight;
    foreach (env.cores[c]) begin
      kl_core_seq seq;
      seq = env.cores[c].seq;
      if ($value$plusargs("AT_WEIGHT=%d", weight)) seq.w_atomic = weight;
      seq.shared_lines = shared_lines;
      seq.shared_span = set_span;
      seq.shared_tag_base = 'h100;
      seq.own_lines = private_lines;
      seq.own_span = set_span * 2;
      seq.own_tag_base = 'h200 + 'h10 * c;
      env.cores[c].set_class(c % num_classes);
      env.cores[c].cfg.random_on = 1;
    end
  endfunction

  virtual function void configure();
    if (name == "random")
      must_cover('{"result HIT", "result MISS", "victim valid", "result CHAIN", "re-entry", "WB_GO",
                 "SNP_INV in M", "SNP_INV in S"});
    if (name == "random" && env.cores[0].seq.w_atomic > 0)
      must_cover('{"AT_GO", "DATA_AT", "snoop meets own ATOMIC"});
  endfunction

  // Short epochs so that epoch ends fall among fills, leader sets included
  virtual task setup_registers();
    set_epoch_log2(EPOCH_LOG2_MIN);
  endtask

  function longint total_requests();
    longint n;
    n = 0;
    foreach (env.cores[c]) n += env.cores[c].reqs_sent;
    return n;
  endfunction

  // A mix that draws atomics must send them
  function void expect_atomics();
    foreach (env.cores[c]) begin
      if (env.cores[c].cfg.random_on && env.cores[c].seq.w_atomic > 0) begin
        must_cover('{"AT_GO", "DATA_AT"});
        return;
      end
    end
  endfunction

  // New regulator settings for one class
  task mbw_draw(int cls);
    bit en;
    int rate;
    int burst;
    if (mbw_seq == null) mbw_seq = new();
    mbw_seq.draw(en, rate, burst);
    mbw_set(cls, en, rate, burst);
  endtask

  task mbw_random_settings();
    for (int cls = 0; cls < KL_NUM_CLASSES; cls++) mbw_draw(cls);
  endtask

  // Run for a while with random regulator settings, some changed on the way
  task traffic(int length);
    expect_atomics();
    mbw_random_settings();
    for (int i = 0; i < length / 1000 && !env.hung; i++) begin
      env.wait_cycles(1000);
      note($sformatf(
           "%0d requests sent, %0d trackers active", total_requests(), env.active_trackers()));
      if ($urandom_range(99) < mbw_change_pct) mbw_draw($urandom_range(num_classes - 1));
    end
    note($sformatf("%0d regulator settings drawn, %0d of them with EN set, lowest RATE %0d",
                   mbw_seq.draws, mbw_seq.enabled, mbw_seq.lowest_rate));
  endtask

  virtual task run(kl_env env);
    super.run(env);
    void'($value$plusargs("CYCLES=%d", cycles));
    setup_registers();
    setup_pools();
    configure();
    note($sformatf("random traffic from %0d cores for %0d cycles", env.num_cores, cycles));
    traffic(cycles);
  endtask
endclass

// Random traffic from cores that return only the least initial credits the
// specification allows, so that the block must count every one of them
class kl_test_min_credits extends kl_test_random;
  function new();
    cycles = 10000;
  endfunction

  virtual task run(kl_env env);
    foreach (env.cores[c]) begin
      env.cores[c].cfg.credits_snp  = 1;
      env.cores[c].cfg.credits_drsp = 1;
      env.cores[c].cfg.credits_ddat = 2;
    end
    super.run(env);
    env.drain();
    note($sformatf("%0d requests completed with 1, 1 and 2 initial credits per core",
                   total_requests()));
  endtask
endclass

// Backpressure on every memory channel and on every credit the cores return
class kl_test_backpressure extends kl_test_random;
  virtual function void configure();
    must_cover('{"result EVB_WAIT"});
    foreach (env.mems[s]) begin
      env.mems[s].seq.set_backpressure(40);
      env.mems[s].cfg.rd_latency = 60;
      env.mems[s].cfg.wr_latency = 150;
    end
    foreach (env.cores[c]) begin
      env.cores[c].credit_seq.delay_pct = 50;
      env.cores[c].credit_seq.delay_max = 24;
    end
  endfunction
endclass

// Read and write error responses from memory
class kl_test_mem_error extends kl_test_random;
  virtual function void configure();
    foreach (env.mems[s]) begin
      env.mems[s].seq.rd_err_pct = 5;
      env.mems[s].seq.wr_err_pct = 5;
      env.mems[s].seq.err_resp   = (s % 2) ? AXI_DECERR : AXI_SLVERR;
    end
  endfunction

  virtual task run(kl_env env);
    longint read_errors;
    longint write_errors;
    longint flagged;
    super.run(env);
    env.drain();
    read_errors = 0;
    write_errors = 0;
    flagged = 0;
    foreach (env.mems[s]) begin
      read_errors += env.mems[s].read_errors;
      write_errors += env.mems[s].write_errors;
    end
    foreach (env.cores[c]) flagged += env.cores[c].data_errors;
    note($sformatf(
         "%0d read errors, %0d write errors injected, %0d lines flagged at the cores",
         read_errors,
         write_errors,
         flagged
         ));
    if (read_errors == 0 || write_errors == 0) fail("no error was injected");
    if (flagged == 0) fail("no core saw an error flag");

    // Each slice logs its memory's own response code
    foreach (env.mems[s]) begin
      bit [31:0] info;
      int logged_type;
      int logged_resp;
      if (env.mems[s].read_errors == 0 && env.mems[s].write_errors == 0) continue;
      read_slice_reg(s, SREG_ERR_INFO, info);
      logged_type = info[SREG_ERR_TYPE_LSB+:4];
      logged_resp = info[SREG_ERR_SYN_LSB+:2];
      note($sformatf("slice %0d logged type %0d with response %0d", s, logged_type, logged_resp));
      if (logged_type != ERR_MEM_RD && logged_type != ERR_MEM_WR)
        fail($sformatf("slice %0d logged type %0d, expected a memory error", s, logged_type));
      else if (logged_resp != env.mems[s].seq.err_resp)
        fail($sformatf(
             "slice %0d logged response %0d, memory answered %0d",
             s,
             logged_resp,
             env.mems[s].seq.err_resp
             ));
    end
  endtask
endclass

// Reads for ownership that store on the grant and keep the line in M
class kl_dirty_seq extends kl_core_seq;
  constraint c_op_mix {
    foreach (on_i[i])
    on_i[i] dist {
      REQ_RD_SHARED := 1,
      REQ_RD_UNIQUE := 6,
      REQ_ATOMIC := w_atomic
    };
    foreach (on_s[i]) on_s[i] == REQ_UPGRADE;
    foreach (on_e[i]) on_e[i] == ACT_KEEP;
    foreach (on_m[i]) on_m[i] == ACT_KEEP;
  }

  constraint c_store {
    foreach (store[i])
    store[i] dist {
      1 := 60,
      0 := 40
    };
  }

  constraint c_spacing {
    foreach (gap[i])
    gap[i] inside {[0 : 1]};
  }

  function new(kl_addr_map amap, int batch = 64);
    super.new(amap, batch);
  endfunction
endclass

// Mostly dirty victims held in M by the cores, with memory answering at once
class kl_test_dirty_victims extends kl_test_random;
  virtual function void setup_pools();
    foreach (env.cores[c]) begin
      kl_dirty_seq seq;
      seq = new(env.amap);
      env.cores[c].seq = seq;
    end
    super.setup_pools();
  endfunction

  virtual function void configure();
    must_cover('{"victim valid", "SNP_INV in M"});
    foreach (env.mems[s]) begin
      env.mems[s].cfg.rd_latency = 0;
      env.mems[s].cfg.wr_latency = 0;
    end
    foreach (env.cores[c]) env.cores[c].cfg.store_on_grant = 1;
  endfunction

  virtual task run(kl_env env);
    longint snooped;
    super.run(env);
    snooped = 0;
    foreach (env.cores[c]) snooped += env.cores[c].snoops_seen;
    note($sformatf("%0d snoops reached the cores", snooped));
    if (snooped == 0) fail("no victim was back-invalidated");
  endtask
endclass

// Reset in the middle of traffic, then a request in the first cycle it can go
class kl_test_reset_mid extends kl_test_random;
  virtual task run(kl_env env);
    longint line;
    super.run(env);

    note("reset in mid-traffic");
    env.random_traffic(0);
    env.reset();
    line = env.amap.make_line(0, 7, 'h77);
    env.cores[0].issue(REQ_RD_SHARED, line);
    env.wait_ready();
    wait_core_idle(0);
    note($sformatf(
         "first credit at cycle %0d, first request at cycle %0d",
         env.cores[0].first_req_credit_cyc,
         env.cores[0].first_req_cyc
         ));
    if (env.cores[0].first_req_cyc != env.cores[0].first_req_credit_cyc + 1)
      fail("the first request did not go in the cycle after the first credit");
    expect_state(0, line, LINE_E);
    if (env.cores[0].get_data(line) != kl_mem_init(line))
      fail("read after reset returned wrong data");

    // Traffic again after the reset
    setup_pools();
    configure();
    traffic(cycles / 2);
  endtask
endclass

// Random traffic with classes confined to two ways or fewer
class kl_test_narrow_random extends kl_test_random;
  virtual task setup_registers();
    super.setup_registers();
    must_cover('{"result NO_WAY"});
    set_way_mask(0, 'b0011);
    set_way_mask(1, 'b1100);
    set_way_mask(2, 'b0110);
    set_way_mask(3, 'b1000);
  endtask
endclass

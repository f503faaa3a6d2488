// Smoke, random traffic and their variants

class kl_test_smoke extends kl_test_base;
  virtual task run(kl_env env);
    longint line;
    longint hits_before;
    super.run(env);
    line = env.amap.make_line(0, 3, 'h15);

    note($sformatf("core 0 reads line %h", line));
    request(0, REQ_RD_SHARED, line);
    expect_state(0, line, LINE_E);

    note("core 0 evicts it and reads it again");
    request(0, REQ_EVICT, line);
    expect_state(0, line, LINE_I);
    hits_before = env.probes[0].hits;
    request(0, REQ_RD_SHARED, line);
    expect_state(0, line, LINE_E);
    if (env.probes[0].hits != hits_before + 1) fail("second read did not hit");
  endtask
endclass

class kl_test_random extends kl_test_base;
  int cycles = 20000;
  int lines_per_core = 24;
  int shared_lines = 32;

  // Give every core a pool of private and shared lines
  function void setup_pools();
    longint shared_pool[$];
    spread_lines(shared_lines, 8, 'h100, shared_pool);
    foreach (env.cores[c]) begin
      longint own[$];
      spread_lines(lines_per_core, env.num_sets, 'h200 + c, own);
      env.cores[c].cfg.pool = {shared_pool, own};
      env.cores[c].cfg.cls = c % 4;
      env.cores[c].cfg.random_on = 1;
    end
  endfunction

  virtual task run(kl_env env);
    super.run(env);
    setup_pools();
    note($sformatf("random traffic from %0d cores for %0d cycles", env.num_cores, cycles));
    for (int i = 0; i < cycles / 1000 && !env.hung; i++) begin
      env.wait_cycles(1000);
      note($sformatf("%0d requests sent", total_requests()));
    end
  endtask

  function longint total_requests();
    longint n;
    n = 0;
    foreach (env.cores[c]) n += env.cores[c].reqs_sent;
    return n;
  endfunction
endclass

// Tracker and snoop engine unit testbench

module tb_kl_trk;

  import kl_trk_tb_pkg::*;

  logic clk = 0;
  always #1 clk = ~clk;

  kl_trk_tb_if #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) tif (
      .clk(clk)
  );

  // The stash port stays idle in these tests
  kl_trk_tb_dut u_dut (
      .clk               (clk),
      .tif               (tif),
      .stq_adm_handle    ('0),
      .stq_adm_full      (1'b0),
      .stq_adm_strb      ('0),
      .stq_adm_data      ('0),
      .slice_stc_valid   (),
      .slice_stc_flit    (),
      .trk_mrg_valid     (),
      .trk_mrg_set       (),
      .trk_mrg_way       (),
      .trk_mrg_trk       (),
      .trk_mrg_full      (),
      .trk_mrg_strb      (),
      .trk_mrg_data      (),
      .dat_mrg_ready     (1'b1),
      .dat_mrg_done_valid(1'b0),
      .dat_mrg_done_trk  ('0),
      .trk_mrg_atomic    (),
      .trk_mrg_at        (),
      .trk_mrg_dirty     (),
      .dat_mrg_done_wrote(1'b0),
      .dat_mrg_done_refetch(1'b0),
      .dat_mrg_done_at_err(1'b0),
      .dat_mrg_done_old  ('0),
      .trk_at_valid      (),
      .trk_at_tag        (),
      .trk_at_old        (),
      .trk_at_err        (),
      .dout_at_ready     (1'b0),
      .trk_atom_done     (),
      .trk_atom_err      (),
      .trk_evb_wr_strb   (),
      .evb_free_err      (1'b0)
  );

  trk_env env;
  string  test;

  // Quiet inputs before and during reset
  task automatic reset_inputs();
    tif.quiet_inputs(0);
  endtask

  // Random traffic over a few sets with every flow enabled
  task automatic test_random();
    env.replay_pct  = 3;
    env.mem_err_pct = 3;
    env.way_mask[1] = 8'h0f;
    env.random_traffic(8000, 3, 14, 6, 40);
    env.drain(20000);
    env.report();
    if (env.cov_act[ACT_DATA] == 0 || env.cov_act[ACT_COMP] == 0 ||
        env.cov_act[ACT_SNP_SHARED] == 0 || env.cov_act[ACT_SNP_INV] == 0 ||
        env.cov_act[ACT_FILL] == 0 || env.cov_act[ACT_WB_GO] == 0 ||
        env.cov_act[ACT_WB_STALE] == 0 || env.cov_act[ACT_EVICT] == 0)
      env.fail("a flow never ran");
    if (env.cov_kind[RES_CHAIN] == 0 || env.cov_kind[RES_REPLAY] == 0 ||
        env.cov_kind[RES_NO_WAY] == 0)
      env.fail("a wait kind never ran");
    if (env.cov_vic_read == 0 || env.cov_vic_snoop_data == 0 || env.cov_vic_drop == 0 ||
        env.cov_mem_err == 0 || env.cov_snp_data == 0)
      env.fail("a victim or error case never ran");
  endtask

  // Many cores on two lines: chains and snoops back to back
  task automatic test_chain();
    env.random_traffic(4000, 1, 2, 2, 60);
    env.drain(20000);
    env.report();
    if (env.cov_kind[RES_CHAIN] < 20) env.fail("too few chained lookups");
    if (env.cov_snp_data == 0 || env.cov_act[ACT_SNP_INV] == 0) env.fail("no snoops with data");
  endtask

  // Quotas and pool exhaustion
  task automatic test_pools();
    int busy;
    tif.cfg_quota[0+:QUOTA_W] = 7'd3;
    for (int i = 0; i < 6; i++) env.preload(make_line(1, 10 + i), i, 0, '0, 0, 0, CS_I);
    env.ack_hold[0] = 1;
    for (int i = 0; i < 6; i++) void'(env.core_issue(0, OP_RD_SHARED, make_line(1, 10 + i), 0));
    env.run_cycles(200);
    busy = 0;
    foreach (env.tm[t]) if (env.tm[t].ms != MS_IDLE) busy++;
    $display("[tb] class 0 holds %0d trackers with quota 3", busy);
    if (busy != 3 || tif.trk_cls_open[0]) env.fail("quota of class 0 not enforced");
    env.release_acks(0);
    env.drain(4000);

    // Nine write-backs against eight reserved trackers
    for (int i = 0; i < 9; i++) begin
      env.preload(make_line(2 + (i % 4), 20 + i), i / 4, 1, 4'b0010, 1, 0, CS_M);
    end
    env.udat_hold[1] = 1;
    for (int i = 0; i < 9; i++)
      void'(env.core_issue(1, OP_WRITEBACK, make_line(2 + (i % 4), 20 + i), 1));
    env.run_cycles(200);
    busy = 0;
    foreach (env.tm[t]) if (env.tm[t].ms != MS_IDLE) busy++;
    $display("[tb] write-back pool holds %0d trackers", busy);
    if (busy != TRK_WB_NUM || tif.trk_free_valid[POOL_WB])
      env.fail("write-back pool not exhausted");
    env.release_data(1);
    env.drain(4000);
    env.report();
  endtask

  // Third miss in a two-way class waits for a way; the owners retire at
  // offsets around the miss's P4, one of them in the P4 cycle itself
  task automatic test_noway();
    env.way_mask[1]   = 8'h03;
    env.ack_delay_max = 0;
    for (int k = 0; k < 10; k++) begin
      int s = 4 + k;
      line_t a = make_line(s, 1);
      line_t b = make_line(s, 2);
      line_t c = make_line(s, 3);
      int issue_at;
      int release_at;
      env.preload(a, 0, 1, '0, 0, 0, CS_I);
      env.preload(b, 1, 1, '0, 0, 0, CS_I);
      env.ack_hold[1] = 1;
      void'(env.core_issue(1, OP_RD_SHARED, a, 1));
      void'(env.core_issue(1, OP_RD_SHARED, b, 1));
      env.run_cycles(40);
      issue_at   = env.cycle + 10;
      release_at = issue_at + k - 3;
      while (env.cycle <= issue_at + 12) begin
        if (env.cycle == release_at) begin
          env.release_ack_line(1, a);
          env.release_ack_line(1, b);
          env.ack_hold[1] = 0;
        end
        if (env.cycle == issue_at) void'(env.core_issue(2, OP_RD_SHARED, c, 1));
        env.step();
      end
      env.drain(4000);
    end
    env.report();
    if (env.cov_kind[RES_NO_WAY] < 5) env.fail("no-candidate results missing");
    if (env.cov_noway_same == 0) env.fail("no retirement met a no-candidate result in its cycle");
  endtask

  // Memory read data and DAT up lines arriving in the same cycles
  task automatic test_sink();
    env.align_r_udat = 1;
    env.mem_lat_min = 4;
    env.mem_lat_max = 4;
    env.ready_pct = 100;
    for (int k = 0; k < 20; k++) begin
      line_t x = make_line(20 + (k % 8), 40 + k);
      line_t y = make_line(30 + (k % 8), 40 + k);
      env.preload(x, k / 8, 1, 4'b0010, 1, 0, CS_M);
      void'(env.core_issue(1, OP_WRITEBACK, x, 1));
      void'(env.core_issue(2, OP_RD_UNIQUE, y, 1));
      env.run_cycles(3);
    end
    env.drain(4000);
    env.report();
    if (env.cov_sink_same == 0) env.fail("R and DAT up never completed together");
  endtask

  // COMP_ACK, SNP_RESP and DAT up that no tracker expects are logged and dropped
  task automatic test_proto();
    env.random_traffic(600, 2, 8, 4, 40);
    env.drain(8000);
    env.trk_proto_max = 1;
    env.stray_rsp(0, 5, 1);
    env.run_cycles(20);
    if (env.trk_proto_seen != 1) env.fail("stray COMP_ACK not logged");
    env.snp_proto_max = 1;
    env.stray_rsp(1, 6, 0);
    env.run_cycles(20);
    if (env.snp_proto_seen != 1) env.fail("stray SNP_RESP not logged");
    env.trk_proto_max = 3;
    env.queue_data(2, 7, pattern(make_line(3, 3), 77), 0);
    env.run_cycles(20);
    if (env.trk_proto_seen < 2) env.fail("stray DAT up not logged");
    $display("[tb] protocol errors: tracker %0d, snoop %0d", env.trk_proto_seen,
             env.snp_proto_seen);
    env.trk_proto_max = env.trk_proto_seen;
    env.random_traffic(600, 2, 8, 4, 40);
    env.drain(8000);
    env.report();
  endtask

  // Reset in mid-traffic, with requests from the first cycle after it
  task automatic test_reset();
    for (int k = 0; k < 3; k++) begin
      env.replay_pct = 3;
      env.random_traffic(700 + 150 * k, 2, 8, 6, 40);
      $display("[tb] reset with %0d transactions done", env.completed);
      reset_inputs();
      repeat (2 + k) @(negedge clk);
      env = new(tif, test);
      tif.rst_n = 1;
      env.random_traffic(400, 2, 8, 6, 40);
      env.drain(8000);
      if (env.errors != 0) break;
    end
    env.report();
  endtask

  // Heavy backpressure everywhere; the retirement bound must still hold
  task automatic test_bound();
    env.ready_pct = 25;
    env.ack_delay_max = 30;
    env.snoop_delay_max = 20;
    env.mem_lat_max = 120;
    env.way_mask[0] = 8'h03;
    env.random_traffic(6000, 2, 10, 8, 40);
    env.drain(40000);
    env.report();
  endtask

  initial begin
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    tif.rst_n = 1;
    #0.5;
    reset_inputs();
    if (!$value$plusargs("test=%s", test)) test = "random";
    env = new(tif, test);
    void'($value$plusargs("trace_line=%h", env.trace_line));
    repeat (5) @(negedge clk);
    tif.rst_n = 1;
    repeat (2) @(negedge clk);
    $display("[tb] running test %s", test);
    case (test)
      "random": test_random();
      "chain":  test_chain();
      "pools":  test_pools();
      "noway":  test_noway();
      "sink":   test_sink();
      "bound":  test_bound();
      "proto":  test_proto();
      "reset":  test_reset();
      default:  env.fail($sformatf("unknown test %s", test));
    endcase
    if (env.errors == 0 && env.completed > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d transactions", env.errors, env.completed);
    $finish;
  end

endmodule

// Directed tests for cover points that random traffic seldom reaches

// Reads, upgrades and evicts that find the requester alone in the vector
class kl_test_dir_states extends kl_test_base;
  virtual task run(kl_env env);
    longint lines[$];
    super.run(env);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 24;
    same_set_lines(0, 5, 6, 'h610, lines);

    // Requester recorded exclusive after it dropped its copy silently
    note("reads of a line the requester dropped from E");
    request(0, REQ_RD_SHARED, lines[0]);
    env.cores[0].drop(lines[0]);
    request(0, REQ_RD_SHARED, lines[0]);
    expect_state(0, lines[0], LINE_E);
    env.cores[0].drop(lines[0]);
    request(0, REQ_RD_UNIQUE, lines[0]);
    expect_state(0, lines[0], LINE_E);

    // Requester recorded as the only sharer
    note("reads, an upgrade and an evict of a line the requester alone shares");
    for (int i = 1; i <= 4; i++) begin
      request(0, REQ_RD_SHARED, lines[i]);
      request(1, REQ_RD_SHARED, lines[i]);
      expect_state(0, lines[i], LINE_S);
      request(1, REQ_EVICT, lines[i]);
      env.wait_cycles(30);
      wait_trackers_idle();
      case (i)
        1: begin
          env.cores[0].drop(lines[i]);
          request(0, REQ_RD_SHARED, lines[i]);
          expect_state(0, lines[i], LINE_E);
        end
        2: begin
          env.cores[0].drop(lines[i]);
          request(0, REQ_RD_UNIQUE, lines[i]);
          expect_state(0, lines[i], LINE_E);
        end
        3: begin
          request(0, REQ_UPGRADE, lines[i]);
          expect_state(0, lines[i], LINE_E);
        end
        default: begin
          request(0, REQ_EVICT, lines[i]);
          expect_state(0, lines[i], LINE_I);
        end
      endcase
    end
    env.wait_cycles(30);
    wait_trackers_idle();
  endtask

  task wait_trackers_idle(int limit = 20000);
    longint start_cyc;
    start_cyc = env.cyc;
    while (env.active_trackers() != 0 && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail($sformatf("%0d trackers still busy after %0d cycles", env.active_trackers(), limit));
        return;
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// Unexpected core messages of every kind but a bad slice ID, and failed
// maintenance writes
class kl_test_errlog_kinds extends kl_test_base;
  kl_mnt_seq seq;
  int tries;

  virtual task run(kl_env env);
    longint line;
    longint dirty;
    bit [LINE_BITS-1:0] value;
    bit [LINE_BITS-1:0] older;
    kl_req_msg_t req;
    kl_ursp_msg_t rsp;
    kl_udat_msg_t beat;
    start_test(env);

    // Reserved opcode, logged by slice 0 with the line of the flit. Opcode
    // 5 is ATOMIC, so 6 is the lowest reserved one.
    line = env.amap.make_line(1, 7, 'h4D1);
    req.op = 6;
    req.rid = 3;
    req.cls = 0;
    req.line = line;
    clear_log();
    drive_req(2, kl_pack_req(req));
    check_log(0, PERR_REQ_OPCODE, 2, line);

    // COMP_ACK and SNP_RESP that no tracker of slice 1 expects
    rsp.op = URSP_COMP_ACK;
    rsp.slice = 1;
    rsp.trk = 17;
    rsp.shared = 0;
    rsp.data = 0;
    clear_log();
    drive_ursp(1, kl_pack_ursp(rsp));
    check_log(1, PERR_COMP_ACK, 1, 0);
    rsp.op  = URSP_SNP_RESP;
    rsp.trk = 18;
    clear_log();
    drive_ursp(3, kl_pack_ursp(rsp));
    check_log(1, PERR_SNP_RESP, 3, 0);

    // Second data beat with no first
    beat.beat  = 1;
    beat.slice = 1;
    beat.trk   = 19;
    beat.data  = '1;
    clear_log();
    drive_udat(0, kl_pack_udat(beat));
    check_log(1, PERR_DAT_UP, 0, 0);
    check_served();

    // A clean and invalidate whose memory write is refused loses the line
    dirty = env.amap.make_line(0, 11, 'h4F0);
    older = env.store.read(dirty);
    request(0, REQ_RD_UNIQUE, dirty);
    env.cores[0].store(dirty);
    request(0, REQ_WRITEBACK, dirty);
    env.mems[0].cfg.wr_err_line[dirty] = AXI_SLVERR;
    clear_log();
    seq.run_op(kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, dirty, dirty);
    env.mems[0].cfg.wr_err_line.delete(dirty);
    check_mem_write_log(0, dirty);
    request(1, REQ_RD_SHARED, dirty);
    if (env.cores[1].get_data(dirty) != older)
      fail($sformatf("line %h after its refused flush is not memory's older copy", dirty));

    // A plain clean whose memory write is refused keeps the line and its data
    dirty = env.amap.make_line(0, 12, 'h4F1);
    request(0, REQ_RD_UNIQUE, dirty);
    env.cores[0].store(dirty);
    value = env.cores[0].get_data(dirty);
    request(0, REQ_WRITEBACK, dirty);
    env.mems[0].cfg.wr_err_line[dirty] = AXI_SLVERR;
    clear_log();
    seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, dirty, dirty);
    env.mems[0].cfg.wr_err_line.delete(dirty);
    check_mem_write_log(0, dirty);
    request(1, REQ_RD_SHARED, dirty);
    if (env.cores[1].get_data(dirty) != value)
      fail($sformatf("line %h after its refused clean is not the data kept in the array", dirty));
  endtask

  task start_test(kl_env env);
    super.run(env);
    seq = new(env, name);
    fork
      seq.monitor();
    join_none
    seq.setup();
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 24;
  endtask

  // Every core still has its credits and is served
  task check_served();
    env.wait_cycles(20);
    for (int c = 0; c < env.num_cores; c++) begin
      if (env.cores[c].req_credits != CREDITS_REQ || env.cores[c].ursp_credits != CREDITS_URSP ||
          env.cores[c].udat_credits != CREDITS_UDAT)
        fail($sformatf(
             "core %0d holds %0d, %0d and %0d credits after the dropped flits",
             c,
             env.cores[c].req_credits,
             env.cores[c].ursp_credits,
             env.cores[c].udat_credits
             ));
      request(c, REQ_RD_SHARED, env.amap.make_line(c % env.num_slices, 9, 'h4E0 + c + 8 * tries));
    end
    tries++;
  endtask

  task clear_log();
    for (int s = 0; s < env.num_slices; s++) env.apb.write_ok(slice_reg(s, SREG_ERR_CLEAR), 1);
    env.apb.write_ok(REG_IRQ_STATUS, 1 << IRQ_ERR_BIT);
  endtask

  // Drive one flit on a core's channel in place of its model, using its credit
  task drive_req(int core, bit [REQ_W-1:0] flit);
    wait_credit(core, 0);
    env.cores[core].req_credits--;
    env.cores[core].vif.req_valid = 1;
    env.cores[core].vif.req_flit  = flit;
    note($sformatf("core %0d sends REQ flit %h", core, flit));
  endtask

  task drive_ursp(int core, bit [URSP_W-1:0] flit);
    wait_credit(core, 1);
    env.cores[core].ursp_credits--;
    env.cores[core].vif.ursp_valid = 1;
    env.cores[core].vif.ursp_flit  = flit;
    note($sformatf("core %0d sends RSP up flit %h", core, flit));
  endtask

  task drive_udat(int core, bit [UDAT_W-1:0] flit);
    wait_credit(core, 2);
    env.cores[core].udat_credits--;
    env.cores[core].vif.udat_valid = 1;
    env.cores[core].vif.udat_flit  = flit;
    note($sformatf("core %0d sends DAT up flit %h", core, flit));
  endtask

  // Step in after the model has driven its idle channel for this cycle
  task wait_credit(int core, int channel);
    int held;
    forever begin
      @(posedge env.sys.clk);
      #(DRIVE_DELAY + 1);
      case (channel)
        0: held = env.cores[core].req_credits;
        1: held = env.cores[core].ursp_credits;
        default: held = env.cores[core].udat_credits;
      endcase
      if (held > 0 && env.cores[core].idle()) return;
    end
  endtask

  // The first error after the clear, and nothing else logged
  task check_log(int slice, int kind, int core, longint line);
    bit [31:0] value;
    env.wait_cycles(20);
    for (int s = 0; s < env.num_slices; s++) begin
      for (int t = 1; t <= SREG_ERR_CNT_NUM; t++) begin
        read_slice_reg(s, SREG_ERR_CNT_BASE + t - 1, value);
        if (value != ((s == slice && t == ERR_PROTOCOL) ? 1 : 0))
          fail($sformatf(
               "slice %0d counts %0d errors of type %0d after protocol kind %0d", s, value, t, kind
               ));
      end
    end
    read_slice_reg(slice, SREG_ERR_INFO, value);
    if (value[SREG_ERR_TYPE_LSB+:4] != ERR_PROTOCOL || value[SREG_ERR_OVERFLOW_BIT] ||
        value[SREG_ERR_SYN_LSB+PERR_KIND_LSB+:4] != kind ||
        value[SREG_ERR_SYN_LSB+PERR_CORE_LSB+:4] != core)
      fail($sformatf(
           "slice %0d error info %h, expected type %0d kind %0d core %0d",
           slice,
           value,
           ERR_PROTOCOL,
           kind,
           core
           ));
    read_slice_reg(slice, SREG_ERR_LOC, value);
    if (value != 0) fail($sformatf("protocol error location %h, expected 0", value));
    read_slice_reg(slice, SREG_ERR_LINE_LO, value);
    if (value != line[31:0])
      fail($sformatf("protocol error line bits %h, expected %h", value, line[31:0]));
    read_slice_reg(slice, SREG_ERR_LINE_HI, value);
    if (value[5:0] != line[37:32])
      fail($sformatf("protocol error line high bits %h, expected %h", value[5:0], line[37:32]));
    env.apb.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_ERR_BIT]) fail("interrupt status bit 2 clear after a protocol error");
  endtask

  task check_mem_write_log(int slice, longint line);
    bit [31:0] value;
    read_slice_reg(slice, SREG_ERR_CNT_BASE + ERR_MEM_WR - 1, value);
    if (value != 1)
      fail($sformatf("slice %0d counts %0d memory write errors, expected 1", slice, value));
    read_slice_reg(slice, SREG_ERR_INFO, value);
    if (value[SREG_ERR_TYPE_LSB+:4] != ERR_MEM_WR || value[SREG_ERR_SYN_LSB+:2] != AXI_SLVERR)
      fail($sformatf(
           "error info %h after a refused write, expected type %0d response %0d",
           value,
           ERR_MEM_WR,
           AXI_SLVERR
           ));
    read_slice_reg(slice, SREG_ERR_LINE_LO, value);
    if (value != line[31:0])
      fail($sformatf("refused write logged line bits %h, expected %h", value, line[31:0]));
  endtask
endclass

// RSP up and DAT up flits that name a slice outside the build
class kl_test_proto_slice_id extends kl_test_errlog_kinds;
  virtual task run(kl_env env);
    kl_ursp_msg_t rsp;
    kl_udat_msg_t beat;
    start_test(env);

    // COMP_ACK and SNP_RESP, logged by slice 0
    rsp.op = URSP_COMP_ACK;
    rsp.slice = env.num_slices;
    rsp.trk = 0;
    rsp.shared = 0;
    rsp.data = 0;
    clear_log();
    drive_ursp(2, kl_pack_ursp(rsp));
    check_log(0, PERR_SLICE_ID, 2, 0);
    rsp.op  = URSP_SNP_RESP;
    rsp.trk = 1;
    clear_log();
    drive_ursp(1, kl_pack_ursp(rsp));
    check_log(0, PERR_SLICE_ID, 1, 0);

    // Lone second data beat, logged by slice 0 as a slice ID and not a stray beat
    beat.beat  = 1;
    beat.slice = env.num_slices;
    beat.trk   = 0;
    beat.data  = '1;
    clear_log();
    drive_udat(3, kl_pack_udat(beat));
    check_log(0, PERR_SLICE_ID, 3, 0);

    // A line whose beat 0 names slice 1 and whose beat 1 names no slice. No
    // tracker expects beat 0, so slice 1 logs it as a DAT up beat, and beat 1
    // as a slice ID, instead of a second stray beat.
    if (env.num_slices > 1) begin
      beat.beat  = 0;
      beat.slice = 1;
      beat.trk   = 2;
      clear_log();
      drive_udat(3, kl_pack_udat(beat));
      beat.beat  = 1;
      beat.slice = env.num_slices;
      drive_udat(3, kl_pack_udat(beat));
      check_split_line(1, 3);
    end
    check_served();
  endtask

  // Two protocol errors in the slice of beat 0, the slice ID one among them
  task check_split_line(int slice, int core);
    bit [31:0] value;
    env.wait_cycles(20);
    for (int s = 0; s < env.num_slices; s++) begin
      read_slice_reg(s, SREG_ERR_CNT_BASE + ERR_PROTOCOL - 1, value);
      if (value != ((s == slice) ? 2 : 0))
        fail($sformatf("slice %0d counts %0d protocol errors after the split line", s, value));
    end
    read_slice_reg(slice, SREG_ERR_INFO, value);
    note($sformatf("slice %0d error info %h after the split line", slice, value));
    if (value[SREG_ERR_TYPE_LSB+:4] != ERR_PROTOCOL || !value[SREG_ERR_OVERFLOW_BIT] ||
        value[SREG_ERR_SYN_LSB+PERR_KIND_LSB+:4] != PERR_SLICE_ID ||
        value[SREG_ERR_SYN_LSB+PERR_CORE_LSB+:4] != core)
      fail($sformatf(
           "slice %0d error info %h, expected kind %0d of core %0d first, with overflow",
           slice,
           value,
           PERR_SLICE_ID,
           core
           ));
  endtask
endclass

// Every class at its tracker quota, and a quota lowered below the trackers in use
class kl_test_quota_classes extends kl_test_base;
  virtual task run(kl_env env);
    longint lines[$];
    int peak;
    int in_use;
    longint start_cyc;
    super.run(env);
    env.sb.set_env_limits(400, 64, 16);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 200;
    for (int cls = 0; cls < KL_NUM_CLASSES; cls++) begin
      lines.delete();
      for (int i = 0; i < 4; i++)
      lines.push_back(env.amap.make_line(0, (4 * cls + i) % env.num_sets, 'hC00 + 4 * cls + i));
      set_quota(cls, 2);
      note($sformatf("class %0d sends four misses under a quota of 2", cls));
      foreach (lines[i]) env.cores[0].issue(REQ_RD_SHARED, lines[i], cls);

      // Two trackers in flight, then the quota drops to 1 for every fourth class
      peak = 0;
      start_cyc = env.cyc;
      while (!env.hung && env.cyc - start_cyc < 150) begin
        in_use = class_in_use(cls);
        if (in_use > peak) peak = in_use;
        if (peak == 2) break;
        env.wait_cycles(1);
      end
      if (peak != 2) fail($sformatf("class %0d never held 2 general trackers", cls));
      if (cls % 4 == 3) begin
        set_quota(cls, 1);
        if (class_in_use(cls) != 2)
          fail($sformatf("class %0d lost a tracker when its quota was lowered", cls));
      end

      // The quota holds until every miss is served
      start_cyc = env.cyc;
      while (!env.hung && !env.cores[0].idle()) begin
        in_use = class_in_use(cls);
        if (in_use > 2)
          fail($sformatf("class %0d holds %0d trackers under a quota of 2", cls, in_use));
        if (env.cyc - start_cyc > 5000) begin
          fail($sformatf("misses of class %0d not served within 5000 cycles", cls));
          break;
        end
        env.wait_cycles(1);
      end
      set_quota(cls, QUOTA_RESET);
      foreach (lines[i]) env.cores[0].drop(lines[i]);
    end
  endtask

  function int class_in_use(int cls);
    int n;
    n = 0;
    for (int t = 0; t < TRK_GEN_NUM; t++)
    if (env.sb.slices[0].trk[t].state != KL_TS_IDLE && env.sb.slices[0].trk[t].cls == cls) n++;
    return n;
  endfunction
endclass

// An epoch that ends while a leader set waits for its fill
class kl_test_epoch_leader extends kl_test_dir_states;
  // Sets 1 to 62 apart from the leader sets 21 and 42
  function int filler_set(int i);
    int set;
    set = 1 + i % 60;
    if (set >= 21) set++;
    if (set >= 42) set++;
    return set;
  endfunction

  virtual task run(kl_env env);
    kl_repl_model repl;
    longint epoch;
    longint epochs_before;
    longint last_line;
    longint leader_line;
    bit leader_waiting;
    int finished;
    this.env = env;
    start();
    set_epoch_log2(EPOCH_LOG2_MIN);
    repl  = env.sb.slices[0].repl;
    epoch = longint'(1) << EPOCH_LOG2_MIN;

    // Misses from every core to sets that lead no policy, to near the epoch end
    note($sformatf("misses to %0d fills before the end of a %0d-fill epoch", epoch - 16, epoch));
    finished = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int core = c;
      fork
        begin
          for (int i = 0; repl.epoch_fills + 16 < epoch && !env.hung; i++)
          request(core, REQ_RD_SHARED, env.amap.make_line(
                  0, filler_set(i), 'h400 + 'h100 * core + i / 60));
          finished++;
        end
      join_none
    end
    wait (finished == env.num_cores);
    wait_trackers_idle();
    for (int i = 0; repl.epoch_fills + 2 < epoch && !env.hung; i++)
      request(0, REQ_RD_SHARED, env.amap.make_line(0, filler_set(i), 'h800 + i / 60));

    // The last fill of the epoch comes while a leader-set fill waits for memory
    epochs_before = repl.epochs_done;
    leader_line = env.amap.make_line(0, 21, 'h900);
    last_line = env.amap.make_line(0, 5, 'h900);
    note($sformatf(
         "leader set 21 read of line %h, then the last fill of the epoch to line %h",
         leader_line,
         last_line
         ));
    env.cores[2].issue(REQ_RD_SHARED, leader_line, 0);
    env.wait_cycles(24);
    env.cores[1].issue(REQ_RD_SHARED, last_line, 0);
    while (repl.epochs_done == epochs_before && !env.hung) begin
      if (env.cores[1].idle() && env.cores[2].idle()) break;
      env.wait_cycles(1);
    end
    leader_waiting = 0;
    foreach (env.sb.slices[0].trk[t])
      if (env.sb.slices[0].trk[t].state != KL_TS_IDLE && env.sb.slices[0].trk[t].set == 21 &&
        env.sb.slices[0].trk[t].rd_expected && !env.sb.slices[0].trk[t].rd_done)
        leader_waiting = 1;
    wait_core_idle(1);
    wait_core_idle(2);
    wait_trackers_idle();
    if (repl.epochs_done == epochs_before) fail("no epoch ended");
    else if (!leader_waiting) fail("no leader-set fill waited for memory when the epoch ended");
  endtask
endclass

// Far atomic directed corners

// A refused fill answers DATA_AT before the core has sent AT_DATA, and the
// core's next atomic to the line waits until both are done
class kl_test_at_error_before_operand extends kl_test_at_base;
  int holds[$] = '{1, 2, 3, 5, 8};
  int offsets[$] = '{-4, -2, -1, 0, 1, 2, 3, 5, 8, 16, 32, 64};
  int early;

  virtual task run(kl_env env);
    int lag;
    int measured;
    super.run(env);
    must_cover('{"DATA_AT with error"});
    env.sb.set_env_limits(256, 300, 16);
    foreach (env.mems[s]) env.mems[s].cfg.rd_latency = 0;
    early = 0;

    // Measure AT_GO to DATA_AT with the operand held long
    one_case(0, 150, lag);
    note($sformatf("DATA_AT with the error flag %0d cycles after AT_GO", lag));

    // Hold AT_DATA from a few cycles before DATA_AT to 64 after it
    foreach (offsets[i]) holds.push_back((lag + offsets[i] > 0) ? lag + offsets[i] : 1);
    holds.push_back(lag + $urandom_range(1, 64));
    foreach (holds[i]) one_case(i + 1, holds[i], measured);

    // Let the last EVICT reach its tracker before the check
    env.drain();
    wait_trackers_idle();
    if (env.active_trackers() != 0) fail($sformatf("%0d trackers busy at the end", env.active_trackers()));
    note($sformatf("%0d of %0d cases had DATA_AT ahead of AT_DATA", early, holds.size() + 1));
    if (early < offsets.size() - 4)
      fail($sformatf("only %0d cases answered DATA_AT before their AT_DATA left", early));
  endtask

  task one_case(int index, int hold, output int lag);
    longint line;
    longint go_cyc;
    longint sent;
    longint answer_cyc;
    longint data_cyc;
    bit [63:0] old_value;
    bit err;
    line = env.amap.make_line(0, 12 + index, 'hA00 + index);
    env.mems[0].cfg.rd_err_line[line] = AXI_SLVERR;
    env.cores[0].cfg.at_hold_line[line] = hold;
    note($sformatf("core 0: atomic on line %h, fill refused, AT_DATA held %0d cycles, then a second atomic",
                   line, hold));
    sent = env.cores[0].at_data_sent;
    env.cores[0].issue_atomic(line, AT_ADD, 3, 0, 1);
    env.cores[0].issue_atomic(line, AT_SWAP, 3, 8, 64'h5A5A_0000 + index);

    // Time the first DATA_AT and the first AT_DATA
    go_cyc = -1;
    answer_cyc = -1;
    data_cyc = -1;
    while ((answer_cyc < 0 || data_cyc < 0) && !env.hung) begin
      if (go_cyc < 0 && env.cores[0].at_go_slice.exists(line)) go_cyc = env.cyc;
      if (answer_cyc < 0 && env.cores[0].last_atomic(line, old_value, err)) begin
        answer_cyc = env.cyc;
        if (!err) fail($sformatf("line %h: DATA_AT after a refused fill had no error flag", line));
        env.mems[0].cfg.rd_err_line.delete(line);
      end
      if (data_cyc < 0 && env.cores[0].at_data_sent != sent) data_cyc = env.cyc;
      env.wait_cycles(1);
    end
    if (answer_cyc < data_cyc) early++;
    lag = answer_cyc - go_cyc;

    // The second atomic fills the line from memory
    wait_core_idle(0, 2000);
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail($sformatf("line %h: the second atomic did not complete without error", line));
    else if (old_value != bytes_at(kl_mem_init(line), 3, 8))
      fail($sformatf("line %h: the second atomic returned %h, expected %h", line, old_value,
                     bytes_at(kl_mem_init(line), 3, 8)));
    if (env.cores[0].at_data_sent - sent != 2)
      fail($sformatf("line %h: %0d AT_DATA sent, expected 2", line, env.cores[0].at_data_sent - sent));
    wait_trackers_idle();
    request(1, REQ_RD_SHARED, line);
    if (env.cores[1].get_data(line)[8*8+:64] != 64'h5A5A_0000 + index)
      fail($sformatf("line %h holds %h, not the second atomic's operand", line,
                     env.cores[1].get_data(line)[8*8+:64]));
    request(1, REQ_EVICT, line);
  endtask
endclass

// A second AT_DATA from the core an AT_GO asked, once its first has left
class kl_test_at_data_twice extends kl_test_at_base;
  virtual task run(kl_env env);
    longint line;
    bit [63:0] old_value;
    bit err;
    kl_at_op_t op;
    int slice;
    int trk;
    int count;
    super.run(env);
    line = env.amap.make_line(0, 26, 'hE40);
    env.cores[0].cfg.at_hold_line[line] = 40;
    clear_error_log(0);

    note($sformatf("core 0: SWAP on line %h, then a second AT_DATA to the same tracker", line));
    env.cores[0].issue_atomic(line, AT_SWAP, 3, 24, 64'h0123_4567_89AB_CDEF);
    while (!env.cores[0].at_go_slice.exists(line) && !env.hung) env.wait_cycles(1);
    slice = env.cores[0].at_go_slice[line];
    trk = env.cores[0].at_go_trk[line];
    op.func = AT_SWAP;
    op.size = 3;
    op.offset = 24;
    op.operand = 64'hBAD0_BAD0_BAD0_BAD0;
    op.compare = 0;
    while (env.cores[0].at_data_sent == 0 && !env.hung) env.wait_cycles(1);
    env.cores[0].inject_at_data(slice, trk, op);
    wait_core_idle(0, 2000);
    wait_trackers_idle();

    // Check the answer, the log and the line
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail("the atomic did not complete without error");
    read_error_count(ERR_PROTOCOL, count);
    if (count != 1) fail($sformatf("%0d protocol errors counted, expected 1", count));
    expect_protocol_log(PERR_DAT_UP, -1, "second AT_DATA");
    request(3, REQ_RD_SHARED, line);
    if (env.cores[3].get_data(line)[24*8+:64] != 64'h0123_4567_89AB_CDEF)
      fail($sformatf("line holds %h, not the first AT_DATA's operand",
                     env.cores[3].get_data(line)[24*8+:64]));
    request(3, REQ_EVICT, line);
  endtask
endclass

// An AT_DATA with beat 1 to the tracker that waits for it
class kl_test_at_data_beat1 extends kl_test_at_base;
  virtual task run(kl_env env);
    longint line;
    bit [63:0] old_value;
    bit err;
    kl_at_op_t op;
    int slice;
    int trk;
    int count;
    super.run(env);
    env.sb.set_env_limits(256, 144, 16);
    line = env.amap.make_line(0, 27, 'hE50);
    env.cores[0].cfg.at_hold_line[line] = 80;
    clear_error_log(0);

    note($sformatf("core 0: ADD on line %h, with a beat 1 AT_DATA ahead of its own", line));
    env.cores[0].issue_atomic(line, AT_ADD, 2, 4, 64'h10);
    while (!env.cores[0].at_go_slice.exists(line) && !env.hung) env.wait_cycles(1);
    slice = env.cores[0].at_go_slice[line];
    trk = env.cores[0].at_go_trk[line];
    op.func = AT_SWAP;
    op.size = 2;
    op.offset = 4;
    op.operand = 64'hFFFF_FFFF;
    op.compare = 0;
    env.cores[0].inject_at_data(slice, trk, op, 1);
    if (env.cores[0].at_data_sent != 0) fail("core 0's own AT_DATA left before the beat 1");
    wait_core_idle(0, 2000);
    wait_trackers_idle();

    // The tracker took the beat 0 that followed
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail("the atomic did not complete without error");
    else if (old_value != bytes_at(kl_mem_init(line), 2, 4))
      fail($sformatf("the atomic returned %h, expected %h", old_value, bytes_at(kl_mem_init(line), 2, 4)));
    read_error_count(ERR_PROTOCOL, count);
    if (count != 1) fail($sformatf("%0d protocol errors counted, expected 1", count));
    expect_protocol_log(PERR_DAT_UP, -1, "AT_DATA with beat 1");
    request(3, REQ_RD_SHARED, line);
    if (env.cores[3].get_data(line)[4*8+:32] != bytes_at(kl_mem_init(line), 2, 4) + 32'h10)
      fail($sformatf("line holds %h at offset 4, expected the sum", env.cores[3].get_data(line)[4*8+:32]));
    request(3, REQ_EVICT, line);
  endtask
endclass

// Per-slice counters of atomics performed and refused
class kl_test_at_counters extends kl_test_at_base;
  int performed[int];
  int refused[int];

  virtual task run(kl_env env);
    bit [31:0] start_done[int];
    bit [31:0] start_failed[int];
    bit [31:0] value;
    bit [31:0] failed;
    longint performed_total;
    longint refused_total;
    longint model_performed;
    longint model_refused;
    super.run(env);
    must_cover('{"DATA_AT with error"});
    prompt_cores();
    wait_trackers_idle();
    for (int s = 0; s < env.num_slices; s++) begin
      read_slice_reg(s, SREG_ATOMICS, start_done[s]);
      read_slice_reg(s, SREG_ATOMIC_ERRORS, start_failed[s]);
      performed[s] = 0;
      refused[s] = 0;
    end
    model_performed = env.sb.atomics_performed;
    model_refused = env.sb.atomic_errors;

    // Run a mix on every slice
    for (int s = 0; s < env.num_slices; s++) slice_mix(s);
    wait_trackers_idle();

    // Compare each slice, then the sums with the model
    performed_total = 0;
    refused_total = 0;
    for (int s = 0; s < env.num_slices; s++) begin
      read_slice_reg(s, SREG_ATOMICS, value);
      read_slice_reg(s, SREG_ATOMIC_ERRORS, failed);
      note($sformatf("slice %0d counts %0d atomics performed and %0d with an error", s,
                     value - start_done[s], failed - start_failed[s]));
      if (value - start_done[s] != performed[s])
        fail($sformatf("slice %0d counts %0d atomics performed, expected %0d", s,
                       value - start_done[s], performed[s]));
      if (failed - start_failed[s] != refused[s])
        fail($sformatf("slice %0d counts %0d atomics with an error, expected %0d", s,
                       failed - start_failed[s], refused[s]));
      performed_total += performed[s];
      refused_total += refused[s];
    end
    if (env.sb.atomics_performed - model_performed != performed_total)
      fail($sformatf("the model performed %0d atomics, the slices count %0d",
                     env.sb.atomics_performed - model_performed, performed_total));
    if (env.sb.atomic_errors - model_refused != refused_total)
      fail($sformatf("the model refused %0d atomics, the slices count %0d",
                     env.sb.atomic_errors - model_refused, refused_total));
  endtask

  task slice_mix(int slice);
    longint line;
    longint bad;
    bit [63:0] old_value;
    bit [63:0] current;
    bit err;
    line = env.amap.make_line(slice, 28, 'hE60 + slice);
    bad = env.amap.make_line(slice, 29, 'hE70 + slice);
    note($sformatf("slice %0d: atomics on line %h, a refused fill on line %h", slice, line, bad));

    // Performed: a miss, hits, a CAS that matches and one that does not
    one(slice, 0, line, AT_SWAP, 3, 0, 64'h77, 0, 0, current);
    one(slice, 1, line, AT_ADD, 3, 0, 64'h1, 0, 0, old_value);
    one(slice, 2, line, AT_CAS, 3, 0, 64'h99, 64'h78, 0, old_value);
    one(slice, 3, line, AT_CAS, 3, 0, 64'h11, 64'h78, 0, old_value);
    one(slice, 0, line, AT_SMAX, 1, 62, 64'h7FFF, 0, 0, old_value);

    // Refused: undefined func, misaligned offset, refused fill
    one(slice, 1, line, 13, 3, 0, 64'h1, 0, 1, old_value);
    one(slice, 2, line, AT_ADD, 2, 2, 64'h1, 0, 1, old_value);
    env.mems[slice].cfg.rd_err_line[bad] = AXI_SLVERR;
    one(slice, 3, bad, AT_ADD, 3, 0, 64'h1, 0, 1, old_value);
    env.mems[slice].cfg.rd_err_line.delete(bad);
  endtask

  task one(int slice, int core, longint line, int func, int size, int offset, bit [63:0] operand,
           bit [63:0] compare, bit refuse, output bit [63:0] old_value);
    bit err;
    atomic(core, line, func, size, offset, operand, compare, old_value, err);
    if (err != refuse)
      fail($sformatf("line %h func %0d: error flag %0d, expected %0d", line, func, err, refuse));
    if (refuse) refused[slice]++;
    else performed[slice]++;
  endtask
endclass

function automatic kl_test_base kl_make_at_gap_test(string name);
  case (name)
    "at_error_before_operand": begin
      kl_test_at_error_before_operand t = new();
      return t;
    end
    "at_data_twice": begin
      kl_test_at_data_twice t = new();
      return t;
    end
    "at_data_beat1": begin
      kl_test_at_data_beat1 t = new();
      return t;
    end
    "at_counters": begin
      kl_test_at_counters t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

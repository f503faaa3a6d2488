// Far atomic tests

// Steps shared by the atomic tests
class kl_test_at_base extends kl_test_mnt_base;
  // Protocol error kind of an atomic with an undefined func or a bad offset
  localparam int PERR_KIND_ATOMIC = 6;

  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"AT_GO"});
    // Tests whose every atomic ends with the error flag
    if (name == "at_proto_error" || name == "at_ded_target" || name == "at_ded_stuck")
      must_cover('{"DATA_AT with error"});
    else must_cover('{"DATA_AT"});
  endtask

  // Clean every line and compare the whole memory image with the model
  virtual task wind_up();
    if (env.hung) return;
    env.drain();
    if (env.hung) return;
    note("cleaning every line to compare the memory image");

    // Enable the done interrupt again, which a reset in the test clears
    seq.setup();
    seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_ALL);
    wait_trackers_idle();
    void'(compare_memory_image());
  endtask

  // Answer every AT_GO in the next cycle
  function void prompt_cores();
    foreach (env.cores[c]) begin
      env.cores[c].cfg.at_delay_pct = 0;
      env.cores[c].cfg.at_hold = 0;
    end
  endfunction

  // One atomic from a core, waited for; returns its DATA_AT
  task atomic(int core, longint line, int func, int size, int offset, bit [63:0] operand,
              bit [63:0] compare, output bit [63:0] old_value, output bit err, input int cls = -1);
    env.cores[core].issue_atomic(line, func, size, offset, operand, compare, cls);
    env.wait_cycles(1);
    wait_core_idle(core);
    if (!env.cores[core].last_atomic(line, old_value, err))
      fail($sformatf("core %0d got no DATA_AT for line %h", core, line));
  endtask

  // Place a value at an offset with SWAP
  task place(int core, longint line, int size, int offset, bit [63:0] value);
    bit [63:0] old_value;
    bit err;
    atomic(core, line, AT_SWAP, size, offset, value, 0, old_value, err);
    if (err) fail($sformatf("SWAP of line %h offset %0d answered with the error flag", line, offset));
  endtask

  function bit [63:0] width_mask(int size);
    return (size == 3) ? '1 : ((64'd1 << (8 << size)) - 1);
  endfunction

  function bit [63:0] bytes_at(bit [LINE_BITS-1:0] value, int size, int offset);
    bit [63:0] result;
    result = '0;
    for (int b = 0; b < (1 << size); b++) result[b*8+:8] = value[(offset+b)*8+:8];
    return result;
  endfunction

  // Clean every line to memory and compare memory with the model
  task flush_and_compare(longint lines[$]);
    note("cleaning every line to memory");
    seq.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_ALL);
    wait_trackers_idle();
    foreach (lines[i]) begin
      if (env.sb.unknown.exists(lines[i])) continue;
      expect_memory(lines[i], env.sb.value_of(lines[i]), "memory after the clean");
    end
  endtask

  task expect_error_count(int slice, int err_type, int count, string what);
    bit [31:0] value;
    read_slice_reg(slice, SREG_ERR_CNT_BASE + err_type - 1, value);
    if (value != count)
      fail($sformatf("%s: error counter of type %0d reads %0d, expected %0d", what, err_type, value,
                     count));
  endtask

  // Type and protocol kind of the first error logged by slice 0
  task expect_protocol_log(int kind, longint line, string what);
    bit [31:0] info;
    bit [31:0] line_lo;
    read_slice_reg(0, SREG_ERR_INFO, info);
    read_slice_reg(0, SREG_ERR_LINE_LO, line_lo);
    note($sformatf("%s: log type %0d kind %0d line %h", what, info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W],
                   info[SREG_ERR_SYN_LSB+PERR_KIND_LSB+:4], line_lo));
    if (info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W] != ERR_PROTOCOL)
      fail($sformatf("%s: logged type %0d, expected a protocol error", what,
                     info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W]));
    else if (info[SREG_ERR_SYN_LSB+PERR_KIND_LSB+:4] != kind)
      fail($sformatf("%s: logged protocol kind %0d, expected %0d", what,
                     info[SREG_ERR_SYN_LSB+PERR_KIND_LSB+:4], kind));
    else if (line >= 0 && line_lo != line[31:0])
      fail($sformatf("%s: logged line %h, expected %h", what, line_lo, line[31:0]));
  endtask

  task clear_error_log(int slice);
    env.apb.write_ok(slice_reg(slice, SREG_ERR_CLEAR), 1);
    env.apb.write_ok(REG_IRQ_STATUS, 1 << IRQ_ERR_BIT);
  endtask
endclass

// Every operation at every size and at the edges of a word and a line
class kl_test_at_ops extends kl_test_at_base;
  int checked;
  int workers;

  virtual task run(kl_env env);
    super.run(env);
    prompt_cores();
    checked = 0;
    examples();

    // Split the operations over the cores, each on lines of its own
    note("every operation, size, edge offset and boundary value");
    workers = env.num_cores;
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int core = c;
      fork
        begin
          sweep(core);
          workers--;
        end
      join_none
    end
    wait (workers == 0);
    note($sformatf("%0d operations checked against the test's own values", checked));
  endtask

  // Old values and operands at the sign and carry boundaries
  function void boundary_pairs(int size, ref bit [63:0] olds[$], ref bit [63:0] operands[$]);
    bit [63:0] mask;
    bit [63:0] sign;
    mask = width_mask(size);
    sign = 64'd1 << ((8 << size) - 1);
    olds = '{mask, sign - 1, sign, 64'd0, sign - 1};
    operands = '{64'd1, 64'd1, sign - 1, mask, sign};
  endfunction

  task sweep(int core);
    longint line;
    bit [63:0] olds[$];
    bit [63:0] operands[$];
    int offsets[4];
    for (int func = core; func <= AT_FUNC_LAST; func += env.num_cores) begin
      line = env.amap.make_line(func % env.num_slices, 8 + func, 'h300 + func);
      for (int size = 0; size < 4; size++) begin
        offsets = '{0, 8 - (1 << size), 8, 64 - (1 << size)};
        boundary_pairs(size, olds, operands);
        foreach (offsets[o]) begin
          foreach (olds[p]) begin
            one_case(core, line, func, size, offsets[o], olds[p], operands[p], 0);
            if (func == AT_CAS) one_case(core, line, func, size, offsets[o], olds[p], operands[p], 1);
          end
        end
      end
    end
  endtask

  // SWAP a known value in, apply the operation, read the result back with
  // a SWAP of zero. High operand bits beyond the width are set to show
  // they are ignored.
  task one_case(int core, longint line, int func, int size, int offset, bit [63:0] old_value,
                bit [63:0] operand, bit cas_miss);
    bit [63:0] got;
    bit [63:0] after;
    bit [63:0] compare;
    bit [63:0] want;
    bit [63:0] mask;
    bit err;
    mask = width_mask(size);
    compare = cas_miss ? (old_value ^ 1) : old_value;
    place(core, line, size, offset, old_value);
    atomic(core, line, func, size, offset, operand | ~mask, compare | ~mask, got, err);
    if (err) fail($sformatf("%s size %0d offset %0d answered with the error flag",
                            kl_at_name(func), size, offset));
    if (got != old_value)
      fail($sformatf("%s size %0d offset %0d returned %h, placed %h", kl_at_name(func), size,
                     offset, got, old_value));
    atomic(core, line, AT_SWAP, size, offset, 0, 0, after, err);
    want = expected(func, size, old_value & mask, operand & mask, compare & mask);
    if (after != want)
      fail($sformatf("%s size %0d offset %0d of %h with %h left %h, expected %h", kl_at_name(func),
                     size, offset, old_value, operand, after, want));
    checked++;
  endtask

  // The test's own reading of the operation table, separate from the model
  function bit [63:0] expected(int func, int size, bit [63:0] old_value, bit [63:0] a,
                               bit [63:0] c);
    int w;
    bit [63:0] mask;
    bit old_neg;
    bit a_neg;
    bit a_greater;
    w = 8 << size;
    mask = width_mask(size);
    old_neg = old_value[w-1];
    a_neg = a[w-1];
    a_greater = (old_neg != a_neg) ? old_neg : (a > old_value);
    case (func)
      AT_ADD: return (old_value + a) & mask;
      AT_CLR: return old_value & ~a;
      AT_SET: return old_value | a;
      AT_EOR: return old_value ^ a;
      AT_SMAX: return a_greater ? a : old_value;
      AT_SMIN: return (!a_greater && a != old_value) ? a : old_value;
      AT_UMAX: return (a > old_value) ? a : old_value;
      AT_UMIN: return (a < old_value) ? a : old_value;
      AT_SWAP: return a;
      default: return (old_value == c) ? a : old_value;
    endcase
  endfunction

  // The worked examples of the operation table, checked byte for byte
  task examples();
    longint line;
    bit [63:0] got;
    bit err;
    bit [LINE_BITS-1:0] old_line;
    bit [LINE_BITS-1:0] new_line;
    line = env.amap.make_line(0, 4, 'h2F0);
    note($sformatf("worked examples on line %h", line));

    place(0, line, 0, 5, 64'h80);
    atomic(0, line, AT_SMAX, 0, 5, 64'h17F, 0, got, err);
    example_result("SMAX", got, 64'h80, err);
    read_word(line, 0, 5, 64'h7F, "SMAX");

    place(0, line, 0, 5, 64'h80);
    atomic(0, line, AT_UMAX, 0, 5, 64'h7F, 0, got, err);
    example_result("UMAX", got, 64'h80, err);
    read_word(line, 0, 5, 64'h80, "UMAX");

    place(0, line, 1, 6'h3A, 64'h0001);
    atomic(0, line, AT_SMIN, 1, 6'h3A, 64'hFFFF, 0, got, err);
    example_result("SMIN", got, 64'h0001, err);
    read_word(line, 1, 6'h3A, 64'hFFFF, "SMIN");

    place(0, line, 2, 6'h10, 64'hFFFF_FFFE);
    request(1, REQ_RD_SHARED, line);
    old_line = env.cores[1].get_data(line);
    request(1, REQ_EVICT, line);
    atomic(0, line, AT_ADD, 2, 6'h10, 64'h3, 0, got, err);
    example_result("ADD", got, 64'hFFFF_FFFE, err);
    request(1, REQ_RD_SHARED, line);
    new_line = env.cores[1].get_data(line);
    request(1, REQ_EVICT, line);
    if (bytes_at(new_line, 2, 6'h10) != 64'h1)
      fail($sformatf("ADD example left %h, expected 1", bytes_at(new_line, 2, 6'h10)));
    for (int b = 0; b < 64; b++)
      if ((b < 6'h10 || b > 6'h13) && new_line[b*8+:8] != old_line[b*8+:8])
        fail($sformatf("ADD example changed byte %h outside its operand", b));

    place(0, line, 3, 8, 64'd5);
    atomic(0, line, AT_CAS, 3, 8, 64'd9, 64'd5, got, err);
    example_result("CAS match", got, 64'd5, err);
    read_word(line, 3, 8, 64'd9, "CAS match");

    place(0, line, 3, 8, 64'd5);
    atomic(0, line, AT_CAS, 3, 8, 64'd9, 64'd4, got, err);
    example_result("CAS mismatch", got, 64'd5, err);
    read_word(line, 3, 8, 64'd5, "CAS mismatch");
  endtask

  function void example_result(string what, bit [63:0] got, bit [63:0] want, bit err);
    if (err) fail($sformatf("%s example answered with the error flag", what));
    else if (got != want) fail($sformatf("%s example returned %h, expected %h", what, got, want));
    else checked++;
  endfunction

  task read_word(longint line, int size, int offset, bit [63:0] want, string what);
    bit [63:0] got;
    request(1, REQ_RD_SHARED, line);
    got = bytes_at(env.cores[1].get_data(line), size, offset);
    request(1, REQ_EVICT, line);
    if (got != want) fail($sformatf("%s example left %h, expected %h", what, got, want));
  endtask
endclass

// Each lookup outcome of an atomic for every func and size, with the
// directory after it
class kl_test_at_lookup extends kl_test_at_base;
  int cls = 5;
  int set = 12;

  virtual task run(kl_env env);
    longint lines[$];
    super.run(env);
    must_cover('{"snoop meets own ATOMIC", "SNP_INV in M", "SNP_INV in S"});
    set_way_mask(cls, 'b1);
    for (int func = 0; func <= AT_FUNC_LAST && !env.hung; func++) begin
      for (int size = 0; size < 4 && !env.hung; size++) begin
        note($sformatf("lookup outcomes of %s size %0d", kl_at_name(func), 1 << size));
        one_func(func, size, 'h400 + 'h20 * func + 4 * size, lines);
      end
    end
    set_way_mask(cls, (1 << env.num_ways) - 1);
    wait_trackers_idle();
    flush_and_compare(lines);
  endtask

  // Aligned offset anywhere in the line
  function int any_offset(int size);
    return (1 << size) * $urandom_range((64 >> size) - 1);
  endfunction

  task one_func(int func, int size, longint tag, ref longint lines[$]);
    longint line;
    bit [LINE_BITS-1:0] value;

    // Hit, no holder
    line = env.amap.make_line(0, 3, tag);
    lines.push_back(line);
    request(1, REQ_RD_SHARED, line);
    request(1, REQ_EVICT, line);
    outcome(func, size, 0, line, "hit with no holder", 1);

    // Hit, two cores in S
    line = env.amap.make_line(0, 4, tag);
    lines.push_back(line);
    request(1, REQ_RD_SHARED, line);
    request(2, REQ_RD_SHARED, line);
    outcome(func, size, 0, line, "hit with S holders", 3);

    // Hit, another core in M
    line = env.amap.make_line(0, 5, tag);
    lines.push_back(line);
    make_modified(1, line, 0, value);
    outcome(func, size, 0, line, "hit held M by another core", 2);

    // The requester holds the line in S, E or M, by turns
    line = env.amap.make_line(0, 6, tag);
    lines.push_back(line);
    case (func % 3)
      0: begin
        request(0, REQ_RD_SHARED, line);
        request(1, REQ_RD_SHARED, line);
        expect_state(0, line, LINE_S);
      end
      1: begin
        request(0, REQ_RD_SHARED, line);
        expect_state(0, line, LINE_E);
      end
      default: make_modified(0, line, 0, value);
    endcase
    outcome(func, size, 0, line, "requester holds the line", 2);

    // Miss into an invalid way, in a set of its own because the class
    // has one way
    line = env.amap.make_line(0, 20 + 4 * func + size, tag);
    lines.push_back(line);
    miss(func, size, 0, line, "miss into an invalid way", 0);

    // Miss over a clean victim, then over a dirty victim held M, in a
    // class of one way so that the victim is known
    line = env.amap.make_line(0, set, tag);
    lines.push_back(line);
    request(1, REQ_RD_SHARED, line, cls);
    request(1, REQ_EVICT, line);
    env.drain();
    line = env.amap.make_line(0, set, tag + 1);
    lines.push_back(line);
    miss(func, size, 0, line, "miss over a clean victim", 0);
    line = env.amap.make_line(0, set, tag + 2);
    lines.push_back(line);
    make_modified(2, line, cls, value);
    env.drain();
    line = env.amap.make_line(0, set, tag + 3);
    lines.push_back(line);
    miss(func, size, 0, line, "miss over a dirty victim held M", 1);
    expect_state(2, env.amap.make_line(0, set, tag + 2), LINE_I);
    expect_memory(env.amap.make_line(0, set, tag + 2), value, "dirty victim");
  endtask

  // One atomic, then check that no core holds the line and that a read
  // from another core snoops nobody
  task outcome(int func, int size, int core, longint line, string what, int reader);
    bit [63:0] old_value;
    bit err;
    longint snoops[int];
    atomic(core, line, func, size, any_offset(size), {$urandom(), $urandom()},
           {$urandom(), $urandom()}, old_value, err);
    if (err) fail($sformatf("%s %s: DATA_AT with the error flag", kl_at_name(func), what));
    foreach (env.cores[c]) expect_state(c, line, LINE_I);
    foreach (env.cores[c]) snoops[c] = env.cores[c].snoops_seen;
    request(reader, REQ_RD_SHARED, line);
    expect_state(reader, line, LINE_E);
    foreach (env.cores[c])
      if (env.cores[c].snoops_seen != snoops[c])
        fail($sformatf("%s %s: a read after the atomic snooped core %0d", kl_at_name(func), what, c));
    request(reader, REQ_EVICT, line);
  endtask

  task miss(int func, int size, int core, longint line, string what, bit dirty_victim);
    bit [63:0] old_value;
    bit err;
    longint writes;
    int offset;
    bit [63:0] memory_value;
    writes = env.mems[0].writes;
    offset = any_offset(size);
    memory_value = bytes_at(kl_mem_init(line), size, offset);
    atomic(core, line, func, size, offset, 64'h1234_5678_9ABC_DEF0, memory_value, old_value, err,
           cls);
    env.drain();
    if (err) fail($sformatf("%s %s: DATA_AT with the error flag", kl_at_name(func), what));
    if (old_value != memory_value)
      fail($sformatf("%s size %0d %s: old value %h, memory holds %h", kl_at_name(func), 1 << size,
                     what, old_value, memory_value));
    if (env.probes[0].last_kind != KIND_MISS)
      fail($sformatf("%s %s: the atomic did not miss", kl_at_name(func), what));
    if (dirty_victim && env.mems[0].writes != writes + 1)
      fail($sformatf("%s %s: %0d memory writes, expected 1", kl_at_name(func), what,
                     env.mems[0].writes - writes));
    if (!dirty_victim && env.mems[0].writes != writes)
      fail($sformatf("%s %s: %0d memory writes, expected none", kl_at_name(func), what,
                     env.mems[0].writes - writes));
  endtask
endclass

// Unloaded latency of an atomic that hits a line no core holds
class kl_test_at_latency extends kl_test_at_base;
  int lines_per_slice = 4;
  int limit = 24;

  virtual task run(kl_env env);
    longint lines[$];
    bit [63:0] old_value;
    bit err;
    int worst;
    int samples;
    super.run(env);
    prompt_cores();
    for (int s = 0; s < env.num_slices; s++)
      for (int i = 0; i < lines_per_slice; i++) lines.push_back(env.amap.make_line(s, 5 + 3 * i, 'h50 + i));

    // Fill every line and leave it with no holder
    note($sformatf("filling %0d lines", lines.size()));
    foreach (lines[i]) begin
      request(0, REQ_RD_SHARED, lines[i]);
      request(0, REQ_EVICT, lines[i]);
    end
    wait_trackers_idle();

    // One atomic at a time, each a hit with nothing else running
    note("one atomic per line, one at a time");
    foreach (lines[i]) begin
      atomic(0, lines[i], AT_ADD, 3, 0, 1, 0, old_value, err);
      wait_trackers_idle();
    end

    samples = env.stats.at_latency.exists(0) ? env.stats.at_latency[0].size() : 0;
    worst = 0;
    if (samples != 0) begin
      int sorted[$];
      sorted = env.stats.at_latency[0];
      sorted.sort();
      worst = sorted[samples-1];
      $display("[TEST] unloaded atomic latency, acceptance to first DATA_AT beat: min %0d, max %0d cycles over %0d atomics (limit %0d)",
               sorted[0], worst, samples, limit);
    end
    if (samples != lines.size())
      fail($sformatf("%0d atomic hits measured, expected %0d", samples, lines.size()));

    // The slices counted every atomic as performed and none as failed
    begin
      bit [31:0] performed;
      bit [31:0] failed;
      longint total;
      total = 0;
      for (int s = 0; s < env.num_slices; s++) begin
        read_slice_reg(s, SREG_ATOMICS, performed);
        read_slice_reg(s, SREG_ATOMIC_ERRORS, failed);
        total += performed;
        if (failed != 0) fail($sformatf("slice %0d counts %0d atomics with an error", s, failed));
      end
      if (total != lines.size())
        fail($sformatf("the slices count %0d atomics performed, expected %0d", total, lines.size()));
    end
    if (worst > limit) fail($sformatf("atomic latency %0d cycles is above %0d", worst, limit));
  endtask
endclass

// Atomics, reads and write-backs from every core on a few lines, then the
// rate of atomics on one line from every core
class kl_test_at_hotline extends kl_test_at_base;
  int random_cycles = 6000;
  int window = 4000;
  int budget = 20;
  int read_every = 4;
  bit stop;
  int workers;
  longint ops_in_window;
  int hot_count[int];

  virtual task run(kl_env env);
    super.run(env);
    void'($value$plusargs("CYCLES=%d", random_cycles));
    void'($value$plusargs("HOT_READ_EVERY=%d", read_every));
    must_cover('{"snoop meets own ATOMIC", "WRITEBACK", "WB_GO"});
    random_phase();
    rate_phase();
  endtask

  task random_phase();
    note($sformatf("atomics, reads and write-backs on 4 shared and 1 own line from %0d cores for %0d cycles",
                   env.num_cores, random_cycles));
    foreach (env.cores[c]) begin
      kl_core_seq seq;
      seq = env.cores[c].seq;
      seq.shared_lines = 4;
      seq.shared_span = 1;
      seq.shared_set_base = 9;
      seq.shared_tag_base = 'h700;

      // Keep each core's own line alone in its set, so that no victim
      // choice snoops it and its write-backs can win
      seq.own_lines = 1;
      seq.own_span = 1;
      seq.own_set_base = 30 + c;
      seq.own_tag_base = 'h740 + c;
      seq.w_atomic = 6;
      seq.w_writeback = 3;
      seq.store_pct = 40;
      env.cores[c].set_class(c % 4);
      env.cores[c].cfg.random_on = 1;
    end
    for (int i = 0; i < random_cycles / 1000 && !env.hung; i++) begin
      env.wait_cycles(1000);
      note($sformatf("%0d atomics done, %0d trackers active", atomics_done(), env.active_trackers()));
    end
    env.drain();
  endtask

  function longint atomics_done();
    longint n;
    n = 0;
    foreach (env.cores[c]) n += env.cores[c].atomics_done;
    return n;
  endfunction

  // Every core keeps one ADD of 1 on the hot line outstanding and reads
  // one of four other lines of its set now and then, which stay resident
  task rate_phase();
    longint hot;
    longint start_ops;
    longint start_cyc;
    longint total;
    bit [63:0] first;
    bit [63:0] last;
    bit err;
    real rate;
    prompt_cores();
    hot = env.amap.make_line(0, 20, 'h800);
    atomic(0, hot, AT_SWAP, 3, 0, 0, 0, first, err);
    wait_trackers_idle();
    note($sformatf("%0d cores add 1 to line %h, with a read of its set every %0d rounds",
                   env.num_cores, hot, read_every));
    stop = 0;
    total = 0;
    workers = env.num_cores;
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int core = c;
      fork
        begin
          hot_loop(core, hot);
          workers--;
        end
      join_none
    end
    env.wait_cycles(500);
    start_ops = atomics_done();
    start_cyc = env.cyc;
    env.wait_cycles(window);
    ops_in_window = atomics_done() - start_ops;
    stop = 1;
    wait (workers == 0);
    wait_trackers_idle();
    rate = real'(ops_in_window) / real'(env.cyc - start_cyc);
    $display("[TEST] atomics on one line from %0d cores: %0d in %0d cycles, %.4f per cycle, one per %.1f cycles (budget one per %0d)",
             env.num_cores, ops_in_window, env.cyc - start_cyc, rate, 1.0 / rate, budget);
    if (rate * budget < 1.0)
      fail($sformatf("%.4f atomics per cycle on one line, below one per %0d cycles", rate, budget));

    // No update is lost
    foreach (env.cores[c]) total += hot_count[c];
    atomic(0, hot, AT_SWAP, 3, 0, 0, 0, last, err);
    note($sformatf("line %h holds %0d after %0d additions", hot, last, total));
    if (last != total) fail($sformatf("line %h holds %0d after %0d additions of 1", hot, last, total));
  endtask

  task hot_loop(int core, longint hot);
    longint other;
    bit [63:0] old_value;
    bit err;
    int round;
    other = env.amap.make_line(0, 20, 'h810 + core % 4);
    hot_count[core] = 0;
    round = 0;
    while (!stop && !env.hung) begin
      if (read_every > 0 && round % read_every == read_every - 1) begin
        env.cores[core].drop(other);
        env.cores[core].issue(REQ_RD_SHARED, other);
      end
      env.cores[core].issue_atomic(hot, AT_ADD, 3, 0, 1);
      env.wait_cycles(1);
      while (!env.cores[core].idle() && !env.hung) env.wait_cycles(1);
      if (env.cores[core].last_atomic(hot, old_value, err) && !err) hot_count[core]++;
      round++;
    end
  endtask
endclass

// Undefined operations and misaligned offsets
class kl_test_at_proto_error extends kl_test_at_base;
  virtual task run(kl_env env);
    longint line;
    int count;
    super.run(env);

    // An undefined func on a line another core holds: the holder is still
    // invalidated, nothing is written
    line = env.amap.make_line(0, 9, 'h500);
    request(1, REQ_RD_SHARED, line);
    bad_case(0, line, 12, 3, 0, "func 12");
    expect_state(1, line, LINE_I);
    read_back(2, line, "func 12");

    // Misaligned offsets, one of them on a miss that still fills the line
    line = env.amap.make_line(0, 10, 'h501);
    bad_case(0, line, AT_ADD, 2, 6, "4 bytes at offset 6");
    if (env.probes[0].last_kind != KIND_MISS) fail("the misaligned atomic did not miss");
    read_back(2, line, "4 bytes at offset 6");
    if (env.probes[0].last_kind != KIND_HIT) fail("the line was not filled by the misaligned atomic");
    bad_case(1, line, AT_CAS, 1, 63, "2 bytes at offset 63");
    bad_case(3, line, AT_SWAP, 3, 4, "8 bytes at offset 4");
    bad_case(3, line, 15, 0, 0, "func 15");
    read_back(2, line, "after three bad atomics");
    wait_trackers_idle();
    read_error_count(ERR_PROTOCOL, count);
    if (count != 1) fail($sformatf("%0d protocol errors counted since the last clear, expected 1", count));
    begin
      bit [31:0] failed;
      read_slice_reg(0, SREG_ATOMIC_ERRORS, failed);
      if (failed != 5) fail($sformatf("slice 0 counts %0d atomics with an error, expected 5", failed));
    end
    flush_and_compare('{line, env.amap.make_line(0, 9, 'h500)});
  endtask

  task bad_case(int core, longint line, int func, int size, int offset, string what);
    bit [63:0] old_value;
    bit err;
    clear_error_log(0);
    note($sformatf("core %0d: atomic %s on line %h", core, what, line));
    atomic(core, line, func, size, offset, 64'h55, 64'h0, old_value, err);
    wait_trackers_idle();
    if (!err) fail($sformatf("%s answered without the error flag", what));
    if (old_value != 0) fail($sformatf("%s returned %h with the error flag", what, old_value));
    expect_protocol_log(PERR_KIND_ATOMIC, line, what);
  endtask

  // The line reads back unchanged and no core was left recorded
  task read_back(int core, longint line, string what);
    request(core, REQ_RD_SHARED, line);
    expect_state(core, line, LINE_E);
    if (env.cores[core].get_data(line) != env.sb.value_of(line))
      fail($sformatf("%s: line %h changed", what, line));
    if (env.cores[core].get_data(line) != kl_mem_init(line))
      fail($sformatf("%s: line %h no longer holds its memory value", what, line));
    request(core, REQ_EVICT, line);
  endtask
endclass

// Uncorrectable words in a dirty line: in the target word, or beside it
class kl_test_at_ded_dirty extends kl_test_at_base;
  bit in_target;

  virtual task run(kl_env env);
    longint line;
    int set;
    int way;
    int word;
    int target_word;
    int bits[$];
    bit [LINE_BITS-1:0] stored;
    bit [LINE_BITS-1:0] expected;
    bit [63:0] old_value;
    bit err;
    int flagged;
    super.run(env);
    in_target = (name == "at_ded_target");
    set = 14;
    line = env.amap.make_line(0, set, 'hB00);

    // A dirty line whose write-back into the array gets two bits flipped
    request(0, REQ_RD_UNIQUE, line);
    way = fill_way(line);
    env.cores[0].store(line);
    stored = env.cores[0].get_data(line);
    wait_trackers_idle();
    pick_bits(2, word, bits);
    injector.arm(set, way, word, bits);
    request(0, REQ_WRITEBACK, line);
    wait_trackers_idle();
    if (!injector.fired) begin
      fail($sformatf("the write-back of line %h never reached the array", line));
      return;
    end
    expected = stored ^ injector.line_mask;
    env.sb.corrupt_array_word(line, expected, word);
    target_word = in_target ? word : (word + 1 + $urandom_range(6)) % 8;
    note($sformatf("word %0d of dirty line %h is uncorrectable, the atomic adds to word %0d", word,
                   line, target_word));

    // The atomic, which the model judges; the error flag is also checked here
    clear_error_log(0);
    atomic(1, line, AT_ADD, 3, 8 * target_word, 64'h1234, 0, old_value, err);
    wait_trackers_idle();
    if (err != in_target)
      fail($sformatf("DATA_AT error flag %0d, expected %0d", err, in_target));
    if (!in_target && old_value != stored[target_word*64+:64])
      fail($sformatf("old value %h, the core stored %h", old_value, stored[target_word*64+:64]));
    check_error_log("atomic", ERR_DATA_UE, set, way, line, 1, 0);

    // The bad word stays poisoned, so a read still has the error flag
    flagged = env.cores[2].data_errors;
    request(2, REQ_RD_SHARED, line);
    if (env.cores[2].data_errors != flagged + 1) fail("a read of the line had no error flag");
    expect_state(2, line, LINE_I);

    // Clean the line: memory gets it with the bad word's bits as they were
    flush_and_compare('{line});
    if (env.store.read(line)[word*64+:64] != expected[word*64+:64])
      fail($sformatf("memory word %0d is %h, expected the flipped value %h", word,
                     env.store.read(line)[word*64+:64], expected[word*64+:64]));
    if (!in_target && env.store.read(line)[target_word*64+:64] != stored[target_word*64+:64] + 64'h1234)
      fail($sformatf("memory word %0d is %h, expected %h", target_word,
                     env.store.read(line)[target_word*64+:64], stored[target_word*64+:64] + 64'h1234));
  endtask
endclass

// An uncorrectable word in a clean line held by another core: the atomic
// fetches the line again from memory and acts on memory's copy
class kl_test_at_ded_clean extends kl_test_at_base;
  virtual task run(kl_env env);
    super.run(env);
    one_case(15, 'hC00, 1);
    one_case(16, 'hC10, 0);
    if (env.sb.at_refetches != 2)
      fail($sformatf("%0d atomics fetched their line again, expected 2", env.sb.at_refetches));
  endtask

  task one_case(int set, longint tag, bit in_target);
    longint line;
    int way;
    int word;
    int target_word;
    int bits[$];
    bit [63:0] old_value;
    bit err;
    int flagged;
    int count;
    line = env.amap.make_line(0, set, tag);
    clear_error_log(0);

    // Core 1 reads the line, and the fill reaches the array with two bits
    // of one word flipped
    pick_bits(2, word, bits);
    injector.arm(set, -1, word, bits);
    request(1, REQ_RD_SHARED, line);
    way = fill_way(line);
    wait_trackers_idle();
    if (!injector.fired || injector.fired_way != way) begin
      fail($sformatf("the fill of line %h never reached the array in way %0d", line, way));
      return;
    end
    env.sb.poison_array_word(line, word);
    expect_state(1, line, LINE_E);
    target_word = in_target ? word : (word + 1 + $urandom_range(6)) % 8;
    note($sformatf("word %0d of clean line %h is uncorrectable, core 1 holds it, core 0 adds to word %0d",
                   word, line, target_word));

    atomic(0, line, AT_ADD, 3, 8 * target_word, 64'h77, 0, old_value, err);
    wait_trackers_idle();
    expect_state(1, line, LINE_I);
    if (err) fail("the atomic answered with the error flag");
    if (old_value != kl_mem_init(line)[target_word*64+:64])
      fail($sformatf("old value %h, memory holds %h", old_value, kl_mem_init(line)[target_word*64+:64]));
    read_error_count(ERR_DATA_UE, count);
    if (count != 1) fail($sformatf("%0d uncorrectable data errors counted, expected 1", count));

    // The line now reads without error, with the new value
    flagged = env.cores[2].data_errors;
    request(2, REQ_RD_SHARED, line);
    if (env.cores[2].data_errors != flagged) fail("a read after the atomic had the error flag");
    if (env.cores[2].get_data(line)[target_word*64+:64] != kl_mem_init(line)[target_word*64+:64] + 64'h77)
      fail("a read after the atomic does not show its new value");
    request(2, REQ_EVICT, line);

    // Evict it through a one-way class and read it back from memory
    set_way_mask(7, 1 << way);
    request(3, REQ_RD_SHARED, env.amap.make_line(0, set, tag + 1), 7);
    request(3, REQ_EVICT, env.amap.make_line(0, set, tag + 1));
    set_way_mask(7, (1 << env.num_ways) - 1);
    wait_trackers_idle();
    expect_memory(line, env.sb.value_of(line), "after the eviction");
    flagged = env.cores[2].data_errors;
    request(2, REQ_RD_SHARED, line);
    if (env.cores[2].data_errors != flagged) fail("the read from memory had the error flag");
    request(2, REQ_EVICT, line);
  endtask
endclass

// A fill that fails while the core holds its AT_DATA back: the tracker
// waits for the AT_DATA, and another core's atomic follows
class kl_test_at_fill_error_late extends kl_test_at_base;
  int hold = 600;

  virtual task run(kl_env env);
    longint line;
    longint other;
    bit [63:0] old_value;
    bit err;
    longint answered_cyc;
    int count;
    super.run(env);
    must_cover('{"DATA_AT with error"});
    env.sb.set_env_limits(256, hold + 64, 16);
    line = env.amap.make_line(0, 22, 'hD00);
    other = env.amap.make_line(0, 23, 'hD01);
    env.mems[0].cfg.rd_err_line[line] = AXI_SLVERR;
    env.cores[0].cfg.at_hold_line[line] = hold;
    note($sformatf("core 0: atomic on line %h, memory refuses the fill, AT_DATA held %0d cycles",
                   line, hold));
    env.cores[0].issue_atomic(line, AT_ADD, 3, 0, 1);
    while (!env.cores[0].last_atomic(line, old_value, err) && !env.hung) env.wait_cycles(1);
    answered_cyc = env.cyc;
    if (!err) fail("DATA_AT after a failed fill had no error flag");
    if (env.cores[0].at_data_sent != 0) fail("the AT_DATA left before the DATA_AT arrived");
    note($sformatf("DATA_AT with the error flag at cycle %0d, AT_DATA still held", answered_cyc));

    // Another core's atomic while the first tracker waits for its operand
    env.cores[1].cfg.at_delay_pct = 0;
    atomic(1, other, AT_SWAP, 3, 8, 64'hABCD, 0, old_value, err);
    if (err) fail("the second atomic answered with the error flag");
    if (env.active_trackers() == 0) fail("the failed atomic's tracker retired before its AT_DATA");
    wait_core_idle(0, hold + 200);
    wait_trackers_idle();
    note($sformatf("AT_DATA sent, trackers idle at cycle %0d", env.cyc));
    read_error_count(ERR_MEM_RD, count);
    if (count != 1) fail($sformatf("%0d memory read errors counted, expected 1", count));

    // The way returned to invalid: the next read misses and gets memory's copy
    env.mems[0].cfg.rd_err_line.delete(line);
    request(2, REQ_RD_SHARED, line);
    if (env.probes[0].last_kind != KIND_MISS) fail("a read after the failed atomic did not miss");
    if (env.cores[2].get_data(line) != kl_mem_init(line)) fail("the line changed after the failed atomic");
    request(2, REQ_EVICT, line);
  endtask
endclass

// AT_DATA from a core that no AT_GO asked
class kl_test_at_stray extends kl_test_at_base;
  virtual task run(kl_env env);
    longint line;
    bit [63:0] old_value;
    bit err;
    kl_at_op_t op;
    int slice;
    int trk;
    int count;
    super.run(env);
    env.sb.set_env_limits(256, 264, 16);
    line = env.amap.make_line(0, 25, 'hE00);
    env.cores[0].cfg.at_hold_line[line] = 200;
    clear_error_log(0);

    // Core 0's atomic waits for its own AT_DATA while core 1 sends one
    // with the same slice and tracker
    env.cores[0].issue_atomic(line, AT_SWAP, 3, 16, 64'h1111_2222_3333_4444);
    while (!env.cores[0].at_go_slice.exists(line) && !env.hung) env.wait_cycles(1);
    slice = env.cores[0].at_go_slice[line];
    trk = env.cores[0].at_go_trk[line];
    op.func = AT_SWAP;
    op.size = 3;
    op.offset = 16;
    op.operand = 64'hDEAD_BEEF_0BAD_F00D;
    op.compare = 0;
    note($sformatf("core 1 sends AT_DATA for slice %0d tracker %0d, which asked core 0", slice, trk));
    env.cores[1].inject_at_data(slice, trk, op);

    // And one for an idle tracker, and one with beat 1
    env.cores[2].inject_at_data(0, (trk + 7) % TRK_GEN_NUM, op);
    env.wait_cycles(3);
    env.cores[1].inject_at_data(slice, trk, op, 1);

    // A second AT_DATA from core 0 once its own has left
    while (env.cores[0].at_data_sent == 0 && !env.hung) env.wait_cycles(1);
    env.cores[0].inject_at_data(slice, trk, op);
    wait_core_idle(0, 2000);
    wait_trackers_idle();
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail("core 0's atomic did not complete without error");
    read_error_count(ERR_PROTOCOL, count);
    if (count != 4) fail($sformatf("%0d protocol errors counted, expected 4", count));
    expect_protocol_log(PERR_DAT_UP, -1, "stray AT_DATA");

    // The line holds core 0's operand
    request(3, REQ_RD_SHARED, line);
    if (env.cores[3].get_data(line)[16*8+:64] != 64'h1111_2222_3333_4444)
      fail($sformatf("line holds %h, not core 0's operand", env.cores[3].get_data(line)[16*8+:64]));
    request(3, REQ_EVICT, line);
  endtask
endclass

// Stash tests that end by cleaning every line and comparing the memory image
class kl_test_stash_image_base extends kl_test_stash_base;
  // Clean every line and compare the whole memory image with the model
  virtual task wind_up();
    kl_mnt_seq mnt;
    if (env.hung) return;
    env.drain();
    wait_device_idle();
    if (env.hung) return;
    note("cleaning every line to compare the memory image");
    mnt = new(env, name);
    fork
      mnt.monitor();
    join_none
    mnt.setup();
    mnt.run_op(kl_mnt_seq::OP_CLEAN, kl_mnt_seq::SCOPE_ALL);
    wait_trackers_idle();
    void'(compare_memory_image());
  endtask

  task wait_trackers_idle(int limit = 20000);
    longint start_cyc;
    start_cyc = env.cyc;
    while ((env.active_trackers() != 0 || !env.quiet()) && !env.hung) begin
      if (env.cyc - start_cyc > limit) begin
        fail("trackers or memory still busy");
        return;
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// A partial stash write that finds an uncorrectable word in a clean line
class kl_test_stash_ded_clean extends kl_test_stash_image_base;
  kl_ded_injector injector;

  virtual task run(kl_env env);
    super.run(env);
    injector = new(env);
    set_stash_class(2);
    one_case(30, 'hF00, 1);
    one_case(31, 'hF10, 0);
    stash_summary();
    if (env.sb.stash_refetches != 2)
      fail($sformatf("%0d stash writes fetched their line again, expected 2", env.sb.stash_refetches));
  endtask

  task one_case(int set, longint tag, bit cover_word);
    longint line;
    int word;
    int bits[$];
    bit [511:0] dev_data;
    bit [63:0] strb;
    bit [511:0] value;
    int resp[2];
    int flagged;
    line = env.amap.make_line(0, set, tag);

    // Fill the line clean with two bits of one word flipped in the array
    word = $urandom_range(7);
    bits = '{$urandom_range(31), 32 + $urandom_range(31)};
    injector.arm(set, -1, word, bits);
    request(0, REQ_RD_SHARED, line);
    env.wait_cycles(2);
    if (!injector.fired) fail($sformatf("no array write of line %h to corrupt", line));
    env.sb.poison_array_word(line, word);
    request(0, REQ_EVICT, line);

    // A partial write, covering the bad word or leaving one byte of it
    dev_data = random_line();
    strb = {$urandom(), $urandom()};
    strb[word*8+:8] = cover_word ? 8'hFF : 8'h7F;
    strb[0] = 1'b0;
    note($sformatf("line %h: word %0d uncorrectable in a clean line, device strobes %h", line, word,
                   strb));
    write_and_wait(4, line, dev_data, strb, 1);

    // Served from memory's copy: reads have no error and see the merge
    read_line(5, line, value, resp);
    if (resp[0] != AXI_OKAY || resp[1] != AXI_OKAY)
      fail($sformatf("device read of line %h answered %0d %0d", line, resp[0], resp[1]));
    if (value != merge(kl_mem_init(line), dev_data, strb))
      fail($sformatf("line %h is not the device's bytes over memory's copy", line));
    flagged = env.cores[1].data_errors;
    request(1, REQ_RD_SHARED, line);
    if (env.cores[1].data_errors != flagged) fail("a core read had the error flag");
    request(1, REQ_EVICT, line);
  endtask
endclass

// Atomics that meet a write-back, a back-invalidation of their line, range
// maintenance and patrol scrub, at every distance of a few cycles
class kl_test_at_race extends kl_test_at_base;
  int cls = 3;
  int set = 18;

  virtual task run(kl_env env);
    longint lines[$];
    super.run(env);
    must_cover('{"snoop meets write-back buffer", "result CHAIN", "WB_STALE", "WB_GO"});
    writeback_race(lines);
    backinv_race(lines);
    maintenance_race(lines);
    wait_trackers_idle();
    flush_and_compare(lines);
  endtask

  // Core 1 writes a dirty line back while core 0 sends an atomic for it
  task writeback_race(ref longint lines[$]);
    longint line;
    bit [LINE_BITS-1:0] value;
    for (int distance = -4; distance <= 4; distance++) begin
      int index;
      index = distance + 4;
      line = env.amap.make_line(0, 30 + index % 4, 'h600 + index);
      lines.push_back(line);
      make_modified(1, line, 0, value);
      wait_trackers_idle();
      note($sformatf("WRITEBACK and ATOMIC of line %h, atomic %0d cycles later", line, distance));
      if (distance < 0) begin
        env.cores[0].issue_atomic(line, AT_ADD, 3, 8 * index, 5);
        env.wait_cycles(-distance);
        env.cores[1].issue(REQ_WRITEBACK, line);
      end else begin
        env.cores[1].issue(REQ_WRITEBACK, line);
        env.wait_cycles(distance);
        env.cores[0].issue_atomic(line, AT_ADD, 3, 8 * (distance % 8), 5);
      end
      env.wait_cycles(1);
      wait_core_idle(0);
      wait_core_idle(1);
      wait_trackers_idle();
    end
  endtask

  // A miss of a one-way class evicts the line that an atomic targets
  task backinv_race(ref longint lines[$]);
    longint line;
    longint other;
    set_way_mask(cls, 'b10);
    for (int distance = -3; distance <= 3; distance++) begin
      int index;
      index = distance + 3;
      line = env.amap.make_line(0, set, 'h640 + 2 * index);
      other = env.amap.make_line(0, set, 'h641 + 2 * index);
      lines.push_back(line);
      lines.push_back(other);
      request(2, REQ_RD_SHARED, line, cls);
      note($sformatf("core 2 holds line %h, core 1 evicts it with a miss %0d cycles from core 0's atomic",
                     line, distance));
      if (distance < 0) begin
        env.cores[0].issue_atomic(line, AT_SET, 2, 4 * index, 32'h8000_0001, 0, cls);
        env.wait_cycles(-distance);
        env.cores[1].issue(REQ_RD_SHARED, other, cls);
      end else begin
        env.cores[1].issue(REQ_RD_SHARED, other, cls);
        env.wait_cycles(distance);
        env.cores[0].issue_atomic(line, AT_SET, 2, 4 * index, 32'h8000_0001, 0, cls);
      end
      env.wait_cycles(1);
      wait_core_idle(0);
      wait_core_idle(1);
      request(1, REQ_EVICT, other);
      env.cores[2].drop(line);
      wait_trackers_idle();
    end
    set_way_mask(cls, (1 << env.num_ways) - 1);
  endtask

  // Range operations and scrub while every core sends atomics and reads
  task maintenance_race(ref longint lines[$]);
    longint first;
    longint last;
    int ops[3];
    ops = '{kl_mnt_seq::OP_CLEAN, kl_mnt_seq::OP_CLEAN_INV, kl_mnt_seq::OP_INV};
    foreach (env.cores[c]) begin
      kl_core_seq core_seq;
      core_seq = env.cores[c].seq;
      core_seq.shared_lines = 16;
      core_seq.shared_span = 2;
      core_seq.shared_set_base = 40;
      core_seq.shared_tag_base = 'h680;
      core_seq.own_lines = 0;
      core_seq.w_atomic = 6;
      core_seq.store_pct = 30;
    end
    for (int i = 0; i < 16; i++) lines.push_back(env.amap.make_line(0, 40 + i % 2, 'h680 + i / 2));
    first = lines[lines.size()-16];
    last = first;
    foreach (lines[i]) begin
      if (i < lines.size() - 16) continue;
      if (lines[i] < first) first = lines[i];
      if (lines[i] > last) last = lines[i];
    end
    foreach (ops[o]) begin
      note($sformatf("range operation %0d over lines %h to %h under atomics", ops[o], first, last));
      env.random_traffic(1);
      env.wait_cycles(200);
      seq.run_op(ops[o], kl_mnt_seq::SCOPE_RANGE, 0, 0, 0, first, last);
      env.wait_cycles(200);
      env.drain();
    end
    note("patrol scrub at interval 0 under atomics");
    seq.scrub(1, 0);
    env.random_traffic(1);
    env.wait_cycles(3000);
    env.drain();
    seq.scrub(0);
  endtask
endclass

// Atomics meeting stash writes and device reads of the same lines
class kl_test_at_stash extends kl_test_stash_image_base;
  virtual task run(kl_env env);
    longint lines[$];
    super.run(env);
    set_stash_class(1);
    must_cover('{"AT_GO", "DATA_AT"});
    for (int i = 0; i < 4; i++) lines.push_back(env.amap.make_line(0, 50, 'h6C0 + i));
    foreach (env.cores[c]) begin
      env.cores[c].cfg.at_delay_max = 16;
      for (int i = 0; i < 4; i++) env.cores[c].cfg.at_hold_line[lines[i]] = 4 * i;
    end
    for (int round = 0; round < 40 && !env.hung; round++) begin
      int pick;
      bit [63:0] strb;
      kl_dev_burst b;
      pick = $urandom_range(3);
      foreach (env.cores[c])
        env.cores[c].issue_atomic(lines[(pick + c) % 4], $urandom_range(AT_FUNC_LAST), 3, 8 * $urandom_range(7),
                                  {$urandom(), $urandom()}, 0);
      env.wait_cycles($urandom_range(6));
      strb = (round % 2) ? '1 : {$urandom(), $urandom()};
      if (round % 4 == 3) b = line_read(round % 4, lines[pick]);
      else b = line_write(round % 4, lines[pick], random_line(), strb, round % 3 != 0);
      env.dev.send(b);
      wait_burst(b);
      foreach (env.cores[c]) wait_core_idle(c);
    end
    env.drain();
    stash_summary();
  endtask
endclass

// The class quota reached and the way mask shrunk with atomics pending
class kl_test_at_quota extends kl_test_at_base;
  int cls = 2;

  virtual task run(kl_env env);
    longint lines[$];
    longint both[$];
    int held;
    super.run(env);
    env.sb.set_env_limits(256, 128, 16);
    set_quota(cls, 2);
    for (int i = 0; i < 12; i++) lines.push_back(env.amap.make_line(0, 6 + i % 3, 'h900 + i));
    foreach (env.cores[c]) begin
      env.cores[c].cfg.at_hold = 60;
      env.cores[c].set_class(cls);
    end

    // Every core sends three atomics; only two trackers of the class exist
    note("12 atomics of one class against a quota of 2");
    foreach (lines[i]) env.cores[i % env.num_cores].issue_atomic(lines[i], AT_ADD, 2, 4 * (i % 16), i);
    env.wait_cycles(40);
    held = env.active_trackers();
    if (held > 2) fail($sformatf("%0d trackers active against a quota of 2", held));

    // Shrink the mask while those atomics wait, raising the quota again
    note("way mask of the class shrinks to two ways with atomics pending");
    set_way_mask(cls, 'b0011);
    set_quota(cls, QUOTA_RESET);
    foreach (lines[i]) env.cores[i % env.num_cores].issue_atomic(lines[i] + 'h10000, AT_EOR, 3, 0, i);
    foreach (env.cores[c]) wait_core_idle(c, 20000);
    wait_trackers_idle();
    foreach (lines[i]) begin
      longint line;
      line = lines[i] + 'h10000;
      if (env.sb.slices[0].where.exists(line) && !(env.sb.slices[0].where[line] % env.num_ways < 2))
        fail($sformatf("line %h filled outside the shrunk mask", line));
    end
    foreach (env.cores[c]) env.cores[c].cfg.at_hold = 0;
    set_way_mask(cls, (1 << env.num_ways) - 1);

    // Collect both rounds apart, because Verilator's foreach over a queue
    // reads its size again after every push
    foreach (lines[i]) both.push_back(lines[i]);
    foreach (lines[i]) both.push_back(lines[i] + 'h10000);
    flush_and_compare(both);
  endtask
endclass

// Reset with atomics in flight, then an atomic in the first cycle it can go
class kl_test_at_reset extends kl_test_at_base;
  virtual task run(kl_env env);
    longint line;
    bit [63:0] old_value;
    bit err;
    super.run(env);
    foreach (env.cores[c]) env.cores[c].cfg.at_delay_max = 30;
    for (int i = 0; i < 16; i++)
      env.cores[i % env.num_cores].issue_atomic(env.amap.make_line(0, i, 'hA00 + i), AT_ADD, 3, 0, 1);
    env.wait_cycles(150 + $urandom_range(20));
    note($sformatf("reset with %0d trackers active", env.active_trackers()));
    if (env.active_trackers() == 0) fail("no atomic in flight at the reset");
    env.reset();

    // The first request after the reset is an atomic
    line = env.amap.make_line(0, 3, 'hA00 + 3);
    env.cores[0].cfg.at_delay_pct = 0;
    env.cores[0].issue_atomic(line, AT_SWAP, 3, 0, 64'h77);
    env.wait_ready();
    wait_core_idle(0);
    note($sformatf("first credit at cycle %0d, first request at cycle %0d",
                   env.cores[0].first_req_credit_cyc, env.cores[0].first_req_cyc));
    if (env.cores[0].first_req_cyc != env.cores[0].first_req_credit_cyc + 1)
      fail("the atomic did not go in the cycle after the first credit");
    if (!env.cores[0].last_atomic(line, old_value, err) || err)
      fail("the atomic after the reset did not complete without error");
    else if (old_value != kl_mem_init(line)[63:0])
      fail($sformatf("the atomic after the reset returned %h, memory holds %h", old_value,
                     kl_mem_init(line)[63:0]));
    atomic(1, line, AT_SWAP, 3, 0, 0, 0, old_value, err);
    if (old_value != 64'h77) fail($sformatf("line holds %h after the reset's atomic", old_value));
  endtask
endclass

// Test selection for the atomic tests
function automatic kl_test_base kl_make_at_test(string name);
  case (name)
    "at_ops": begin
      kl_test_at_ops t = new();
      return t;
    end
    "at_lookup": begin
      kl_test_at_lookup t = new();
      return t;
    end
    "at_latency": begin
      kl_test_at_latency t = new();
      return t;
    end
    "at_hotline": begin
      kl_test_at_hotline t = new();
      return t;
    end
    "at_proto_error": begin
      kl_test_at_proto_error t = new();
      return t;
    end
    "at_ded_target", "at_ded_other": begin
      kl_test_at_ded_dirty t = new();
      return t;
    end
    "at_ded_clean": begin
      kl_test_at_ded_clean t = new();
      return t;
    end
    "at_fill_error_late": begin
      kl_test_at_fill_error_late t = new();
      return t;
    end
    "at_stray": begin
      kl_test_at_stray t = new();
      return t;
    end
    "at_race": begin
      kl_test_at_race t = new();
      return t;
    end
    "at_stash": begin
      kl_test_at_stash t = new();
      return t;
    end
    "at_quota": begin
      kl_test_at_quota t = new();
      return t;
    end
    "at_reset": begin
      kl_test_at_reset t = new();
      return t;
    end
    "stash_ded_clean": begin
      kl_test_stash_ded_clean t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

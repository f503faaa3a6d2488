// Far atomic tests

// Steps shared by the atomic tests
class kl_test_at_base extends kl_test_mnt_base;
  // Protocol error kind of an atomic with an undefined func or a bad offset
  localparam int PERR_KIND_ATOMIC = 6;

  virtual task run(kl_env env);
    super.run(env);
    must_cover('{"AT_GO", "DATA_AT"});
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

  virtual task run(kl_env env);
    super.run(env);
    prompt_cores();
    checked = 0;
    examples();

    // Split the operations over the cores, each on lines of its own
    note("every operation, size, edge offset and boundary value");
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int core = c;
      fork
        sweep(core);
      join_none
    end
    wait fork;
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

// Each lookup outcome of an atomic, with the directory after it
class kl_test_at_lookup extends kl_test_at_base;
  int cls = 5;
  int set = 12;

  virtual task run(kl_env env);
    longint lines[$];
    longint line;
    bit [63:0] old_value;
    bit err;
    bit [LINE_BITS-1:0] value;
    super.run(env);
    must_cover('{"snoop meets own ATOMIC", "SNP_INV in M", "SNP_INV in S"});

    // Hit, no holder
    line = env.amap.make_line(0, 3, 'h400);
    lines.push_back(line);
    request(1, REQ_RD_SHARED, line);
    request(1, REQ_EVICT, line);
    outcome(0, line, "hit with no holder", 1);

    // Hit, two cores in S
    line = env.amap.make_line(0, 4, 'h401);
    lines.push_back(line);
    request(1, REQ_RD_SHARED, line);
    request(2, REQ_RD_SHARED, line);
    outcome(0, line, "hit with S holders", 3);

    // Hit, another core in M
    line = env.amap.make_line(0, 5, 'h402);
    lines.push_back(line);
    make_modified(1, line, 0, value);
    outcome(0, line, "hit held M by another core", 2);

    // The requester holds the line in S, E and M
    line = env.amap.make_line(0, 6, 'h403);
    lines.push_back(line);
    request(0, REQ_RD_SHARED, line);
    request(1, REQ_RD_SHARED, line);
    outcome(0, line, "requester in S", 2);
    line = env.amap.make_line(0, 7, 'h404);
    lines.push_back(line);
    request(0, REQ_RD_SHARED, line);
    expect_state(0, line, LINE_E);
    outcome(0, line, "requester in E", 1);
    line = env.amap.make_line(0, 8, 'h405);
    lines.push_back(line);
    make_modified(0, line, 0, value);
    outcome(0, line, "requester in M", 1);

    // Miss with a clean victim and with a dirty victim held M, the class
    // narrowed to one way so that the victim is known
    set_way_mask(cls, 'b1);
    line = env.amap.make_line(0, set, 'h410);
    lines.push_back(line);
    request(1, REQ_RD_SHARED, line, cls);
    request(1, REQ_EVICT, line);
    line = env.amap.make_line(0, set, 'h411);
    lines.push_back(line);
    miss(0, line, "miss with a clean victim", 0);
    line = env.amap.make_line(0, set, 'h412);
    lines.push_back(line);
    make_modified(2, line, cls, value);
    line = env.amap.make_line(0, set, 'h413);
    lines.push_back(line);
    miss(0, line, "miss with a dirty victim held M", 1);
    expect_state(2, env.amap.make_line(0, set, 'h412), LINE_I);
    expect_memory(env.amap.make_line(0, set, 'h412), value, "dirty victim");
    set_way_mask(cls, (1 << env.num_ways) - 1);

    wait_trackers_idle();
    flush_and_compare(lines);
  endtask

  // One atomic, then check that no core holds the line and that a read
  // from another core snoops nobody
  task outcome(int core, longint line, string what, int reader);
    bit [63:0] old_value;
    bit err;
    longint snoops[int];
    note($sformatf("core %0d: atomic ADD on line %h, %s", core, line, what));
    atomic(core, line, AT_ADD, 3, 8 * $urandom_range(7), 1 + $urandom_range(1000), 0, old_value,
           err);
    if (err) fail($sformatf("%s: DATA_AT with the error flag", what));
    foreach (env.cores[c]) expect_state(c, line, LINE_I);
    foreach (env.cores[c]) snoops[c] = env.cores[c].snoops_seen;
    request(reader, REQ_RD_SHARED, line);
    expect_state(reader, line, LINE_E);
    foreach (env.cores[c])
      if (env.cores[c].snoops_seen != snoops[c])
        fail($sformatf("%s: a read after the atomic snooped core %0d", what, c));
    request(reader, REQ_EVICT, line);
  endtask

  task miss(int core, longint line, string what, bit dirty_victim);
    bit [63:0] old_value;
    bit err;
    longint writes;
    writes = env.mems[0].writes;
    note($sformatf("core %0d: atomic SWAP on line %h, %s", core, line, what));
    atomic(core, line, AT_SWAP, 2, 4, 32'h1234_5678, 0, old_value, err, cls);
    wait_trackers_idle();
    if (err) fail($sformatf("%s: DATA_AT with the error flag", what));
    if (old_value != bytes_at(kl_mem_init(line), 2, 4))
      fail($sformatf("%s: old value %h, memory holds %h", what, old_value,
                     bytes_at(kl_mem_init(line), 2, 4)));
    if (env.probes[0].last_kind != KIND_MISS) fail($sformatf("%s: the atomic did not miss", what));
    if (dirty_victim && env.mems[0].writes != writes + 1)
      fail($sformatf("%s: %0d memory writes, expected 1", what, env.mems[0].writes - writes));
    if (!dirty_victim && env.mems[0].writes != writes)
      fail($sformatf("%s: %0d memory writes, expected none", what, env.mems[0].writes - writes));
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
    if (worst > limit) fail($sformatf("atomic latency %0d cycles is above %0d", worst, limit));
  endtask
endclass

// Atomics, reads and write-backs from every core on a few lines, then the
// rate of atomics on one line from every core
class kl_test_at_hotline extends kl_test_at_base;
  int random_cycles = 6000;
  int window = 4000;
  int budget = 20;
  bit stop;
  longint ops_in_window;
  int hot_count[int];

  virtual task run(kl_env env);
    super.run(env);
    void'($value$plusargs("CYCLES=%d", random_cycles));
    must_cover('{"snoop meets own ATOMIC", "WB_GO"});
    random_phase();
    rate_phase();
  endtask

  task random_phase();
    note($sformatf("atomics, reads and write-backs on 4 lines from %0d cores for %0d cycles",
                   env.num_cores, random_cycles));
    foreach (env.cores[c]) begin
      kl_core_seq seq;
      seq = env.cores[c].seq;
      seq.shared_lines = 4;
      seq.shared_span = 1;
      seq.shared_set_base = 9;
      seq.shared_tag_base = 'h700;
      seq.own_lines = 1;
      seq.own_span = 1;
      seq.own_set_base = 9;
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
  // another line of its set now and then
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
    note($sformatf("%0d cores add 1 to line %h, with reads of its set mixed in", env.num_cores, hot));
    stop = 0;
    total = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      automatic int core = c;
      fork
        hot_loop(core, hot);
      join_none
    end
    env.wait_cycles(500);
    start_ops = atomics_done();
    start_cyc = env.cyc;
    env.wait_cycles(window);
    ops_in_window = atomics_done() - start_ops;
    stop = 1;
    wait fork;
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
    other = env.amap.make_line(0, 20, 'h810 + core);
    hot_count[core] = 0;
    round = 0;
    while (!stop && !env.hung) begin
      if (round % 4 == 3) begin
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
    default: return null;
  endcase
endfunction

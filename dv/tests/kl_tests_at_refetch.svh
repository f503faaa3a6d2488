// Refetch tests of atomics and stash writes

// An atomic whose class has one way meets an uncorrectable word in a clean
// line of that way, or in every fill of that way
class kl_test_at_refetch extends kl_test_at_base;
  int cls = 6;
  bit stuck;

  virtual task run(kl_env env);
    stuck = name == "at_ded_stuck";
    super.run(env);
    one_case(40, 'hA40, 1);
    one_case(41, 'hA50, 0);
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
    int count;
    line = env.amap.make_line(0, set, tag);
    clear_error_log(0);

    // Fill the line for core 1 with two bits of one word flipped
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

    // Narrow the class to the line's way
    set_way_mask(cls, 1 << way);
    target_word = in_target ? word : (word + 1 + $urandom_range(6)) % 8;
    note($sformatf("clean line %h in way %0d, word %0d uncorrectable%s, class %0d has that way only",
                   line, way, word, stuck ? " in every fill" : "", cls));

    // Corrupt the refetch fill too for a stuck fault
    if (stuck) begin
      injector.arm(set, way, word, bits);
      env.sb.stuck[line] = 1;
    end
    atomic(0, line, AT_ADD, 3, 8 * target_word, 64'h55, 0, old_value, err, cls);
    wait_trackers_idle();
    if (env.hung) return;
    read_error_count(ERR_DATA_UE, count);
    note($sformatf("atomic answered %h, error flag %0d, %0d uncorrectable data errors", old_value, err,
                   count));

    if (stuck) begin
      if (!injector.fired) fail("the refetch fill was not corrupted");
      if (!err) fail("the atomic on a stuck word answered without the error flag");
      if (old_value != 0) fail($sformatf("error answer carries %h", old_value));
      if (count != 2) fail($sformatf("%0d uncorrectable data errors counted, expected 2", count));
      env.sb.stuck.delete(line);
      request(2, REQ_RD_SHARED, line);
      if (env.probes[0].last_kind != KIND_MISS) fail("a read after the failed atomic did not miss");
      if (env.cores[2].get_data(line) != kl_mem_init(line)) fail("memory's copy changed");
    end else begin
      if (err) fail("the atomic answered with the error flag");
      if (old_value != kl_mem_init(line)[target_word*64+:64])
        fail($sformatf("old value %h, memory holds %h", old_value, kl_mem_init(line)[target_word*64+:64]));
      if (count != 1) fail($sformatf("%0d uncorrectable data errors counted, expected 1", count));
      request(2, REQ_RD_SHARED, line);
      if (env.cores[2].get_data(line)[target_word*64+:64] != kl_mem_init(line)[target_word*64+:64] + 64'h55)
        fail("a read after the atomic does not show its new value");
    end
    request(2, REQ_EVICT, line);
    set_way_mask(cls, (1 << env.num_ways) - 1);
  endtask
endclass

// The same for a partial stash write through a one-way stash class
class kl_test_stash_refetch extends kl_test_stash_image_base;
  kl_ded_injector injector;
  int cls = 6;
  bit stuck;

  virtual task run(kl_env env);
    super.run(env);
    injector = new(env);
    stuck = name == "stash_ded_stuck";
    set_stash_class(cls);
    one_case(42, 'hA60, 1);
    one_case(43, 'hA70, 0);
    stash_summary();
    if (env.sb.stash_refetches != 2)
      fail($sformatf("%0d stash writes fetched their line again, expected 2", env.sb.stash_refetches));
  endtask

  task one_case(int set, longint tag, bit cover_word);
    longint line;
    int way;
    int word;
    int bits[$];
    bit [511:0] dev_data;
    bit [63:0] strb;
    bit [511:0] value;
    int resp[2];
    line = env.amap.make_line(0, set, tag);

    // Fill the line clean in the class's way with one word uncorrectable
    set_way_mask(cls, 1 << (set % env.num_ways));
    word = $urandom_range(7);
    bits = '{$urandom_range(31), 32 + $urandom_range(31)};
    injector.arm(set, -1, word, bits);
    request(0, REQ_RD_SHARED, line, cls);
    env.wait_cycles(2);
    if (!injector.fired) fail($sformatf("no array write of line %h to corrupt", line));
    way = injector.fired_way;
    env.sb.poison_array_word(line, word);
    request(0, REQ_EVICT, line);

    // A partial write, covering the bad word or leaving one byte of it
    dev_data = random_line();
    strb = {$urandom(), $urandom()};
    strb[word*8+:8] = cover_word ? 8'hFF : 8'h7F;
    strb[0] = 1'b0;
    note($sformatf("line %h in way %0d: word %0d uncorrectable%s, device strobes %h", line, way, word,
                   stuck ? " in every fill" : "", strb));
    if (stuck) begin
      injector.arm(set, way, word, bits);
      env.sb.stuck[line] = 1;
    end
    write_and_wait(4, line, dev_data, strb, 1);
    if (env.hung) return;
    if (stuck && !injector.fired) fail("the refetch fill was not corrupted");
    env.sb.stuck.delete(line);

    // Either way memory or the line holds the device's bytes over memory's copy
    read_line(5, line, value, resp);
    if (resp[0] != AXI_OKAY || resp[1] != AXI_OKAY)
      fail($sformatf("device read of line %h answered %0d %0d", line, resp[0], resp[1]));
    if (value != merge(kl_mem_init(line), dev_data, strb))
      fail($sformatf("line %h is not the device's bytes over memory's copy", line));
    set_way_mask(cls, (1 << env.num_ways) - 1);
  endtask
endclass

// Test selection for the refetch tests
function automatic kl_test_base kl_make_refetch_test(string name);
  case (name)
    "at_refetch_own_way", "at_ded_stuck": begin
      kl_test_at_refetch t = new();
      return t;
    end
    "stash_refetch_own_way", "stash_ded_stuck": begin
      kl_test_stash_refetch t = new();
      return t;
    end
    default: return null;
  endcase
endfunction

// Data-array error tests

// Bit flips on the next array write to one set of slice 0
class kl_ded_injector;
  localparam int WORDS = 8;
  localparam int WORD_DATA_W = 64;
  localparam int WORD_W = 72;
  localparam int CODE_W = WORDS * WORD_W;

  kl_env env;
  int set;
  int way;
  bit [CODE_W-1:0] code_mask;
  bit [LINE_BITS-1:0] line_mask;
  bit armed;
  bit fired;
  int fired_way;
  longint fired_cyc;

  function new(kl_env env);
    this.env = env;
    armed = 0;
    fired = 0;
  endfunction

  // Flip the given data bits of one 64-bit word; way -1 matches any way
  task arm(int set, int way, int word, int bits[$], int limit = 20000);
    this.set  = set;
    this.way  = way;
    code_mask = '0;
    line_mask = '0;
    foreach (bits[i]) begin
      code_mask[word*WORD_W+bits[i]] = 1'b1;
      line_mask[word*WORD_DATA_W+bits[i]] = 1'b1;
    end
    armed = 1;
    fired = 0;
    fired_way = -1;
    fork
      watch(limit);
    join_none
  endtask

  // The RAM tiles below the wrapper change with the build, so the flip is
  // placed in the code word of the write, one cycle before it reaches the
  // macro. The write is picked in the cycle before that, when the array
  // chooses it, because the wrappers hold its address from then on. The
  // stored word then holds the flipped bits as if they had failed in place.
  task watch(int limit);
    int way_bits;
    int row;
    int bank;
    longint addr;
    longint start;
    bit chosen;
    way_bits = $clog2(env.num_ways);
    row = set >> DATA_BANK_W;
    bank = set & (DATA_BANKS - 1);
    start = env.cyc;
    chosen = 0;
`ifdef KL_GATE
    // A netlist has no named array write stage to flip bits in
    $error("[TEST] data array bits cannot be flipped in a netlist");
    armed = 0;
`else
    while (armed) begin
      @(posedge env.sys.clk);
      #(DRIVE_DELAY);
      if (chosen) begin
        if (kl_tb.dut.g_slice[0].u_slice.u_data.wr_valid_d1 !== 1'b1) begin
          $error("[TEST] chosen array write to set %0d did not reach D1", set);
          armed = 0;
          break;
        end
        kl_tb.dut.g_slice[0].u_slice.u_data.wr_code_d1 <=
            kl_tb.dut.g_slice[0].u_slice.u_data.wr_code_d1 ^ code_mask;
        fired = 1;
        fired_cyc = env.cyc;
        armed = 0;
        $display("[TEST] %0d: flipped bits %h of the array write to set %0d way %0d", env.cyc,
                 code_mask, set, fired_way);
        break;
      end
      if (env.cyc - start > limit) begin
        armed = 0;
        break;
      end
      if (kl_tb.dut.g_slice[0].u_slice.u_data.wr_any !== 1'b1) continue;
      if (kl_tb.dut.g_slice[0].u_slice.u_data.wr_bank != bank) continue;
      addr = kl_tb.dut.g_slice[0].u_slice.u_data.wr_addr;
      if ((addr >> way_bits) != row) continue;
      if (way >= 0 && (addr & ((1 << way_bits) - 1)) != way) continue;
      fired_way = int'(addr & ((1 << way_bits) - 1));
      chosen = 1;
    end
`endif
  endtask
endclass

// Steps shared by the data-array error tests
class kl_test_ded_base extends kl_test_base;
  kl_ded_injector injector;

  virtual task run(kl_env env);
    super.run(env);
    injector = new(env);
  endtask

  // Pick one word and distinct data bits in it
  function void pick_bits(int count, output int word, output int bits[$]);
    int candidate;
    bit used[int];
    word = $urandom_range(7);
    bits.delete();
    while (bits.size() < count) begin
      candidate = $urandom_range(63);
      if (used.exists(candidate)) continue;
      used[candidate] = 1;
      bits.push_back(candidate);
    end
  endfunction

  // Way of the fill that the last lookup of slice 0 allocated
  function int fill_way(longint line);
    if (env.probes[0].last_kind != KIND_MISS) begin
      fail($sformatf("read of line %h did not miss (result kind %0d)", line, env.probes[0].last_kind
           ));
      return -1;
    end
    return env.probes[0].last_way;
  endfunction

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
    env.wait_cycles(4);
  endtask

  task read_error_count(int err_type, output int count);
    bit [31:0] value;
    read_slice_reg(0, SREG_ERR_CNT_BASE + err_type - 1, value);
    count = value;
  endtask

  // Compare slice 0's error record and one counter with the expected error
  task check_error_log(string what, int err_type, int set, int way, longint line, int count,
                       bit overflow);
    bit [31:0] info;
    bit [31:0] location;
    bit [31:0] line_lo;
    bit [31:0] line_hi;
    bit [31:0] irq;
    longint logged_line;
    int logged;
    read_slice_reg(0, SREG_ERR_INFO, info);
    read_slice_reg(0, SREG_ERR_LOC, location);
    read_slice_reg(0, SREG_ERR_LINE_LO, line_lo);
    read_slice_reg(0, SREG_ERR_LINE_HI, line_hi);
    read_error_count(err_type, logged);
    env.apb.read_ok(REG_IRQ_STATUS, irq);
    logged_line = {line_hi[5:0], line_lo};
    note($sformatf(
         "%s: log type %0d syndrome %h overflow %0d set %0d way %0d line %h, count %0d",
         what,
         info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W],
         info[SREG_ERR_SYN_LSB+:ERR_SYN_W],
         info[SREG_ERR_OVERFLOW_BIT],
         location[SREG_ERR_SET_LSB+:16],
         location[SREG_ERR_WAY_LSB+:4],
         logged_line,
         logged
         ));

    if (info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W] != err_type)
      fail($sformatf(
           "%s: logged error type %0d, expected %0d",
           what,
           info[SREG_ERR_TYPE_LSB+:ERR_TYPE_W],
           err_type
           ));
    if (info[SREG_ERR_SYN_LSB+:ERR_SYN_W] == 0)
      fail($sformatf("%s: logged syndrome is 0 for a data error", what));
    if (info[SREG_ERR_OVERFLOW_BIT] != overflow)
      fail($sformatf(
           "%s: overflow bit %0d, expected %0d", what, info[SREG_ERR_OVERFLOW_BIT], overflow));
    if (location[SREG_ERR_SET_LSB+:16] != set || location[SREG_ERR_WAY_LSB+:4] != way)
      fail($sformatf(
           "%s: logged set %0d way %0d, expected set %0d way %0d",
           what,
           location[SREG_ERR_SET_LSB+:16],
           location[SREG_ERR_WAY_LSB+:4],
           set,
           way
           ));
    if (logged_line != line)
      fail($sformatf("%s: logged line %h, expected %h", what, logged_line, line));
    if (logged != count)
      fail($sformatf(
           "%s: error counter of type %0d reads %0d, expected %0d", what, err_type, logged, count));
    if (!irq[IRQ_ERR_BIT]) fail($sformatf("%s: error interrupt status bit not set", what));
  endtask

  // List the bit positions where two lines differ
  function string diff_text(bit [LINE_BITS-1:0] diff);
    string text;
    text = "";
    for (int b = 0; b < LINE_BITS; b++) if (diff[b]) text = {text, $sformatf(" %0d", b)};
    if (text == "") text = " none";
    return text;
  endfunction
endclass

// A double-bit error in a dirty line that is then evicted
class kl_test_ded_dirty_victim extends kl_test_ded_base;
  int cls = 6;
  int set = 13;

  virtual task run(kl_env env);
    longint victim;
    longint others[$];
    int way;
    int word;
    int bits[$];
    int writes_before;
    int ue_count;
    int ce_count;
    bit [LINE_BITS-1:0] stored;
    bit [LINE_BITS-1:0] expected;
    bit [LINE_BITS-1:0] written;
    super.run(env);
    must_cover('{"WB_GO", "victim valid", "memory write"});
    victim = env.amap.make_line(0, set, 'h900);
    same_set_lines(0, set, env.num_ways, 'h940, others);

    // Take the line unique and store to it
    note($sformatf("core 0 takes line %h unique in class %0d and stores to it", victim, cls));
    request(0, REQ_RD_UNIQUE, victim, cls);
    way = fill_way(victim);
    expect_state(0, victim, LINE_E);
    env.cores[0].store(victim);
    stored = env.cores[0].get_data(victim);
    wait_trackers_idle();

    // Write it back with two bits of one word flipped on the way into the array
    pick_bits(2, word, bits);
    note($sformatf(
         "core 0 writes line %h back to way %0d, flipping bits %0d and %0d of word %0d",
         victim,
         way,
         bits[0],
         bits[1],
         word
         ));
    injector.arm(set, way, word, bits);
    request(0, REQ_WRITEBACK, victim, cls);
    wait_trackers_idle();
    if (!injector.fired) begin
      fail($sformatf("the write-back of line %h never reached set %0d way %0d", victim, set, way));
      return;
    end
    expected = stored ^ injector.line_mask;
    env.sb.corrupt_array(victim, expected);

    // Fill the other ways, then narrow the class to the dirty line's way
    writes_before = env.mems[0].writes;
    foreach (others[i]) begin
      if (env.store.lines.exists(victim)) break;
      if (i == env.num_ways - 1) begin
        note($sformatf("class %0d narrowed to way %0d", cls, way));
        set_way_mask(cls, 1 << way);
      end
      request(1, REQ_RD_SHARED, others[i], cls);
      env.cores[1].drop(others[i]);
    end
    env.drain();
    set_way_mask(cls, (1 << env.num_ways) - 1);

    // The victim reaches memory exactly as it was stored
    if (!env.store.lines.exists(victim)) begin
      fail($sformatf("dirty line %h was never written to memory", victim));
    end else begin
      written = env.store.read(victim);
      note($sformatf(
           "memory write of line %h differs from the stored value at bits%s",
           victim,
           diff_text(
               written ^ stored
           )
           ));
      if (written != expected)
        fail($sformatf(
             "memory holds line %h with bits%s changed, expected exactly bits%s",
             victim,
             diff_text(
                 written ^ stored
             ),
             diff_text(
                 injector.line_mask
             )
             ));
    end
    if (env.mems[0].writes - writes_before != 1)
      fail($sformatf(
           "%0d memory writes while the set was refilled, expected 1",
           env.mems[0].writes - writes_before
           ));

    // One uncorrectable error logged with the victim's set, way and line
    check_error_log("dirty victim", ERR_DATA_UE, set, way, victim, 1, 0);
    read_error_count(ERR_DATA_CE, ce_count);
    if (ce_count != 0) fail($sformatf("%0d corrected errors counted, expected 0", ce_count));

    // Memory now serves the line as it was stored
    note($sformatf("core 2 reads line %h back from memory", victim));
    request(2, REQ_RD_SHARED, victim, cls);
    expect_state(2, victim, LINE_E);
    if (env.cores[2].get_data(victim) != expected)
      fail($sformatf(
           "line %h read back differs from memory at bits%s",
           victim,
           diff_text(
               env.cores[2].get_data(victim) ^ expected
           )
           ));
    if (env.cores[2].data_errors != 0) fail("read of the line from memory had the error flag");
    read_error_count(ERR_DATA_UE, ue_count);
    if (ue_count != 1)
      fail($sformatf(
           "uncorrectable error counter reads %0d after the read back, expected 1", ue_count));
  endtask
endclass

// Double-bit error on a read hit, then a corrected single-bit error
class kl_test_ded_hit extends kl_test_ded_base;
  int bad_set   = 17;
  int fixed_set = 21;

  virtual task run(kl_env env);
    longint bad;
    longint fixed;
    int way;
    int fixed_way;
    int word;
    int bits[$];
    int count;
    longint hits_before;
    longint snoops_before;
    super.run(env);
    must_cover('{"DATA_E for RD_SHARED with error", "DATA_E for RD_UNIQUE with error"});
    bad   = env.amap.make_line(0, bad_set, 'hA00);
    fixed = env.amap.make_line(0, fixed_set, 'hA40);

    // Fill a clean line with two bits of one word flipped in the array
    pick_bits(2, word, bits);
    note($sformatf(
         "core 0 fills line %h, flipping bits %0d and %0d of word %0d in the array",
         bad,
         bits[0],
         bits[1],
         word
         ));
    injector.arm(bad_set, -1, word, bits);
    request(0, REQ_RD_SHARED, bad);
    way = fill_way(bad);
    expect_state(0, bad, LINE_E);
    if (env.cores[0].get_data(bad) != kl_mem_init(bad)) fail("the fill returned wrong data");
    request(0, REQ_EVICT, bad);
    wait_trackers_idle();
    if (!injector.fired || injector.fired_way != way) begin
      fail($sformatf("the fill of line %h never reached the array in way %0d", bad, way));
      return;
    end
    env.sb.poison_array(bad);

    // Core 1 hits on the line and gets it with the error flag
    note($sformatf("core 1 reads line %h, which hits on the bad word", bad));
    hits_before = env.probes[0].hits;
    request(1, REQ_RD_SHARED, bad);
    wait_trackers_idle();
    if (env.probes[0].hits != hits_before + 1) fail("the read of the bad line did not hit");
    if (env.cores[1].data_errors != 1)
      fail($sformatf("core 1 saw %0d error-flagged lines, expected 1", env.cores[1].data_errors));
    expect_state(1, bad, LINE_I);
    if (!env.cores[1].idle()) fail("core 1 still has its COMP_ACK or a request pending");
    check_error_log("hit", ERR_DATA_UE, bad_set, way, bad, 1, 0);

    // The line stays as it was, and core 1 was not recorded as a holder
    note($sformatf("core 2 reads line %h unique", bad));
    snoops_before = env.cores[1].snoops_seen;
    request(2, REQ_RD_UNIQUE, bad);
    wait_trackers_idle();
    if (env.cores[2].data_errors != 1)
      fail($sformatf("core 2 saw %0d error-flagged lines, expected 1", env.cores[2].data_errors));
    expect_state(2, bad, LINE_I);
    if (env.cores[1].snoops_seen != snoops_before)
      fail("core 1 was snooped although its read had the error flag");
    check_error_log("second hit", ERR_DATA_UE, bad_set, way, bad, 2, 1);

    // Clear the log before the single-bit case
    env.apb.write_ok(slice_reg(0, SREG_ERR_CLEAR), 1);
    env.apb.write_ok(REG_IRQ_STATUS, 1 << IRQ_ERR_BIT);
    read_error_count(ERR_DATA_UE, count);
    if (count != 0) fail($sformatf("uncorrectable error counter reads %0d after a clear", count));

    // Fill another line with one bit flipped, then read it from another core
    pick_bits(1, word, bits);
    note($sformatf(
         "core 0 fills line %h, flipping bit %0d of word %0d in the array", fixed, bits[0], word));
    injector.arm(fixed_set, -1, word, bits);
    request(0, REQ_RD_SHARED, fixed);
    fixed_way = fill_way(fixed);
    request(0, REQ_EVICT, fixed);
    wait_trackers_idle();
    if (!injector.fired || injector.fired_way != fixed_way) begin
      fail($sformatf("the fill of line %h never reached the array in way %0d", fixed, fixed_way));
      return;
    end
    note($sformatf("core 1 reads line %h, which hits on the corrected word", fixed));
    hits_before = env.probes[0].hits;
    request(1, REQ_RD_SHARED, fixed);
    wait_trackers_idle();
    if (env.probes[0].hits != hits_before + 1) fail("the read of the corrected line did not hit");
    expect_state(1, fixed, LINE_E);
    if (env.cores[1].data_errors != 1) fail("the corrected line came with the error flag");
    if (env.cores[1].get_data(fixed) != kl_mem_init(fixed))
      fail($sformatf(
           "corrected line %h differs from memory at bits%s",
           fixed,
           diff_text(
               env.cores[1].get_data(fixed) ^ kl_mem_init(fixed)
           )
           ));
    check_error_log("corrected hit", ERR_DATA_CE, fixed_set, fixed_way, fixed, 1, 0);
    read_error_count(ERR_DATA_UE, count);
    if (count != 0) fail($sformatf("%0d uncorrectable errors counted after the clear", count));
  endtask
endclass

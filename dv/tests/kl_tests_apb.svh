// Register tests

class kl_test_apb extends kl_test_base;
  task expect_read(bit [15:0] addr, bit [31:0] want, string what);
    bit [31:0] value;
    env.apb.read_ok(addr, value);
    if (value != want) fail($sformatf("%s reads %h, expected %h", what, value, want));
  endtask

  task expect_refused(bit [15:0] addr, bit [31:0] wdata, string what);
    bit err;
    env.apb.write(addr, wdata, err);
    if (!err) fail($sformatf("%s was not refused", what));
  endtask

  task expect_unmapped(bit [15:0] addr);
    bit [31:0] value;
    bit err;
    env.apb.read(addr, value, err);
    if (!err) fail($sformatf("read of unmapped address %h answered without PSLVERR", addr));
    env.apb.write(addr, 'hFFFF_FFFF, err);
    if (!err) fail($sformatf("write to unmapped address %h answered without PSLVERR", addr));
  endtask

  virtual task run(kl_env env);
    bit [31:0] value;
    bit [31:0] all_ways;
    bit [31:0] build;
    bit [31:0] lookups;
    bit err;
    longint lines[$];
    this.env = env;
    all_ways = (1 << env.num_ways) - 1;

    start();
    expect_read(REG_INIT_STATUS, (1 << 31) | ((1 << env.num_slices) - 1), "REG_INIT_STATUS");

    // Identification and build
    note("identification and build parameters");
    expect_read(REG_ID, REG_ID_VALUE, "REG_ID");
    expect_read(REG_VERSION, REG_VERSION_VALUE, "REG_VERSION");
    build = env.num_slices | (env.num_ways << 8) | (env.num_cores << 16) |
        ($clog2(env.num_sets) << 24);
    expect_read(REG_BUILD, build, "REG_BUILD");
    env.apb.write_ok(REG_BUILD, 0);
    expect_read(REG_BUILD, build, "REG_BUILD after a write");

    // Class tables
    note("way masks and quotas");
    for (int c = 0; c < 16; c++) begin
      expect_read(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * c, all_ways, $sformatf("way mask %0d", c));
      expect_read(REG_QUOTA_BASE + REG_CLASS_STRIDE * c, QUOTA_RESET, $sformatf("quota %0d", c));
    end
    set_way_mask(5, 'b0110);
    expect_read(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * 5, 'b0110, "way mask 5");
    expect_refused(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * 5, 0, "zero way mask");
    expect_refused(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * 5, ~all_ways, "way mask above the ways");
    expect_read(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * 5, 'b0110, "way mask 5 after refusals");
    env.apb.write_ok(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * 6, 'hFFFF_FFFF);
    expect_read(REG_WAY_MASK_BASE + REG_CLASS_STRIDE * 6, all_ways, "way mask 6");
    set_way_mask(5, all_ways);
    set_quota(7, 10);
    expect_read(REG_QUOTA_BASE + REG_CLASS_STRIDE * 7, 10, "quota 7");
    expect_refused(REG_QUOTA_BASE + REG_CLASS_STRIDE * 7, 0, "quota 0");
    expect_refused(REG_QUOTA_BASE + REG_CLASS_STRIDE * 7, QUOTA_MAX + 1, "quota 53");
    expect_read(REG_QUOTA_BASE + REG_CLASS_STRIDE * 7, 10, "quota 7 after refusals");
    set_quota(7, QUOTA_RESET);

    // Epoch size
    expect_read(REG_EPOCH_LOG2, EPOCH_LOG2_RESET, "REG_EPOCH_LOG2");
    expect_refused(REG_EPOCH_LOG2, EPOCH_LOG2_MIN - 1, "epoch size 9");
    expect_refused(REG_EPOCH_LOG2, EPOCH_LOG2_MAX + 1, "epoch size 17");
    expect_read(REG_EPOCH_LOG2, EPOCH_LOG2_RESET, "REG_EPOCH_LOG2 after refusals");

    // Maintenance starts with reserved fields are refused
    expect_refused(REG_MNT_CTRL, 32'h8000_0000, "maintenance start with op 0");
    expect_refused(REG_MNT_CTRL, 32'h8000_000D, "maintenance start with scope 3");
    expect_read(REG_MNT_STATUS, 0, "REG_MNT_STATUS");

    // Unmapped words, global and in slice windows
    note("unmapped addresses");
    expect_unmapped(16'h000C);
    expect_unmapped(16'h0014);
    expect_unmapped(16'h0200);
    expect_unmapped(16'h0FFC);
    expect_unmapped(slice_reg(0, 'h0C));
    expect_unmapped(slice_reg(0, 'h5E));
    expect_unmapped(slice_reg(env.num_slices - 1, 'hFF));
    if (env.num_slices < 8) expect_unmapped(slice_reg(env.num_slices, SREG_LOOKUPS));

    // Interrupt on initialization done
    note("interrupt");
    if (env.sys.irq !== 1'b0) fail($sformatf("interrupt is %b with nothing enabled", env.sys.irq));
    env.apb.write_ok(REG_IRQ_ENABLE, 1 << IRQ_INIT_DONE_BIT);
    env.wait_cycles(2);
    if (env.sys.irq !== 1'b1) fail("interrupt low with initialization done enabled");
    env.apb.write_ok(REG_IRQ_STATUS, 1 << IRQ_INIT_DONE_BIT);
    env.wait_cycles(2);
    if (env.sys.irq !== 1'b0) fail("interrupt still high after its status was cleared");
    env.apb.write_ok(REG_IRQ_ENABLE, 0);

    // Slice counters follow three misses
    note("slice counters");
    read_slice_reg(0, SREG_LOOKUPS, lookups);
    same_set_lines(0, 4, 3, 'h90, lines);
    foreach (lines[i]) request(0, REQ_RD_SHARED, lines[i]);
    expect_read(slice_reg(0, SREG_LOOKUPS), lookups + 3, "SREG_LOOKUPS");
    expect_read(slice_reg(0, SREG_MISSES), 3, "SREG_MISSES");
    expect_read(slice_reg(0, SREG_FILLS), 3, "SREG_FILLS");
    expect_read(slice_reg(0, SREG_OCC_BASE), 3, "SREG_OCC(0)");
    env.apb.write_ok(slice_reg(0, SREG_CNT_CLEAR), 1);
    expect_read(slice_reg(0, SREG_MISSES), 0, "SREG_MISSES after clear");
    expect_read(slice_reg(0, SREG_OCC_BASE), 3, "SREG_OCC(0) after clear");
    expect_read(slice_reg(0, SREG_ESCAPE),
                1 | ((env.num_ways / 4) << 4) | ((env.num_ways / 2) << 8), "SREG_ESCAPE");
  endtask
endclass

// Register access in the first cycle after reset, during the sweep
class kl_test_apb_reset extends kl_test_apb;
  virtual task run(kl_env env);
    bit [31:0] value;
    bit err;
    this.env = env;
    env.reset();
    note("maintenance start in the first cycle after reset");
    env.apb.write(REG_MNT_CTRL, 32'h8000_0007, err);
    if (!err) fail("maintenance start during the sweep was not refused");
    env.apb.read_ok(REG_INIT_STATUS, value);
    note($sformatf("init status %h during the sweep", value));
    if (value[REG_INIT_ALL_BIT] && env.num_sets >= 256)
      fail("initialization reported done before the sweep could finish");
    env.wait_ready();
    expect_read(REG_INIT_STATUS, (1 << 31) | ((1 << env.num_slices) - 1), "REG_INIT_STATUS");
    expect_read(REG_ID, REG_ID_VALUE, "REG_ID");
  endtask
endclass

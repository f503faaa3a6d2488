// Maintenance sequence

class kl_mnt_seq;
  // Register offsets and fields of the maintenance block
  localparam bit [15:0] CTRL_ADDR = 16'h100;
  localparam bit [15:0] STATUS_ADDR = 16'h104;
  localparam bit [15:0] SETWAY_ADDR = 16'h108;
  localparam bit [15:0] START_LO_ADDR = 16'h110;
  localparam bit [15:0] START_HI_ADDR = 16'h114;
  localparam bit [15:0] END_LO_ADDR = 16'h118;
  localparam bit [15:0] END_HI_ADDR = 16'h11C;
  localparam bit [15:0] IRQ_STATUS_ADDR = 16'h020;
  localparam bit [15:0] IRQ_ENABLE_ADDR = 16'h024;
  localparam bit [15:0] SCRUB_CTRL_ADDR = 16'h038;
  localparam bit [15:0] SCRUB_INTERVAL_ADDR = 16'h03C;
  localparam int START_BIT = 31;
  localparam int BUSY_BIT = 0;
  localparam int DONE_BIT = 1;
  localparam int IRQ_DONE_BIT = 1;

  localparam int OP_CLEAN = 1;
  localparam int OP_INV = 2;
  localparam int OP_CLEAN_INV = 3;
  localparam int SCOPE_SETWAY = 0;
  localparam int SCOPE_ALL = 1;
  localparam int SCOPE_RANGE = 2;

  kl_env env;
  string name;

  // An accepted operation whose done has not been seen yet
  bit running;
  bit swept;
  longint start_cyc;
  longint done_cyc;
  int accepted;
  int refused;
  int errors;

  function new(kl_env env, string name);
    this.env = env;
    this.name = name;
    running = 0;
    swept = 0;
    start_cyc = -1;
    done_cyc = -1;
    accepted = 0;
    refused = 0;
    errors = 0;
  endfunction

  function void fail(string msg);
    errors++;
    env.errors++;
    $error("[MNT] %s: cycle %0d: %s", name, env.cyc, msg);
  endfunction

  function void note(string msg);
    $display("[MNT] %0d: %s", env.cyc, msg);
  endfunction

  // Enable the done interrupt alone, so that the pin marks done
  task setup();
    env.apb.write_ok(IRQ_ENABLE_ADDR, 1 << IRQ_DONE_BIT);
    swept = 1;
  endtask

  // Report done in the first cycle the pin is high
  task monitor();
    forever begin
      @(posedge env.sys.clk);
      #(SAMPLE_DELAY + 1);
      if (env.in_reset) begin
        running = 0;
        continue;
      end
      if (running && env.sys.irq === 1'b1) begin
        running  = 0;
        done_cyc = env.cyc;
        note($sformatf("done after %0d cycles", done_cyc - start_cyc));
        env.sb.mnt_done(env.cyc);
      end
    end
  endtask

  // Line address fields of a range register pair
  function bit [31:0] lo_word(longint line);
    return {line[25:0], 6'b0};
  endfunction

  function bit [31:0] hi_word(longint line);
    return {20'b0, line[37:26]};
  endfunction

  function bit expect_refusal(int op, int scope, int slice, int set, int way, longint first,
                              longint last);
    if (running || !swept) return 1;
    if (op == 0 || op > 3 || scope == 3) return 1;
    if (scope == SCOPE_SETWAY &&
        (slice >= env.num_slices || set >= env.num_sets || way >= env.num_ways))
      return 1;
    if (scope == SCOPE_RANGE && last < first) return 1;
    return 0;
  endfunction

  // Write the fields and the start; the model learns every accepted start
  task start(int op, int scope, int slice = 0, int set = 0, int way = 0, longint first = 0,
             longint last = 0, output bit ok);
    bit err;
    bit refuse;
    if (scope == SCOPE_SETWAY)
      env.apb.write_ok(SETWAY_ADDR, (slice << 24) | (way << 16) | set);
    if (scope == SCOPE_RANGE) begin
      env.apb.write_ok(START_LO_ADDR, lo_word(first));
      env.apb.write_ok(START_HI_ADDR, hi_word(first));
      env.apb.write_ok(END_LO_ADDR, lo_word(last));
      env.apb.write_ok(END_HI_ADDR, hi_word(last));
    end
    refuse = expect_refusal(op, scope, slice, set, way, first, last);
    env.apb.write(CTRL_ADDR, (1 << START_BIT) | ((scope & 3) << 2) | (op & 3), err);
    note($sformatf(
         "start op %0d scope %0d slice %0d set %0d way %0d range %h to %h: %s",
         op,
         scope,
         slice,
         set,
         way,
         first,
         last,
         err ? "PSLVERR" : "accepted"
         ));
    if (err != refuse)
      fail($sformatf("start %s, expected %s", err ? "refused" : "accepted", refuse ? "PSLVERR" :
                     "acceptance"));
    ok = !err;
    if (err) begin
      refused++;
      return;
    end
    accepted++;
    running = 1;
    start_cyc = env.cyc;
    done_cyc = -1;
    env.sb.mnt_begin(op, scope, slice, set, way, first, last, env.cyc);
  endtask

  task read_status(output bit [31:0] value);
    env.apb.read_ok(STATUS_ADDR, value);
  endtask

  // Wait for done, check the status bits and clear them
  task wait_done(int limit = 100000);
    longint begin_cyc;
    bit [31:0] status;
    bit [31:0] irq_status;
    begin_cyc = env.cyc;
    while (running && !env.hung) begin
      if (env.cyc - begin_cyc > limit) begin
        fail($sformatf("no done within %0d cycles", limit));
        running = 0;
        return;
      end
      env.wait_cycles(1);
    end
    read_status(status);
    env.apb.read_ok(IRQ_STATUS_ADDR, irq_status);
    if (status[BUSY_BIT] || !status[DONE_BIT])
      fail($sformatf("status reads %h after done, expected busy 0 and done 1", status));
    if (!irq_status[IRQ_DONE_BIT]) fail("interrupt status bit 1 clear after done");

    // Clear done and the interrupt
    env.apb.write_ok(STATUS_ADDR, 1 << DONE_BIT);
    env.apb.write_ok(IRQ_STATUS_ADDR, 1 << IRQ_DONE_BIT);
    read_status(status);
    if (status != 0) fail($sformatf("status reads %h after its done bit was cleared", status));
    env.wait_cycles(2);
    if (env.sys.irq !== 1'b0) fail("interrupt still high after done was cleared");
  endtask

  task run_op(int op, int scope, int slice = 0, int set = 0, int way = 0, longint first = 0,
              longint last = 0, int limit = 100000);
    bit ok;
    start(op, scope, slice, set, way, first, last, ok);
    if (ok) wait_done(limit);
    else fail($sformatf("op %0d scope %0d refused", op, scope));
  endtask

  // Patrol scrub
  task scrub(bit on, int interval = -1);
    if (interval >= 0) env.apb.write_ok(SCRUB_INTERVAL_ADDR, interval);
    env.apb.write_ok(SCRUB_CTRL_ADDR, on);
    note($sformatf("scrub %s%s", on ? "on" : "off", (interval >= 0) ? $sformatf(
                   ", interval %0d", interval) : ""));
  endtask
endclass

// Far atomic unit testbench

`timescale 1ns / 1ps

module tb_kl_atom;

  parameter RANDOM_OPS = 40000;

  `include "kl_msg.vh"

  localparam WATCHDOG = 400000;

  typedef struct {
    int cycle;
    logic [63:0] word;
    logic [63:0] old;
    bit write;
    bit checked;
    logic [3:0] func;
    logic [1:0] size;
  } expect_t;

  logic        clk;
  logic        rst_n;
  logic        dat_atom_valid;
  logic [63:0] dat_atom_word;
  logic [ 3:0] dat_atom_func;
  logic [ 1:0] dat_atom_size;
  logic [ 2:0] dat_atom_offset;
  logic [63:0] dat_atom_field;
  logic [63:0] dat_atom_operand;
  logic [63:0] dat_atom_compare;
  logic [63:0] dat_atom_order_flip;
  logic        atom_valid_a2;
  logic [63:0] atom_word_a2;
  logic [63:0] atom_old_a2;
  logic        atom_write_a2;

  kl_atom dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .dat_atom_valid     (dat_atom_valid),
      .dat_atom_word      (dat_atom_word),
      .dat_atom_func      (dat_atom_func),
      .dat_atom_size      (dat_atom_size),
      .dat_atom_offset    (dat_atom_offset),
      .dat_atom_field     (dat_atom_field),
      .dat_atom_operand   (dat_atom_operand),
      .dat_atom_compare   (dat_atom_compare),
      .dat_atom_order_flip(dat_atom_order_flip),
      .atom_valid_a2      (atom_valid_a2),
      .atom_word_a2       (atom_word_a2),
      .atom_old_a2        (atom_old_a2),
      .atom_write_a2      (atom_write_a2)
  );

  string test_name;
  expect_t pending[$];
  int cycle = 0;
  int errors = 0;
  int sent = 0;
  int checked = 0;
  int cas_match = 0;
  int cas_miss = 0;
  int carries = 0;
  int sign_splits = 0;
  int undefined_ops = 0;
  int resets = 0;
  int idle_pct = 20;

  covergroup cg_op with function sample (int func, int size, int offset_end);
    cp_func: coverpoint func {bins op[] = {[0 : 9]}; bins undefined = {[10 : 15]};}
    cp_size: coverpoint size {bins size[] = {[0 : 3]};}
    cp_offset: coverpoint offset_end {bins low = {0}; bins inner = {1}; bins high = {2};}
    cx_func_size: cross cp_func, cp_size;
    cx_size_offset: cross cp_size, cp_offset;
  endgroup

  cg_op op_cov = new;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle watchdog
  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "TEST FAILED: watchdog at %0d cycles", WATCHDOG);
  end

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $error("[atom] cycle %0d: %s", cycle, msg);
  endtask

  `include "kl_atom_model.svh"

  // Expected outcome of one operation
  function automatic expect_t model(logic [63:0] word, logic [3:0] func, logic [1:0] size,
                                    logic [2:0] offset, logic [63:0] operand, logic [63:0] compare);
    expect_t item;
    atom_model(word, func, size, offset, operand, compare, item.word, item.old, item.write);
    item.checked = 1'b1;
    item.func = func;
    item.size = size;
    return item;
  endfunction

  // Check the outputs of this cycle against the oldest operation sent
  task automatic check_outputs();
    expect_t item;
    if (!atom_valid_a2) begin
      if (pending.size() > 0 && cycle - pending[0].cycle >= 2)
        fail($sformatf("operation of cycle %0d not answered", pending[0].cycle));
      return;
    end
    if (pending.size() == 0) begin
      fail("result without an operation");
      return;
    end
    item = pending.pop_front();
    if (cycle - item.cycle != 2)
      fail($sformatf("result after %0d cycles, expected 2", cycle - item.cycle));
    if (atom_word_a2 !== item.word || atom_old_a2 !== item.old || atom_write_a2 !== item.write)
      fail($sformatf(
           "func %0d size %0d: word %h old %h write %0b, expected %h %h %0b",
           item.func,
           item.size,
           atom_word_a2,
           atom_old_a2,
           atom_write_a2,
           item.word,
           item.old,
           item.write
           ));
    checked++;
  endtask

  // Send one operation this cycle, or an idle cycle when told. The field and
  // operands are trimmed to the size and the order flip is chosen as the
  // data array does it, while the model gets the values as given.
  task automatic step(bit send, logic [63:0] word, logic [3:0] func, logic [1:0] size,
                      logic [2:0] offset, logic [63:0] operand, logic [63:0] compare);
    int bits = 8 << size;
    logic [63:0] ones = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    @(negedge clk);
    cycle++;
    check_outputs();
    dat_atom_valid = send;
    dat_atom_word = word;
    dat_atom_func = func;
    dat_atom_size = size;
    dat_atom_offset = offset;
    dat_atom_field = (word >> {offset, 3'b000}) & ones;
    dat_atom_operand = operand & ones;
    dat_atom_compare = compare & ones;
    dat_atom_order_flip = (func == AT_SMAX || func == AT_SMIN) ? 64'd1 << (bits - 1) : 64'd0;
    if (send) begin
      expect_t item = model(word, func, size, offset, operand, compare);
      int last = (1 << size) - 1;
      item.cycle = cycle;
      pending.push_back(item);
      sent++;
      op_cov.sample(func, size, offset == 0 ? 0 : (offset + last == 7 ? 2 : 1));
      if (func == AT_CAS && item.write) cas_match++;
      if (func == AT_CAS && !item.write) cas_miss++;
      if (func > AT_FUNC_LAST) undefined_ops++;
    end
  endtask

  task automatic idle();
    step(1'b0, {$urandom(), $urandom()}, 4'($urandom()), 2'($urandom()), 3'($urandom()), {
         $urandom(), $urandom()}, {$urandom(), $urandom()});
  endtask

  // Put a field value at an aligned offset of a random word
  function automatic logic [63:0] place(logic [63:0] field, logic [1:0] size, logic [2:0] offset);
    logic [63:0] word = {$urandom(), $urandom()};
    for (int b = 0; b < (1 << size); b++) word[(offset+b)*8+:8] = field[b*8+:8];
    return word;
  endfunction

  // Values at the carry and sign edges of a field of the given size
  function automatic logic [63:0] edge_value(int pick, logic [1:0] size);
    int bits = 8 << size;
    logic [63:0] ones = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    logic [63:0] sign = 64'd1 << (bits - 1);
    case (pick)
      0: return 64'd0;
      1: return 64'd1;
      2: return ones;
      3: return sign;
      4: return sign - 1;
      5: return sign + 1;
      6: return ones - 1;
      default: return {$urandom(), $urandom()} & ones;
    endcase
  endfunction

  // Every defined operation, size and aligned offset over the edge values
  task automatic run_boundary();
    for (int func = 0; func < 16; func++) begin
      for (int size = 0; size < 4; size++) begin
        for (int offset = 0; offset < 8; offset += 1 << size) begin
          for (int a = 0; a < 8; a++) begin
            for (int b = 0; b < 8; b++) begin
              logic [63:0] old = edge_value(a, 2'(size));
              logic [63:0] arg = edge_value(b, 2'(size));
              logic [63:0] cmp = ($urandom_range(
                  1
              ) == 0) ? old : old ^ (64'd1 << $urandom_range(
                  (8 << size) - 1
              ));
              logic [63:0] high = {$urandom(), $urandom()};
              int bits = 8 << size;
              logic [63:0] ones = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
              if (func > AT_FUNC_LAST && (a + b) % 4 != 0) continue;
              if (old[bits-1] != arg[bits-1]) sign_splits++;
              if (((old + arg) & ones) < old) carries++;
              // Bits above the size are trimmed on the way in and must not
              // change the result
              arg = arg | (high & ~ones);
              cmp = cmp | (~high & ~ones);
              step(1'b1, place(old, 2'(size), 3'(offset)), 4'(func), 2'(size), 3'(offset), arg,
                   cmp);
              if ($urandom_range(99) < idle_pct) idle();
            end
          end
        end
      end
    end
  endtask

  task automatic run_random(int count);
    repeat (count) begin
      logic [ 1:0] size = 2'($urandom());
      logic [ 2:0] offset = 3'($urandom_range(8 / (1 << size) - 1) << size);
      logic [63:0] word = {$urandom(), $urandom()};
      logic [63:0] arg = {$urandom(), $urandom()};
      logic [ 3:0] func = 4'($urandom_range(AT_FUNC_LAST));
      logic [63:0] cmp = {$urandom(), $urandom()};
      if ($urandom_range(99) < 5) func = 4'($urandom_range(15, AT_FUNC_LAST + 1));
      if ($urandom_range(1)) cmp = word >> (8 * offset);
      step(1'b1, word, func, size, offset, arg, cmp);
      if ($urandom_range(99) < idle_pct) idle();
    end
  endtask

  // Reset in the middle of traffic, with an operation in the first cycle after
  task automatic reset_mid_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    dat_atom_valid = 1'b0;
    pending.delete();
    repeat (2) @(negedge clk);
    if (atom_valid_a2 !== 1'b0) fail("valid output during reset");
    rst_n = 1'b1;
    resets++;
    run_random(1);
  endtask

  task automatic drain();
    repeat (3) idle();
    if (pending.size() != 0) fail($sformatf("%0d operations never answered", pending.size()));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    $display("[atom] test %s", test_name);
    dat_atom_valid = 1'b0;
    dat_atom_word = '0;
    dat_atom_func = '0;
    dat_atom_size = '0;
    dat_atom_offset = '0;
    dat_atom_field = '0;
    dat_atom_operand = '0;
    dat_atom_compare = '0;
    dat_atom_order_flip = '0;

    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "boundary": begin
        run_boundary();
        idle_pct = 0;
        run_boundary();
        if (carries == 0 || sign_splits == 0) fail("no carry or sign edge was met");
      end
      "random": run_random(RANDOM_OPS);
      "reset": begin
        for (int round = 0; round < 20; round++) begin
          run_random(100 + $urandom_range(400));
          reset_mid_traffic();
        end
        run_random(200);
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    drain();

    $display("[atom] %0d operations sent, %0d checked, %0d undefined", sent, checked,
             undefined_ops);
    $display("[atom] CAS %0d matched, %0d missed; %0d carries, %0d sign splits, %0d resets",
             cas_match, cas_miss, carries, sign_splits, resets);
    if (checked == 0) fail("no result was checked");
    if (cas_match == 0 || cas_miss == 0) fail("CAS match and mismatch not both seen");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// FIFO unit testbench

`timescale 1ns / 1ps

module tb_kl_lib_fifo;

  parameter WIDTH = 16;
  parameter DEPTH = 5;
  parameter CYCLES = 20000;

  localparam CNT_W = $clog2(DEPTH + 1);

  logic             clk;
  logic             rst_n;
  logic             push;
  logic [WIDTH-1:0] push_data;
  logic             pop;
  logic [WIDTH-1:0] pop_data;
  logic             full;
  logic             empty;
  logic [CNT_W-1:0] count;

  // Reference queue
  class fifo_model;
    logic [WIDTH-1:0] items[$];
    int errors;

    function void check(logic [WIDTH-1:0] head, logic is_full, logic is_empty,
                        logic [CNT_W-1:0] cnt);
      if (cnt != items.size()) begin
        $error("count %0d, model holds %0d", cnt, items.size());
        errors++;
      end
      if (is_empty != (items.size() == 0)) begin
        $error("empty %0b, model holds %0d", is_empty, items.size());
        errors++;
      end
      if (is_full != (items.size() == DEPTH)) begin
        $error("full %0b, model holds %0d", is_full, items.size());
        errors++;
      end
      if (items.size() != 0 && head !== items[0]) begin
        $error("head %h, model head %h", head, items[0]);
        errors++;
      end
    endfunction

    function void update(logic do_push, logic [WIDTH-1:0] data, logic do_pop);
      if (do_pop) void'(items.pop_front());
      if (do_push) items.push_back(data);
    endfunction
  endclass

  kl_lib_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  fifo_model model;
  string test_name;
  int push_pct;
  int pop_pct;

  // Pick push and pop rates for a phase
  task automatic set_rates(int cycle);
    case (test_name)
      "fill_drain": begin
        push_pct = ((cycle / 64) % 2 == 0) ? 90 : 10;
        pop_pct  = 100 - push_pct;
      end
      "overflow": begin
        push_pct = 100;
        pop_pct  = 0;
      end
      default: begin
        push_pct = 50;
        pop_pct  = 50;
      end
    endcase
  endtask

  initial begin
    model = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("tb_kl_lib_fifo: test %s, width %0d, depth %0d", test_name, WIDTH, DEPTH);
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      set_rates(cycle);

      // Drive, staying legal unless the test asks otherwise
      push = ($urandom_range(99) < push_pct) && (test_name == "overflow" || !full);
      pop = ($urandom_range(99) < pop_pct) && !empty;
      push_data = WIDTH'($urandom());
      #1 model.check(pop_data, full, empty, count);
      @(posedge clk);
      model.update(push && !full, push_data, pop && !empty);
      #1;
      if (cycle % 5000 == 0) $display("tb_kl_lib_fifo: cycle %0d, %0d errors", cycle, model.errors);
    end

    // Reset with entries inside
    push = 1'b0;
    pop  = 1'b0;
    #1 rst_n = 1'b0;
    #2 model.items.delete();
    model.check(pop_data, full, empty, count);
    @(posedge clk);
    #1 rst_n = 1'b1;

    if (model.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", model.errors);
    $finish;
  end

endmodule

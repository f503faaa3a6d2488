// Reset synchronizer unit testbench

`timescale 1ns / 1ps

module tb_kl_lib_reset_sync;

  parameter ROUNDS = 200;

  logic clk;
  logic rst_n_in;
  logic rst_n_out;
  int   errors;

  kl_lib_reset_sync dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    int hold;
    int offset;
    $display("tb_kl_lib_reset_sync: %0d reset rounds", ROUNDS);
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n_in = 1'b1;
    #0.5 rst_n_in = 1'b0;
    repeat (3) @(posedge clk);

    for (int round = 0; round < ROUNDS; round++) begin
      // Release between edges, then count edges until the output follows
      offset = $urandom_range(1, 9);
      #(offset);
      rst_n_in = 1'b1;
      @(posedge clk);
      #1;
      if (rst_n_out !== 1'b0) begin
        $error("round %0d: released after one edge", round);
        errors++;
      end
      @(posedge clk);
      #1;
      if (rst_n_out !== 1'b1) begin
        $error("round %0d: not released after two edges", round);
        errors++;
      end

      // Assert between edges; the output must follow at once
      hold = $urandom_range(0, 5);
      repeat (hold) @(posedge clk);
      #(offset);
      rst_n_in = 1'b0;
      #0.1;
      if (rst_n_out !== 1'b0) begin
        $error("round %0d: assertion waited for the clock", round);
        errors++;
      end

      // Pulse shorter than a cycle still resets
      if (round % 3 == 0) begin
        rst_n_in = 1'b1;
        #2 rst_n_in = 1'b0;
      end
      repeat ($urandom_range(1, 3)) @(posedge clk);
      if (round % 50 == 0) $display("tb_kl_lib_reset_sync: round %0d, %0d errors", round, errors);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

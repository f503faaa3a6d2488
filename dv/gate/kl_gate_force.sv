// Forced unknown outputs

module kl_gate_force #(
    parameter DATA_BIT = 200
) (
    input logic clk,
    input logic rst_n
);

  // Force the interrupt output to x some cycles after reset, only in the run
  // that shows the known-output check firing
`ifdef KL_GATE_FORCE_X
  initial begin
    @(posedge rst_n);
    repeat (20) @(posedge clk);
    $display("[GATE] forcing irq to x");
    force kl_tb.dut.irq = 1'bx;
  end
`endif

  // Force one bit of core 0's DAT down flit to x for a single beat. The beat
  // is taken at the falling edge, after the block has driven it, and the
  // bit is released once the next rising edge has sampled it.
`ifdef KL_GATE_FORCE_DATA_X
  initial begin
    @(posedge rst_n);
    repeat (20) @(posedge clk);
    do @(negedge clk); while (kl_tb.dut.core_ddat_valid[0] !== 1'b1);
    $display("[GATE] forcing bit %0d of the DAT down flit of core 0 to x at %0t", DATA_BIT, $time);
    force kl_tb.dut.core_ddat_flit[DATA_BIT] = 1'bx;
    @(posedge clk);
    #1 release kl_tb.dut.core_ddat_flit[DATA_BIT];
  end
`endif

endmodule

bind kl_tb kl_gate_force u_gate_force (
    .clk  (clk),
    .rst_n(u_sys_if.rst_n)
);

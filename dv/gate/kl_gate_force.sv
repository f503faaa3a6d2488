// Forced unknown interrupt

module kl_gate_force (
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

endmodule

bind kl_tb kl_gate_force u_gate_force (
    .clk  (clk),
    .rst_n(u_sys_if.rst_n)
);

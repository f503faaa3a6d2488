// Proof start in reset

module kl_fv_start (
    input logic clk,
    input logic rst_n
);

  logic reset_done = 1'b0;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

endmodule

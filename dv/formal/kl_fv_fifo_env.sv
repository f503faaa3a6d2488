// FIFO proof environment

module kl_fv_fifo_env (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic full,
    input logic empty
);

  logic reset_done = 1'b0;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Keep to the FIFO's contract
  m_no_push_full :
  assume property (@(posedge clk) !(push && full));

  m_no_pop_empty :
  assume property (@(posedge clk) !(pop && empty));

endmodule

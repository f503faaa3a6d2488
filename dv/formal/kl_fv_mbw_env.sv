// Bandwidth balance proof environment

module kl_fv_mbw_env (
    input logic        clk,
    input logic        rst_n,
    input logic        mbw_gnt_valid,
    input logic [ 3:0] mbw_gnt_cls,
    input logic [15:0] mbw_allow
);

  logic reset_done = 1'b0;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Grant only an allowed class, as the memory-grant arbiter does
  m_gnt_allowed :
  assume property (@(posedge clk) disable iff (!rst_n) !mbw_gnt_valid || mbw_allow[mbw_gnt_cls]);

endmodule

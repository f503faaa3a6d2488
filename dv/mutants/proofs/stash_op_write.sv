// Operation register of the stash issue stage loaded before use

module stash_op_write_chk (
    input logic clk,
    input logic rst_n,
    input logic op_valid_q,
    input logic sti_wr_take,
    input logic sti_rd_take
);

  logic reset_done = 1'b0;
  logic written;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Note a take, which writes every field of the operation register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written <= 1'b0;
    else if (sti_wr_take || sti_rd_take) written <= 1'b1;
  end

  // The register is valid, and so read toward the bus, only after a take
  always_comb begin
    if (reset_done && rst_n) assert (!op_valid_q || written);
  end

endmodule

bind kl_stash_issue stash_op_write_chk u_proof (
    .clk        (clk),
    .rst_n      (rst_n),
    .op_valid_q (op_valid_q),
    .sti_wr_take(sti_wr_take),
    .sti_rd_take(sti_rd_take)
);

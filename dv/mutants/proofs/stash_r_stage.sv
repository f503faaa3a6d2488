// R stage of the stash read path loaded before use

module stash_r_stage_chk (
    input logic clk,
    input logic rst_n,
    input logic rm_valid_q,
    input logic out_go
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

  // Note a RAM read, which writes every field of the R stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written <= 1'b0;
    else if (out_go) written <= 1'b1;
  end

  // The stage is valid, and so read toward R, only after a RAM read
  always_comb begin
    if (reset_done && rst_n) assert (!rm_valid_q || written);
  end

endmodule

bind kl_stash_rd stash_r_stage_chk u_proof (
    .clk       (clk),
    .rst_n     (rst_n),
    .rm_valid_q(rm_valid_q),
    .out_go    (out_go)
);

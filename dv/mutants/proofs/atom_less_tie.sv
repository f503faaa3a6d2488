// Atomic compare on a tie

module atom_less_tie_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] old_field,
    input logic [63:0] operand_field,
    input logic [63:0] order_flip,
    input logic [63:0] old_a1,
    input logic [63:0] operand_a1,
    input logic [ 3:0] func_a1,
    input logic [63:0] result
);

  logic reset_done = 1'b0;
  logic strict;
  logic loose;
  logic differ_a1;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Compare both ways and keep the cycles in which they differ
  assign strict = (old_field ^ order_flip) < (operand_field ^ order_flip);
  assign loose  = (old_field ^ order_flip) <= (operand_field ^ order_flip);

  always_ff @(posedge clk) begin
    differ_a1 <= strict != loose;
  end

  // The two compares differ only on a tie, where the maximum and minimum
  // pick between equal values, so the result is the old value either way
  always_comb begin
    assert (strict == loose || old_field == operand_field);
    if (reset_done && rst_n && differ_a1) begin
      assert (old_a1 == operand_a1);
      if (func_a1 >= 4'd4 && func_a1 <= 4'd7) assert (result == old_a1);
    end
  end

endmodule

bind kl_atom atom_less_tie_chk u_proof (
    .clk          (clk),
    .rst_n        (rst_n),
    .old_field    (old_field),
    .operand_field(operand_field),
    .order_flip   (order_flip),
    .old_a1       (old_a1),
    .operand_a1   (operand_a1),
    .func_a1      (func_a1),
    .result       (result)
);

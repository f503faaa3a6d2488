// Maintenance scope read only after a start has loaded it

module mnt_scope_chk #(
    parameter NUM_SLICES = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  regs_mnt_start,
    input logic [NUM_SLICES-1:0] mnt_req_valid
);

  logic reset_done = 1'b0;
  logic loaded_q;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Note the first start, which loads the scope with the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (regs_mnt_start) loaded_q <= 1'b1;
  end

  // The slices read the scope only with their request valid, which never
  // comes before that load
  always_comb begin
    if (reset_done && rst_n && (mnt_req_valid != '0)) assert (loaded_q);
  end

endmodule

bind kl_mnt mnt_scope_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_proof (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_mnt_start(regs_mnt_start),
    .mnt_req_valid (mnt_req_valid)
);

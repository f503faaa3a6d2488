// Walker accept flag read only after reset has settled

module mnt_accept_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] phase_q
);

  logic reset_done = 1'b0;
  logic first;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Mark the first cycle after reset, the only one that sees the reset value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first <= 1'b1;
    else first <= 1'b0;
  end

  // The accept flag is read only in the drain phase, which is never the
  // phase of that cycle
  always_comb begin
    if (reset_done && rst_n && first) assert (phase_q != 3'd3);
  end

endmodule

bind kl_mnt_walk mnt_accept_chk u_proof (
    .clk    (clk),
    .rst_n  (rst_n),
    .phase_q(phase_q)
);

// Tail flag of a stash write slot set whenever the slot fills

module stash_slot_tail_chk #(
    parameter SLOTS = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic [SLOTS-1:0] slot_valid_q,
    input logic [SLOTS-1:0] slot_tail_q
);

  logic reset_done = 1'b0;
  logic [SLOTS-1:0] valid_before;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_before <= '0;
    else valid_before <= slot_valid_q;
  end

  // The flag is read only with the slot valid, and a slot that becomes valid
  // has its flag written to 1, so the value left by a finished slot is
  // never read
  always_comb begin
    if (reset_done && rst_n) assert (&(~slot_valid_q | valid_before | slot_tail_q));
  end

endmodule

bind kl_stash_wr stash_slot_tail_chk #(
    .SLOTS(STW_SLOT_NUM)
) u_proof (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_valid_q(slot_valid_q),
    .slot_tail_q (slot_tail_q)
);

// Stash candidate queue checker

module kl_chk_stash_cq (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic full,
    input logic head_valid,
    input logic head_pend,
    input logic tail_valid,
    input logic tail_pend
);

  // Push only with room and pop only a valid head
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && (full || tail_valid)))
  else $error("kl_chk_stash_cq: push into a full queue in %m");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("kl_chk_stash_cq: pop of an empty queue in %m");

  // Fill from the head, and wait for RAM data in one entry at most
  a_tail_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> head_valid)
  else $error("kl_chk_stash_cq: tail entry without a head in %m");

  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(head_pend && tail_pend) && (!head_pend || head_valid) && (!tail_pend || tail_valid))
  else $error("kl_chk_stash_cq: pending data flags inconsistent in %m");

  // A pending entry was pushed in the cycle before
  a_pend_after_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_pend || tail_pend) |-> $past(push))
  else $error("kl_chk_stash_cq: entry waits for RAM data it did not read in %m");

endmodule

bind kl_stash_cq kl_chk_stash_cq u_chk_stash_cq (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .full      (full),
    .head_valid(head_valid),
    .head_pend (head_pend),
    .tail_valid(tail_valid),
    .tail_pend (tail_pend)
);

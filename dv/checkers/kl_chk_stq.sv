// Slice stash queue checker

module kl_chk_stq #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic tag_init_done,
    input logic stq_valid,
    input logic [628:0] stq_flit,
    input logic slice_stq_credit,
    input logic queue_full,
    input logic head_valid,
    input logic back_empty,
    input logic stq_req_valid,
    input logic ing_stq_take
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  wire [OP_W-1:0] op = stq_flit[STQ_OP_LSB+:OP_W];
  wire write = (op == OP_DEV_WR) || (op == OP_STASH_WR);

  // No credit before the tag sweep ends, and no operation without room
  a_credit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) slice_stq_credit |-> tag_init_done)
  else $error("kl_chk_stq: stash credit granted before the tag sweep ended in %m");

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) stq_valid |-> !queue_full)
  else $error("kl_chk_stq: stash operation sent to a full queue in %m");

  // Entries wait behind the head register only while it is valid
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) !back_empty |-> head_valid)
  else $error("kl_chk_stq: queued stash operation behind an empty head in %m");

  // The whole-line flag of a write matches its strobes, and reads use low handles
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stq_valid && write) |-> (stq_flit[STQ_FULL_BIT] == (&stq_flit[STQ_STRB_LSB+:LINE_BYTES])))
  else $error("kl_chk_stq: whole-line flag disagrees with the strobes in %m");

  a_read_handle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stq_valid && op == OP_DEV_RD) |-> (stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W] < STQ_RD_HANDLES))
  else $error("kl_chk_stq: device read with a handle above the read range in %m");

  a_legal_op :
  assert property (@(posedge clk) disable iff (!rst_n) stq_valid |-> (write || op == OP_DEV_RD))
  else $error("kl_chk_stq: stash operation with opcode %0d in %m", op);

  // Ingress takes only a head that is there
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_stq_take |-> stq_req_valid)
  else $error("kl_chk_stq: ingress took an empty stash queue in %m");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {stq_valid, slice_stq_credit, stq_req_valid, ing_stq_take}
  ))
  else $error("kl_chk_stq: unknown control in %m");

endmodule

bind kl_stq kl_chk_stq #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_stq (
    .clk            (clk),
    .rst_n          (rst_n),
    .tag_init_done  (tag_init_done),
    .stq_valid      (stq_valid),
    .stq_flit       (stq_flit),
    .slice_stq_credit(slice_stq_credit),
    .queue_full     (u_fifo.full),
    .head_valid     (head_valid),
    .back_empty     (back_empty),
    .stq_req_valid  (stq_req_valid),
    .ing_stq_take   (ing_stq_take)
);

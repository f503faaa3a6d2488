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
    input logic slice_stq_ready,
    input logic stq_req_valid,
    input logic ing_stq_take
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  wire [OP_W-1:0] op = stq_flit[STQ_OP_LSB+:OP_W];
  wire write = (op == OP_DEV_WR) || (op == OP_STASH_WR);

  // Nothing is taken before the tag sweep ends
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) slice_stq_ready |-> tag_init_done)
  else $error("kl_chk_stq: stash port ready before the tag sweep ended in %m");

  // The stash unit holds an operation until the slice takes it
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stq_valid && !slice_stq_ready) |=> (stq_valid && $stable(
      stq_flit
  )))
  else $error("kl_chk_stq: stash operation dropped or changed before it was taken in %m");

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
      {stq_valid, slice_stq_ready, stq_req_valid, ing_stq_take}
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
    .slice_stq_ready(slice_stq_ready),
    .stq_req_valid  (stq_req_valid),
    .ing_stq_take   (ing_stq_take)
);

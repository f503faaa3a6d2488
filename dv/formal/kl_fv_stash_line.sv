// Stash write lines matched to their ID by line bit 8

module kl_fv_stash_line (
    input logic         clk,
    input logic         rst_n,
    input logic         stq_valid,
    input logic [628:0] stq_flit,
    input logic         slice_stc_valid,
    input logic [  7:0] slice_stc_flit
);

  `include "kl_msg.vh"

  logic [OP_W-1:0] issue_op;

  assign issue_op = stq_flit[STQ_OP_LSB+:OP_W];

  kl_fv_stash #(
      .NUM_SLICES(1),
      .ID_W      (1)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (stq_valid && (issue_op == OP_DEV_WR || issue_op == OP_STASH_WR)),
      .issue_handle(stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W]),
      .issue_id    (stq_flit[STQ_LINE_LSB+8]),
      .issue_known (stq_flit[STQ_LINE_LSB+9+:29] == '0),
      .issue_sure  (1'b1),
      .done        (slice_stc_valid),
      .done_flit   (slice_stc_flit)
  );

endmodule

// Slice stash queue

module kl_stq #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    tag_init_done,
    stq_valid,
    stq_flit,
    slice_stq_ready,
    stq_req_valid,
    stq_req_op,
    stq_req_line,
    stq_req_cls,
    ing_stq_take,
    stq_adm_handle,
    stq_adm_full,
    stq_adm_strb,
    stq_adm_data
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  localparam DEPTH = 2;
  localparam CNT_W = $clog2(DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire tag_init_done;

  // Line operations from the stash unit
  input wire stq_valid;
  input wire [STQ_W-1:0] stq_flit;
  output wire slice_stq_ready;

  // Head toward ingress
  output wire stq_req_valid;
  output wire [OP_W-1:0] stq_req_op;
  output wire [LINE_W-1:0] stq_req_line;
  output wire [CLS_W-1:0] stq_req_cls;
  input wire ing_stq_take;

  // Head fields that follow the allocated tracker
  output wire [STQ_HANDLE_W-1:0] stq_adm_handle;
  output wire stq_adm_full;
  output wire [LINE_BYTES-1:0] stq_adm_strb;
  output wire [LINE_BITS-1:0] stq_adm_data;

  wire [STQ_W-1:0] head;
  wire full;
  wire empty;
  wire [CNT_W-1:0] unused_count;

  // Take nothing before the tag sweep ends; reset clears the sweep flag
  assign slice_stq_ready = tag_init_done & ~full;

  kl_lib_fifo #(
      .WIDTH(STQ_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(stq_valid & slice_stq_ready),
      .push_data(stq_flit),
      .pop(ing_stq_take),
      .pop_data(head),
      .full(full),
      .empty(empty),
      .count(unused_count)
  );

  assign stq_req_valid = ~empty;
  assign stq_req_op = head[STQ_OP_LSB+:OP_W];
  assign stq_req_line = head[STQ_LINE_LSB+:LINE_W];
  assign stq_req_cls = head[STQ_CLS_LSB+:CLS_W];
  assign stq_adm_handle = head[STQ_HANDLE_LSB+:STQ_HANDLE_W];
  assign stq_adm_full = head[STQ_FULL_BIT];
  assign stq_adm_strb = head[STQ_STRB_LSB+:LINE_BYTES];
  assign stq_adm_data = head[STQ_DATA_LSB+:LINE_BITS];

endmodule

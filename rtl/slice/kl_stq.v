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
    slice_stq_credit,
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
  `include "kl_stash_defs.vh"

  localparam BACK_DEPTH = STQ_DEPTH - 1;
  localparam CNT_W = $clog2(BACK_DEPTH + 1);
  localparam OWED_W = $clog2(STQ_DEPTH + 1);
  localparam [OWED_W-1:0] OWED_INIT = STQ_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire tag_init_done;

  // Line operations from the stash unit, one credit each
  input wire stq_valid;
  input wire [STQ_W-1:0] stq_flit;
  output reg slice_stq_credit;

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

  reg               head_valid;
  reg  [ STQ_W-1:0] head;
  wire [ STQ_W-1:0] back_head;
  wire              back_push;
  wire              back_pop;
  wire              unused_back_full;
  wire              back_empty;
  wire [ CNT_W-1:0] unused_back_count;
  reg  [OWED_W-1:0] owed_q;
  wire              send;

  // Grant the queue's entries once the tag sweep ends, then return one
  // credit for every operation ingress takes, in the cycle after the take
  assign send = tag_init_done && ((owed_q != {OWED_W{1'b0}}) || ing_stq_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= OWED_INIT;
      slice_stq_credit <= 1'b0;
    end else begin
      owed_q <= owed_q + {{(OWED_W - 1) {1'b0}}, ing_stq_take} - {{(OWED_W - 1) {1'b0}}, send};
      slice_stq_credit <= send;
    end
  end

  // Take every operation sent; the credits keep the queue from overflowing.
  // The head sits in its own register so that ingress sees it from flops,
  // and the entries behind it wait in a FIFO.
  assign back_push = stq_valid && head_valid && !(ing_stq_take && back_empty);
  assign back_pop  = ing_stq_take && !back_empty;

  kl_lib_fifo #(
      .WIDTH(STQ_W),
      .DEPTH(BACK_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(back_push),
      .push_data(stq_flit),
      .pop(back_pop),
      .pop_data(back_head),
      .full(unused_back_full),
      .empty(back_empty),
      .count(unused_back_count)
  );

  // Refill the head from the FIFO, or from the bus when the FIFO is empty
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (!head_valid || ing_stq_take) begin
      head_valid <= !back_empty || stq_valid;
    end
  end

  always @(posedge clk) begin
    if (!head_valid || ing_stq_take) begin
      head <= !back_empty ? back_head : stq_flit;
    end
  end

  assign stq_req_valid = head_valid;
  assign stq_req_op = head[STQ_OP_LSB+:OP_W];
  assign stq_req_line = head[STQ_LINE_LSB+:LINE_W];
  assign stq_req_cls = head[STQ_CLS_LSB+:CLS_W];
  assign stq_adm_handle = head[STQ_HANDLE_LSB+:STQ_HANDLE_W];
  assign stq_adm_full = head[STQ_FULL_BIT];
  assign stq_adm_strb = head[STQ_STRB_LSB+:LINE_BYTES];
  assign stq_adm_data = head[STQ_DATA_LSB+:LINE_BITS];

endmodule

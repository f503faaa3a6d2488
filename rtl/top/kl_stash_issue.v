// Stash line operation issue

module kl_stash_issue #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] cfg_stash_class,

    // Write line offered by the write path
    input  wire         stw_cand_valid,
    input  wire [  4:0] stw_cand_slot,
    input  wire [ 37:0] stw_cand_line,
    input  wire [  2:0] stw_cand_slice,
    input  wire         stw_cand_hint,
    input  wire         stw_cand_full,
    output wire         sti_wr_take,
    input  wire [575:0] stw_line_data,

    // Line read offered by the read path
    input  wire        str_cand_valid,
    input  wire [ 4:0] str_cand_slot,
    input  wire [37:0] str_cand_line,
    input  wire [ 2:0] str_cand_slice,
    output wire        sti_rd_take,

    // Shared operation bus toward the slices
    output reg  [NUM_SLICES-1:0] stq_valid,
    output reg  [         628:0] stq_flit,
    input  wire [NUM_SLICES-1:0] slice_stq_ready
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"

  // Operation waiting for its line data
  reg                     op_valid_q;
  reg                     op_write_q;
  reg                     op_full_q;
  reg  [        OP_W-1:0] op_code_q;
  reg  [       CLS_W-1:0] op_cls_q;
  reg  [STQ_HANDLE_W-1:0] op_handle_q;
  reg  [      LINE_W-1:0] op_line_q;
  reg  [  NUM_SLICES-1:0] op_target_q;
  reg                     prefer_read_q;

  wire                    bus_free;
  wire                    op_move;
  wire                    take;
  wire [  NUM_SLICES-1:0] wr_target;
  wire [  NUM_SLICES-1:0] rd_target;

  // Free the bus register when it is empty or its slice takes the flit
  assign bus_free = !(|stq_valid) || (|(stq_valid & slice_stq_ready));
  assign op_move = op_valid_q && bus_free;

  // Alternate between reads and writes when both wait
  assign sti_wr_take = (!op_valid_q || op_move) && stw_cand_valid &&
      (!str_cand_valid || !prefer_read_q);
  assign sti_rd_take = (!op_valid_q || op_move) && str_cand_valid &&
      (!stw_cand_valid || prefer_read_q);
  assign take = sti_wr_take || sti_rd_take;

  // Decode the home slice
  generate
    if (NUM_SLICES > 1) begin : g_decode
      assign wr_target = {{(NUM_SLICES - 1) {1'b0}}, 1'b1} << stw_cand_slice[SLICE_W-1:0];
      assign rd_target = {{(NUM_SLICES - 1) {1'b0}}, 1'b1} << str_cand_slice[SLICE_W-1:0];
    end else begin : g_single
      assign wr_target = 1'b1;
      assign rd_target = 1'b1;
    end
  endgenerate

  // Take the operation while the line RAM reads its data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_write_q <= 1'b0;
      op_full_q <= 1'b0;
      op_code_q <= OP_DEV_RD;
      op_cls_q <= {CLS_W{1'b0}};
      op_handle_q <= {STQ_HANDLE_W{1'b0}};
      op_line_q <= {LINE_W{1'b0}};
      op_target_q <= {NUM_SLICES{1'b0}};
      prefer_read_q <= 1'b0;
    end else begin
      if (take) begin
        op_valid_q <= 1'b1;
        prefer_read_q <= sti_wr_take;
      end else if (op_move) begin
        op_valid_q <= 1'b0;
      end

      if (sti_wr_take) begin
        op_write_q <= 1'b1;
        op_full_q <= stw_cand_full;
        op_code_q <= stw_cand_hint ? OP_STASH_WR : OP_DEV_WR;
        op_cls_q <= stw_cand_hint ? cfg_stash_class : {CLS_W{1'b0}};
        op_handle_q <= {1'b1, stw_cand_slot};
        op_line_q <= stw_cand_line;
        op_target_q <= wr_target;
      end else if (sti_rd_take) begin
        op_write_q <= 1'b0;
        op_full_q <= 1'b0;
        op_code_q <= OP_DEV_RD;
        op_cls_q <= {CLS_W{1'b0}};
        op_handle_q <= {1'b0, str_cand_slot};
        op_line_q <= str_cand_line;
        op_target_q <= rd_target;
      end
    end
  end

  // Drive the bus from a register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stq_valid <= {NUM_SLICES{1'b0}};
    end else if (bus_free) begin
      stq_valid <= op_move ? op_target_q : {NUM_SLICES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (op_move) begin
      stq_flit[STQ_OP_LSB+:OP_W] <= op_code_q;
      stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W] <= op_handle_q;
      stq_flit[STQ_CLS_LSB+:CLS_W] <= op_cls_q;
      stq_flit[STQ_FULL_BIT] <= op_full_q;
      stq_flit[STQ_LINE_LSB+:LINE_W] <= op_line_q;
      stq_flit[STQ_STRB_LSB+:LINE_STRB_W] <= op_write_q ?
          stw_line_data[LINE_BITS+:LINE_STRB_W] : {LINE_STRB_W{1'b0}};
      stq_flit[STQ_DATA_LSB+:LINE_BITS] <= op_write_q ?
          stw_line_data[LINE_BITS-1:0] : {LINE_BITS{1'b0}};
    end
  end

  // Only a build of eight slices reads every slice bit
  wire unused_issue = ^{stw_cand_slice, str_cand_slice};

endmodule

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

    // Write line offered by the write path, with its data
    input  wire         stw_cand_valid,
    input  wire [  4:0] stw_cand_slot,
    input  wire [ 37:0] stw_cand_line,
    input  wire         stw_cand_hint,
    input  wire         stw_cand_full,
    output wire         sti_wr_take,
    input  wire [575:0] stw_line_data,

    // Line read offered by the read path
    input  wire        str_cand_valid,
    input  wire [ 4:0] str_cand_slot,
    input  wire [37:0] str_cand_line,
    output wire        sti_rd_take,

    // Shared operation bus toward the slices
    output reg  [NUM_SLICES-1:0] stq_valid,
    output reg  [         628:0] stq_flit,
    input  wire [NUM_SLICES-1:0] slice_stq_ready
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"

  reg                    prefer_read_q;
  wire                   bus_free;
  wire [MSG_SLICE_W-1:0] wr_slice;
  wire [MSG_SLICE_W-1:0] rd_slice;
  wire [ NUM_SLICES-1:0] wr_target;
  wire [ NUM_SLICES-1:0] rd_target;

  // Free the bus register when it is empty or its slice takes the flit
  assign bus_free = !(|stq_valid) || (|(stq_valid & slice_stq_ready));

  // Alternate between reads and writes when both wait
  assign sti_wr_take = bus_free && stw_cand_valid && (!str_cand_valid || !prefer_read_q);
  assign sti_rd_take = bus_free && str_cand_valid && (!stw_cand_valid || prefer_read_q);

  // Hash both candidates from their registers, off the ready path
  kl_hash #(
      .NUM_SLICES(NUM_SLICES)
  ) u_wr_hash (
      .line (stw_cand_line),
      .slice(wr_slice)
  );

  kl_hash #(
      .NUM_SLICES(NUM_SLICES)
  ) u_rd_hash (
      .line (str_cand_line),
      .slice(rd_slice)
  );

  generate
    if (NUM_SLICES > 1) begin : g_decode
      assign wr_target = {{(NUM_SLICES - 1) {1'b0}}, 1'b1} << wr_slice[SLICE_W-1:0];
      assign rd_target = {{(NUM_SLICES - 1) {1'b0}}, 1'b1} << rd_slice[SLICE_W-1:0];
    end else begin : g_single
      assign wr_target = 1'b1;
      assign rd_target = 1'b1;
    end
  endgenerate

  // Drive the bus from a register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stq_valid <= {NUM_SLICES{1'b0}};
      prefer_read_q <= 1'b0;
    end else if (bus_free) begin
      if (sti_wr_take) begin
        stq_valid <= wr_target;
        prefer_read_q <= 1'b1;
      end else if (sti_rd_take) begin
        stq_valid <= rd_target;
        prefer_read_q <= 1'b0;
      end else begin
        stq_valid <= {NUM_SLICES{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (sti_wr_take) begin
      stq_flit[STQ_OP_LSB+:OP_W] <= stw_cand_hint ? OP_STASH_WR : OP_DEV_WR;
      stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W] <= {1'b1, stw_cand_slot};
      stq_flit[STQ_CLS_LSB+:CLS_W] <= stw_cand_hint ? cfg_stash_class : {CLS_W{1'b0}};
      stq_flit[STQ_FULL_BIT] <= stw_cand_full;
      stq_flit[STQ_LINE_LSB+:LINE_W] <= stw_cand_line;
      stq_flit[STQ_STRB_LSB+:LINE_STRB_W] <= stw_line_data[LINE_BITS+:LINE_STRB_W];
      stq_flit[STQ_DATA_LSB+:LINE_BITS] <= stw_line_data[LINE_BITS-1:0];
    end else if (sti_rd_take) begin
      stq_flit[STQ_OP_LSB+:OP_W] <= OP_DEV_RD;
      stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W] <= {1'b0, str_cand_slot};
      stq_flit[STQ_CLS_LSB+:CLS_W] <= {CLS_W{1'b0}};
      stq_flit[STQ_FULL_BIT] <= 1'b0;
      stq_flit[STQ_LINE_LSB+:LINE_W] <= str_cand_line;
      stq_flit[STQ_STRB_LSB+:LINE_STRB_W] <= {LINE_STRB_W{1'b0}};
      stq_flit[STQ_DATA_LSB+:LINE_BITS] <= {LINE_BITS{1'b0}};
    end
  end

  // Only a build of eight slices reads every slice bit
  wire unused_issue = ^{wr_slice, rd_slice};

endmodule

// Stash line operation issue

module kl_stash_issue #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_stash_class,
    sti_room_next,
    stw_cand_valid,
    stw_cand_slot,
    stw_cand_line,
    stw_cand_slice,
    stw_cand_hint,
    stw_cand_full,
    sti_wr_take,
    stw_line_data,
    str_cand_valid,
    str_cand_slot,
    str_cand_line,
    str_cand_slice,
    sti_rd_take,
    stq_valid,
    stq_flit,
    slice_stq_credit
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [3:0] cfg_stash_class;

  // Slices with room for one more operation in the next cycle
  output reg [NUM_SLICES-1:0] sti_room_next;

  // Write line offered by the write path, with its data a cycle after the take
  input wire stw_cand_valid;
  input wire [STW_SLOT_W-1:0] stw_cand_slot;
  input wire [MSG_LINE_W-1:0] stw_cand_line;
  input wire [MSG_SLICE_W-1:0] stw_cand_slice;
  input wire stw_cand_hint;
  input wire stw_cand_full;
  output wire sti_wr_take;
  input wire [STASH_WORD_W-1:0] stw_line_data;

  // Line read offered by the read path
  input wire str_cand_valid;
  input wire [STR_SLOT_W-1:0] str_cand_slot;
  input wire [MSG_LINE_W-1:0] str_cand_line;
  input wire [MSG_SLICE_W-1:0] str_cand_slice;
  output wire sti_rd_take;

  // Shared operation bus toward the slices, and their credits
  output reg [NUM_SLICES-1:0] stq_valid;
  output reg [STQ_W-1:0] stq_flit;
  input wire [NUM_SLICES-1:0] slice_stq_credit;

  localparam CREDIT_W = $clog2(STQ_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_TWO = 2;

  integer                  s;

  reg                      prefer_read_q;
  reg     [  CREDIT_W-1:0] credit_q      [0:NUM_SLICES-1];
  reg     [  CREDIT_W-1:0] credit_next   [0:NUM_SLICES-1];
  reg     [NUM_SLICES-1:0] staged;

  // Operation taken in the cycle before, waiting for its RAM data
  reg                      stage_valid_q;
  reg                      stage_write_q;
  reg     [           4:0] stage_slot_q;
  reg     [          37:0] stage_line_q;
  reg     [   SLICE_W-1:0] stage_slice_q;
  reg                      stage_hint_q;
  reg                      stage_full_q;

  // Alternate between reads and writes when both wait
  assign sti_wr_take = stw_cand_valid && (!str_cand_valid || !prefer_read_q);
  assign sti_rd_take = str_cand_valid && (!stw_cand_valid || prefer_read_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_read_q <= 1'b0;
    end else if (sti_wr_take) begin
      prefer_read_q <= 1'b1;
    end else if (sti_rd_take) begin
      prefer_read_q <= 1'b0;
    end
  end

  // Count the free entries of every slice queue, using a credit as an
  // operation is staged. A slice returns its initial credits after its
  // sweep, so the counts start at zero.
  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      staged[s] = stage_valid_q && (stage_slice_q == s[SLICE_W-1:0]);
      credit_next[s] = credit_q[s] + {{(CREDIT_W - 1) {1'b0}}, slice_stq_credit[s]} -
          {{(CREDIT_W - 1) {1'b0}}, staged[s]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        credit_q[s] <= {CREDIT_W{1'b0}};
      end
    end else begin
      for (s = 0; s < NUM_SLICES; s = s + 1) begin
        credit_q[s] <= credit_next[s];
      end
    end
  end

  // Give a slice room for the next cycle while it will have two credits
  // left. One of them may go to an operation taken in that cycle, which is
  // counted only once it is staged, so the last credit of a slice stays
  // unused. The paths register the room of every slot, so that the pick
  // never waits on the count.
  always @(*) begin
    for (s = 0; s < NUM_SLICES; s = s + 1) begin
      sti_room_next[s] = credit_next[s] >= CREDIT_TWO;
    end
  end

  // Stage the taken operation while the write path reads its line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= sti_wr_take || sti_rd_take;
    end
  end

  // Load the stage in every cycle, because it is read only while valid. The
  // late pick then drives one select per bit and no hold.
  always @(posedge clk) begin
    if (sti_rd_take) begin
      stage_write_q <= 1'b0;
      stage_slot_q  <= str_cand_slot;
      stage_line_q  <= str_cand_line;
      stage_slice_q <= str_cand_slice[SLICE_W-1:0];
      stage_hint_q  <= 1'b0;
      stage_full_q  <= 1'b0;
    end else begin
      stage_write_q <= 1'b1;
      stage_slot_q  <= stw_cand_slot;
      stage_line_q  <= stw_cand_line;
      stage_slice_q <= stw_cand_slice[SLICE_W-1:0];
      stage_hint_q  <= stw_cand_hint;
      stage_full_q  <= stw_cand_full;
    end
  end

  // Drive the bus from a register; a slice takes every operation it is sent
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stq_valid <= {NUM_SLICES{1'b0}};
    end else begin
      stq_valid <= staged;
    end
  end

  always @(posedge clk) begin
    if (stage_valid_q) begin
      stq_flit[STQ_OP_LSB+:OP_W] <= !stage_write_q ? OP_DEV_RD :
          stage_hint_q ? OP_STASH_WR : OP_DEV_WR;
      stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W] <= {stage_write_q, stage_slot_q};
      stq_flit[STQ_CLS_LSB+:CLS_W] <= cfg_stash_class;
      stq_flit[STQ_FULL_BIT] <= stage_full_q;
      stq_flit[STQ_LINE_LSB+:LINE_W] <= stage_line_q;
      stq_flit[STQ_STRB_LSB+:LINE_STRB_W] <= stage_write_q ?
          stw_line_data[LINE_BITS+:LINE_STRB_W] : {LINE_STRB_W{1'b0}};
      stq_flit[STQ_DATA_LSB+:LINE_BITS] <= stage_write_q ?
          stw_line_data[LINE_BITS-1:0] : {LINE_BITS{1'b0}};
    end
  end

  // Only a build of eight slices reads every slice bit
  wire unused_issue = ^{stw_cand_slice, str_cand_slice};

endmodule

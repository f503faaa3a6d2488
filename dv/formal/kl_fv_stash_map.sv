// Stash write lines matched to their bursts

module kl_fv_stash_map #(
    parameter NUM_SLICES = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    stash_awvalid,
    input logic                    stash_awready,
    input logic [             7:0] stash_awid,
    input logic [            43:0] stash_awaddr,
    input logic [             7:0] stash_awlen,
    input logic [             1:0] stash_awburst,
    input logic                    stash_bvalid,
    input logic                    stash_bready,
    input logic [             7:0] stash_bid,
    input logic [  NUM_SLICES-1:0] stq_valid,
    input logic [           628:0] stq_flit,
    input logic [  NUM_SLICES-1:0] slice_stc_valid,
    input logic [NUM_SLICES*8-1:0] slice_stc_flit
);

  `include "kl_msg.vh"

  localparam BURSTS = 16;
  localparam [1:0] BURST_WRAP = 2'd2;

  logic [BURSTS-1:0]       entry_valid;
  logic [BURSTS-1:0][ 7:0] entry_id;
  logic [BURSTS-1:0][37:0] entry_first;
  logic [BURSTS-1:0][37:0] entry_last;
  logic [      43:0]       beat_addr;
  logic [      43:0]       span;
  logic [      43:0]       wrap_base;
  logic [      37:0]       aw_first;
  logic [      37:0]       aw_last;
  logic [OP_W-1:0]         issue_op;
  logic [      37:0]       issue_line;
  logic                    issue;
  logic                    issue_known;
  logic                    issue_sure;
  logic [       7:0]       issue_id;
  logic [BURSTS-1:0]       removed;
  logic [BURSTS-1:0]       kept;

  // Lines a burst covers, by the split rules of the specification
  assign beat_addr = {stash_awaddr[43:5], 5'd0};
  assign span      = {31'd0, stash_awlen, 5'd0} + 44'd32;
  assign wrap_base = beat_addr & ~(span - 44'd1);
  assign aw_first  = (stash_awburst == BURST_WRAP) ? wrap_base[43:6] : beat_addr[43:6];
  assign aw_last   = (stash_awburst == BURST_WRAP) ? 38'((wrap_base + span - 44'd1) >> 6)
                                                   : 38'((beat_addr + span - 44'd32) >> 6);

  // Find the ID of a write line leaving toward a slice, which always takes it
  assign issue_op   = stq_flit[STQ_OP_LSB+:OP_W];
  assign issue_line = stq_flit[STQ_LINE_LSB+:MSG_LINE_W];
  assign issue      = |stq_valid && (issue_op == OP_DEV_WR || issue_op == OP_STASH_WR);

  // A line that bursts of two IDs cover belongs to neither for certain
  always_comb begin
    issue_known = 1'b0;
    issue_sure  = 1'b1;
    issue_id    = '0;
    for (int i = BURSTS - 1; i >= 0; i--) begin
      if (entry_valid[i] && issue_line >= entry_first[i] && issue_line <= entry_last[i]) begin
        issue_known = 1'b1;
        issue_id    = entry_id[i];
      end
    end
    for (int i = 0; i < BURSTS; i++) begin
      if (entry_valid[i] && issue_line >= entry_first[i] && issue_line <= entry_last[i]
          && entry_id[i] != issue_id) begin
        issue_sure = 1'b0;
      end
    end
  end

  // Drop the oldest burst of the ID that gets its B response
  always_comb begin
    removed = '0;
    for (int i = 0; i < BURSTS; i++) begin
      if (stash_bvalid && stash_bready && entry_valid[i] && entry_id[i] == stash_bid
          && (removed == '0)) begin
        removed[i] = 1'b1;
      end
    end
    kept = entry_valid & ~removed;
  end

  // Keep the bursts in acceptance order, oldest in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      int slot;
      slot = 0;
      entry_valid <= '0;
      for (int i = 0; i < BURSTS; i++) begin
        if (kept[i]) begin
          entry_valid[slot] <= 1'b1;
          entry_id[slot]    <= entry_id[i];
          entry_first[slot] <= entry_first[i];
          entry_last[slot]  <= entry_last[i];
          slot++;
        end
      end
      if (stash_awvalid && stash_awready && slot < BURSTS) begin
        entry_valid[slot] <= 1'b1;
        entry_id[slot]    <= stash_awid;
        entry_first[slot] <= aw_first;
        entry_last[slot]  <= aw_last;
      end
    end
  end

  kl_fv_stash #(
      .NUM_SLICES(NUM_SLICES),
      .ID_W      (8)
  ) u_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .issue_handle(stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W]),
      .issue_id    (issue_id),
      .issue_known (issue_known),
      .issue_sure  (issue_sure),
      .done        (slice_stc_valid),
      .done_flit   (slice_stc_flit)
  );

endmodule

// Device and slice around the stash proof

module kl_fv_stash_env (
    input logic         clk,
    input logic         rst_n,
    input logic         slice_init_done,
    input logic         stash_awvalid,
    input logic         stash_awready,
    input logic [  7:0] stash_awid,
    input logic [ 43:0] stash_awaddr,
    input logic [  7:0] stash_awlen,
    input logic [  2:0] stash_awsize,
    input logic [  1:0] stash_awburst,
    input logic         stash_awuser,
    input logic         stash_wvalid,
    input logic         stash_wready,
    input logic [ 31:0] stash_wstrb,
    input logic         stash_arvalid,
    input logic         stq_valid,
    input logic [628:0] stq_flit,
    input logic         slice_stq_credit,
    input logic         slice_stc_valid,
    input logic [  7:0] slice_stc_flit,
    input logic         stash_ddat_valid
);

  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"

  localparam [1:0] BURST_INCR = 2'd1;

  logic             reset_done = 1'b0;
  logic             prev_init;
  logic             prev_awvalid;
  logic             prev_awready;
  logic [      7:0] prev_awid;
  logic [     43:0] prev_awaddr;
  logic [      7:0] prev_awlen;
  logic             prev_awuser;
  logic             prev_wvalid;
  logic             prev_wready;
  logic [1:0][ 7:0] next_line;
  logic [     63:0] handle_busy;
  logic [OP_W-1:0]  issue_op;
  logic             issue;
  logic [      3:0] credits_out;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_init    <= 1'b0;
      prev_awvalid <= 1'b0;
      prev_awready <= 1'b0;
      prev_wvalid  <= 1'b0;
      prev_wready  <= 1'b0;
    end else begin
      prev_init    <= slice_init_done;
      prev_awvalid <= stash_awvalid;
      prev_awready <= stash_awready;
      prev_wvalid  <= stash_wvalid;
      prev_wready  <= stash_wready;
    end
  end

  always_ff @(posedge clk) begin
    prev_awid   <= stash_awid;
    prev_awaddr <= stash_awaddr;
    prev_awlen  <= stash_awlen;
    prev_awuser <= stash_awuser;
  end

  // Finish the sweep once and stay finished
  m_init_stays :
  assume property (@(posedge clk) disable iff (!rst_n) !prev_init || slice_init_done);

  // Hold an offered transfer until it is taken
  m_aw_hold :
  assume property (@(posedge clk) disable iff (!rst_n)
      !(prev_awvalid && !prev_awready) || (stash_awvalid && stash_awid == prev_awid
      && stash_awaddr == prev_awaddr && stash_awlen == prev_awlen && stash_awuser == prev_awuser));

  m_w_hold :
  assume property (@(posedge clk) disable iff (!rst_n) !(prev_wvalid && !prev_wready) || stash_wvalid);

  // Two IDs, whole-line INCR bursts of one or two lines, the ID in line bit 8 and
  // the lines of each ID in a row
  m_aw_shape :
  assume property (@(posedge clk)
      !stash_awvalid || (stash_awid[7:1] == '0 && stash_awsize == 3'd5 && stash_awburst == BURST_INCR
      && (stash_awlen == 8'd1 || stash_awlen == 8'd3) && stash_awaddr[5:0] == '0
      && stash_awaddr[43:15] == '0 && stash_awaddr[14] == stash_awid[0]
      && stash_awaddr[13:6] == next_line[stash_awid[0]]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_line <= '0;
    end else if (stash_awvalid && stash_awready) begin
      next_line[stash_awid[0]] <= next_line[stash_awid[0]] + (stash_awlen == 8'd3 ? 8'd2 : 8'd1);
    end
  end

  m_w_full :
  assume property (@(posedge clk) stash_wstrb == '1);

  // No reads and no read data
  m_no_reads :
  assume property (@(posedge clk) !stash_arvalid && !stash_ddat_valid);

  // Grant a credit per free queue entry after the sweep, with the queue
  // draining at any pace
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credits_out <= '0;
    else credits_out <= credits_out + 4'(slice_stq_credit) - 4'(stq_valid);
  end

  m_credit_room :
  assume property (@(posedge clk)
      !slice_stq_credit || (rst_n && slice_init_done && credits_out < 4'(STQ_DEPTH)));

  // Complete only a write that is in the slice
  assign issue_op = stq_flit[STQ_OP_LSB+:OP_W];
  assign issue = stq_valid && (issue_op == OP_DEV_WR || issue_op == OP_STASH_WR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handle_busy <= '0;
    end else begin
      if (slice_stc_valid) handle_busy[slice_stc_flit[5:0]] <= 1'b0;
      if (issue) handle_busy[stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W]] <= 1'b1;
    end
  end

  // Reach a second line of one ID in the slice
  logic [1:0] id_issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) id_issued <= '0;
    else if (issue) id_issued[stq_flit[STQ_LINE_LSB+8]] <= 1'b1;
  end

  c_second_line :
  cover property (@(posedge clk) disable iff (!rst_n) issue && id_issued[stq_flit[STQ_LINE_LSB+8]]);

  m_done_known :
  assume property (@(posedge clk)
      !slice_stc_valid || (rst_n && handle_busy[slice_stc_flit[5:0]] && slice_stc_flit[7:6] != 2'b01
      && slice_stc_flit[7:6] != 2'b11));

endmodule

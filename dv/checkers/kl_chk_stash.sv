// Stash unit checker

module kl_chk_stash #(
    parameter NUM_SLICES = 8
) (
    clk,
    rst_n,
    cfg_stash_class,
    stash_open,
    stash_awvalid,
    stash_awready,
    stash_awid,
    stash_awaddr,
    stash_awlen,
    stash_awsize,
    stash_awburst,
    stash_awuser,
    stash_wvalid,
    stash_wready,
    stash_wdata,
    stash_wstrb,
    stash_wlast,
    stash_w_final,
    stash_bvalid,
    stash_bready,
    stash_bid,
    stash_bresp,
    stash_arvalid,
    stash_arready,
    stash_arid,
    stash_araddr,
    stash_arlen,
    stash_arsize,
    stash_arburst,
    stash_rvalid,
    stash_rready,
    stash_rid,
    stash_rdata,
    stash_rresp,
    stash_rlast,
    stq_valid,
    stq_flit,
    slice_stq_credit,
    slice_stc_valid,
    slice_stc_flit,
    stash_ddat_valid,
    stash_ddat_flit,
    stash_ddat_credit
);

  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [3:0] cfg_stash_class;
  input logic stash_open;
  input logic stash_awvalid;
  input logic stash_awready;
  input logic [7:0] stash_awid;
  input logic [43:0] stash_awaddr;
  input logic [7:0] stash_awlen;
  input logic [2:0] stash_awsize;
  input logic [1:0] stash_awburst;
  input logic stash_awuser;
  input logic stash_wvalid;
  input logic stash_wready;
  input logic [255:0] stash_wdata;
  input logic [31:0] stash_wstrb;
  input logic stash_wlast;
  input logic stash_w_final;
  input logic stash_bvalid;
  input logic stash_bready;
  input logic [7:0] stash_bid;
  input logic [1:0] stash_bresp;
  input logic stash_arvalid;
  input logic stash_arready;
  input logic [7:0] stash_arid;
  input logic [43:0] stash_araddr;
  input logic [7:0] stash_arlen;
  input logic [2:0] stash_arsize;
  input logic [1:0] stash_arburst;
  input logic stash_rvalid;
  input logic stash_rready;
  input logic [7:0] stash_rid;
  input logic [255:0] stash_rdata;
  input logic [1:0] stash_rresp;
  input logic stash_rlast;
  input logic [NUM_SLICES-1:0] stq_valid;
  input logic [STQ_W-1:0] stq_flit;
  input logic [NUM_SLICES-1:0] slice_stq_credit;
  input logic [NUM_SLICES-1:0] slice_stc_valid;
  input logic [NUM_SLICES*STC_W-1:0] slice_stc_flit;
  input logic stash_ddat_valid;
  input logic [DDAT_W-1:0] stash_ddat_flit;
  input logic stash_ddat_credit;

  localparam SLICE_BITS = $clog2(NUM_SLICES);

  logic                  stq_take;
  logic [           5:0] stq_handle;
  logic [          37:0] stq_line;
  logic [           3:0] stq_op;
  logic [          63:0] wr_busy_q;
  logic [          31:0] rd_busy_q;
  logic [          31:0] rd_half_q;
  logic [          63:0] wr_done;
  logic [          63:0] wr_done_err;
  logic [           5:0] credit_q;
  logic [NUM_SLICES-1:0] home;
  int                    queue_credits[NUM_SLICES];

  assign stq_take = |stq_valid;
  assign stq_handle = stq_flit[STQ_HANDLE_LSB+:STQ_HANDLE_W];
  assign stq_line = stq_flit[STQ_LINE_LSB+:MSG_LINE_W];
  assign stq_op = stq_flit[STQ_OP_LSB+:OP_W];

  // Home slice of the offered line, folded as the specification words it
  always_comb begin
    logic [2:0] fold;
    fold = '0;
    if (SLICE_BITS > 0) begin
      for (int pos = 0; pos < 38; pos += SLICE_BITS) begin
        fold ^= 3'(stq_line >> pos) & 3'((1 << SLICE_BITS) - 1);
      end
    end
    home = NUM_SLICES'(1) << fold;
  end

  // Decode completions of every slice
  always_comb begin
    wr_done = '0;
    wr_done_err = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_stc_valid[s]) begin
        if (wr_done[slice_stc_flit[s*8+:6]]) wr_done_err[slice_stc_flit[s*8+:6]] = 1'b1;
        wr_done[slice_stc_flit[s*8+:6]] = 1'b1;
      end
    end
  end

  // Track handles in the slices and beat credits toward the switch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q <= '0;
      rd_busy_q <= '0;
      rd_half_q <= '0;
      credit_q  <= '0;
    end else begin
      wr_busy_q <= (wr_busy_q & ~wr_done) |
          ((stq_take && stq_op != OP_DEV_RD) ? (64'd1 << stq_handle) : 64'd0);
      if (stq_take && stq_op == OP_DEV_RD) rd_busy_q[stq_handle[4:0]] <= 1'b1;
      if (stash_ddat_valid) begin
        if (stash_ddat_flit[DDAT_BEAT_BIT]) begin
          rd_busy_q[stash_ddat_flit[DDAT_RID_LSB+:5]] <= 1'b0;
          rd_half_q[stash_ddat_flit[DDAT_RID_LSB+:5]] <= 1'b0;
        end else begin
          rd_half_q[stash_ddat_flit[DDAT_RID_LSB+:5]] <= 1'b1;
        end
      end
      credit_q <= credit_q + 6'(stash_ddat_credit) - 6'(stash_ddat_valid);
    end
  end

  // Count the queue credits each slice has granted and not yet had used
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) queue_credits[s] <= 0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        queue_credits[s] <= queue_credits[s] + int'(slice_stq_credit[s]) - int'(stq_valid[s]);
      end
    end
  end

  // Open the port only after the sweep
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stash_awready || stash_wready || stash_arready) |-> stash_open)
  else $error("kl_chk_stash: port ready before initialization in %m");

  // Hold AXI transfers until taken, with stable payloads
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stash_awvalid && !stash_awready) |=> (stash_awvalid && $stable(
      {stash_awid, stash_awaddr, stash_awlen, stash_awsize, stash_awburst, stash_awuser}
  )))
  else $error("kl_chk_stash: AW dropped or changed before AWREADY in %m");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stash_wvalid && !stash_wready) |=> (stash_wvalid && $stable(
      {stash_wdata, stash_wstrb, stash_wlast}
  )))
  else $error("kl_chk_stash: W dropped or changed before WREADY in %m");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stash_arvalid && !stash_arready) |=> (stash_arvalid && $stable(
      {stash_arid, stash_araddr, stash_arlen, stash_arsize, stash_arburst}
  )))
  else $error("kl_chk_stash: AR dropped or changed before ARREADY in %m");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stash_bvalid && !stash_bready) |=> (stash_bvalid && $stable(
      {stash_bid, stash_bresp}
  )))
  else $error("kl_chk_stash: B dropped or changed before BREADY in %m");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stash_rvalid && !stash_rready) |=> (stash_rvalid && $stable(
      {stash_rid, stash_rdata, stash_rresp, stash_rlast}
  )))
  else $error("kl_chk_stash: R dropped or changed before RREADY in %m");

  a_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stash_bvalid |-> !stash_bresp[0]) and (stash_rvalid |-> !stash_rresp[0]))
  else $error("kl_chk_stash: EXOKAY or DECERR answered in %m");

  // WLAST on exactly the beat that ends the burst by its AWLEN
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stash_wvalid && stash_wready) |-> (stash_wlast == stash_w_final))
  else $error("kl_chk_stash: WLAST disagrees with AWLEN in %m");

  // Send a line operation to its home slice only, on a credit of that slice
  a_stq_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stq_valid))
  else $error("kl_chk_stash: line operation offered to several slices in %m");

  a_stq_home :
  assert property (@(posedge clk) disable iff (!rst_n) (|stq_valid) |-> (stq_valid == home))
  else $error("kl_chk_stash: line operation offered away from its home slice in %m");

  generate
    for (genvar g = 0; g < NUM_SLICES; g++) begin : g_queue
      a_stq_credit :
      assert property (@(posedge clk) disable iff (!rst_n) stq_valid[g] |-> (queue_credits[g] > 0))
      else $error("kl_chk_stash: line operation sent to slice %0d without a credit in %m", g);

      a_stq_credit_bound :
      assert property (@(posedge clk) disable iff (!rst_n) queue_credits[g] <= STQ_DEPTH)
      else $error("kl_chk_stash: slice %0d granted more credits than its queue holds in %m", g);
    end
  endgenerate

  // Reads use low handles, writes high ones, and no handle is reused early
  a_stq_handle_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|stq_valid) |-> ((stq_op == OP_DEV_RD) == (stq_handle < STQ_RD_HANDLES)))
  else $error("kl_chk_stash: handle %0d on opcode %0d in %m", stq_handle, stq_op);

  // Every line operation carries the stash class of the cycle it was staged in
  a_stq_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|stq_valid) |-> (stq_flit[STQ_CLS_LSB+:MSG_CLS_W] == $past(cfg_stash_class)))
  else $error("kl_chk_stash: class %0d on opcode %0d, stash class was %0d in %m",
              stq_flit[STQ_CLS_LSB+:MSG_CLS_W], stq_op, $past(cfg_stash_class));

  a_stq_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|stq_valid) |-> (stq_op inside {OP_DEV_RD, OP_DEV_WR, OP_STASH_WR}))
  else $error("kl_chk_stash: opcode %0d on the stash bus in %m", stq_op);

  a_stq_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stq_take && stq_op != OP_DEV_RD) |-> !wr_busy_q[stq_handle])
  else $error("kl_chk_stash: write handle %0d issued twice in %m", stq_handle);

  a_stq_read_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stq_take && stq_op == OP_DEV_RD) |-> !rd_busy_q[stq_handle[4:0]])
  else $error("kl_chk_stash: read handle %0d issued twice in %m", stq_handle);

  // Completions name one outstanding write each
  a_stc_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_done & ~wr_busy_q) == '0)
  else $error("kl_chk_stash: completion of a handle with no write in the slices in %m");

  a_stc_single :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_err == '0)
  else $error("kl_chk_stash: one handle completed by two slices in %m");

  // Read beats come for issued reads, beat 0 first, within the credits given
  a_ddat_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_ddat_valid |-> rd_busy_q[stash_ddat_flit[DDAT_RID_LSB+:5]])
  else $error("kl_chk_stash: read data for a handle with no read in the slices in %m");

  a_ddat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_ddat_valid |-> (stash_ddat_flit[DDAT_BEAT_BIT] ==
                            rd_half_q[stash_ddat_flit[DDAT_RID_LSB+:5]]))
  else $error("kl_chk_stash: read beats out of order in %m");

  a_ddat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) stash_ddat_valid |-> (credit_q != '0))
  else $error("kl_chk_stash: read beat sent without a credit in %m");

endmodule

bind kl_stash kl_chk_stash #(
    .NUM_SLICES(NUM_SLICES)
) u_chk_stash (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_stash_class  (cfg_stash_class),
    .stash_open       (stash_open_q),
    .stash_awvalid    (stash_awvalid),
    .stash_awready    (stash_awready),
    .stash_awid       (stash_awid),
    .stash_awaddr     (stash_awaddr),
    .stash_awlen      (stash_awlen),
    .stash_awsize     (stash_awsize),
    .stash_awburst    (stash_awburst),
    .stash_awuser     (stash_awuser),
    .stash_wvalid     (stash_wvalid),
    .stash_wready     (stash_wready),
    .stash_wdata      (stash_wdata),
    .stash_wstrb      (stash_wstrb),
    .stash_wlast      (stash_wlast),
    .stash_w_final    (u_wr.w_last),
    .stash_bvalid     (stash_bvalid),
    .stash_bready     (stash_bready),
    .stash_bid        (stash_bid),
    .stash_bresp      (stash_bresp),
    .stash_arvalid    (stash_arvalid),
    .stash_arready    (stash_arready),
    .stash_arid       (stash_arid),
    .stash_araddr     (stash_araddr),
    .stash_arlen      (stash_arlen),
    .stash_arsize     (stash_arsize),
    .stash_arburst    (stash_arburst),
    .stash_rvalid     (stash_rvalid),
    .stash_rready     (stash_rready),
    .stash_rid        (stash_rid),
    .stash_rdata      (stash_rdata),
    .stash_rresp      (stash_rresp),
    .stash_rlast      (stash_rlast),
    .stq_valid        (stq_valid),
    .stq_flit         (stq_flit),
    .slice_stq_credit (slice_stq_credit),
    .slice_stc_valid  (slice_stc_valid),
    .slice_stc_flit   (slice_stc_flit),
    .stash_ddat_valid (stash_ddat_valid),
    .stash_ddat_flit  (stash_ddat_flit),
    .stash_ddat_credit(stash_ddat_credit)
);

// Head registers of a stash burst queue

module kl_chk_stash_head #(
    parameter FIELD_W = 8,
    parameter ADDR_W  = 39
) (
    input logic               clk,
    input logic               rst_n,
    input logic               head_valid,
    input logic [FIELD_W-1:0] head_fields,
    input logic [ ADDR_W-1:0] head_addr,
    input logic               body_empty,
    input logic               step,
    input logic               pop
);

  // Keep the oldest burst in the head registers
  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !body_empty |-> head_valid)
  else $error("kl_chk_stash_head: burst queued behind an empty head in %m");

  // Hold the head burst until it is popped, and its beat address until it
  // steps
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid && !pop) |=> (head_valid && $stable(head_fields)))
  else $error("kl_chk_stash_head: head burst dropped or changed before its pop in %m");

  a_head_addr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid && !step) |=> $stable(head_addr))
  else $error("kl_chk_stash_head: beat address changed without a step in %m");

endmodule

bind kl_stash_rd kl_chk_stash_head #(
    .FIELD_W(AXI_ID_W + AXI_LEN_W + 2),
    .ADDR_W (BEAT_ADDR_W)
) u_chk_stash_head (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_valid (rq_head_valid_q),
    .head_fields({rq_id, rq_len, rq_wrap, rq_refused}),
    .head_addr  (split_addr_q),
    .body_empty (rq_body_empty),
    .step       (split_go),
    .pop        (rq_pop)
);

bind kl_stash_wr kl_chk_stash_head #(
    .FIELD_W(STW_BURST_W + AXI_ID_W + AXI_LEN_W + 3),
    .ADDR_W (BEAT_ADDR_W)
) u_chk_stash_head (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_valid (wq_head_valid_q),
    .head_fields({wq_burst, wq_id, wq_len, wq_wrap, wq_hint, wq_refused}),
    .head_addr  (w_beat_addr_q),
    .body_empty (wq_body_empty),
    .step       (w_fire),
    .pop        (wq_pop)
);

// Memory master checker

module kl_chk_axim #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         mem_arvalid,
    input logic         mem_arready,
    input logic [  5:0] mem_arid,
    input logic [ 43:0] mem_araddr,
    input logic [  7:0] mem_arlen,
    input logic [  2:0] mem_arsize,
    input logic [  1:0] mem_arburst,
    input logic         mem_rvalid,
    input logic         mem_rready,
    input logic [  5:0] mem_rid,
    input logic         mem_rlast,
    input logic         mem_awvalid,
    input logic         mem_awready,
    input logic [  5:0] mem_awid,
    input logic [ 43:0] mem_awaddr,
    input logic [  7:0] mem_awlen,
    input logic [  2:0] mem_awsize,
    input logic [  1:0] mem_awburst,
    input logic         mem_wvalid,
    input logic         mem_wready,
    input logic [255:0] mem_wdata,
    input logic         mem_wlast,
    input logic         mem_bready,
    input logic         axim_r_valid,
    input logic         axim_r_beat
);

  // Keep the history the properties look back on
  reg         rst_seen_q;
  reg         ar_wait_q;
  reg [ 49:0] ar_payload_q;
  reg         aw_wait_q;
  reg [ 49:0] aw_payload_q;
  reg         w_wait_q;
  reg [256:0] w_payload_q;
  reg         w_beat_q;
  reg         r_mid_q;
  reg [  5:0] r_id_q;
  reg         r_beat0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_seen_q <= 1'b0;
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
      w_beat_q <= 1'b0;
      r_mid_q <= 1'b0;
      r_id_q <= 6'd0;
      r_beat0_q <= 1'b0;
      ar_payload_q <= 50'd0;
      aw_payload_q <= 50'd0;
      w_payload_q <= 257'd0;
    end else begin
      rst_seen_q <= 1'b1;
      ar_wait_q <= mem_arvalid && !mem_arready;
      ar_payload_q <= {mem_arid, mem_araddr};
      aw_wait_q <= mem_awvalid && !mem_awready;
      aw_payload_q <= {mem_awid, mem_awaddr};
      w_wait_q <= mem_wvalid && !mem_wready;
      w_payload_q <= {mem_wlast, mem_wdata};
      if (mem_wvalid && mem_wready) w_beat_q <= !w_beat_q;
      if (mem_rvalid && mem_rready) begin
        r_mid_q <= !mem_rlast;
        r_id_q  <= mem_rid;
      end
      if (axim_r_valid) r_beat0_q <= !axim_r_beat;
    end
  end

  // Hold every request until it is taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_wait_q |-> (mem_arvalid && {mem_arid, mem_araddr} == ar_payload_q))
  else $error("kl_chk_axim: read address dropped or changed while waiting in %m");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_wait_q |-> (mem_awvalid && {mem_awid, mem_awaddr} == aw_payload_q))
  else $error("kl_chk_axim: write address dropped or changed while waiting in %m");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_wait_q |-> (mem_wvalid && {mem_wlast, mem_wdata} == w_payload_q))
  else $error("kl_chk_axim: write data dropped or changed while waiting in %m");

  // Send only aligned two-beat INCR bursts of 32-byte beats
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_arvalid |-> (mem_arlen == 8'd1 && mem_arsize == 3'd5 && mem_arburst == 2'd1 &&
      mem_araddr[5:0] == 6'd0))
  else $error("kl_chk_axim: read burst of the wrong shape in %m");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_awvalid |-> (mem_awlen == 8'd1 && mem_awsize == 3'd5 && mem_awburst == 2'd1 &&
      mem_awaddr[5:0] == 6'd0))
  else $error("kl_chk_axim: write burst of the wrong shape in %m");

  a_wlast_second :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wvalid |-> (mem_wlast == w_beat_q))
  else $error("kl_chk_axim: WLAST not on the second beat in %m");

  // Accept every read beat and write response once out of reset
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_seen_q |-> (mem_rready && mem_bready))
  else $error("kl_chk_axim: RREADY or BREADY low after reset in %m");

  // Memory must not interleave read bursts
  a_r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_rvalid && r_mid_q) |-> (mem_rid == r_id_q))
  else $error("kl_chk_axim: memory interleaved read bursts in %m");

  a_r_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) (axim_r_valid && axim_r_beat) |-> r_beat0_q)
  else $error("kl_chk_axim: read beat 1 without beat 0 in %m");

endmodule

bind kl_axim kl_chk_axim #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_axim (
    .clk         (clk),
    .rst_n       (rst_n),
    .mem_arvalid (mem_arvalid),
    .mem_arready (mem_arready),
    .mem_arid    (mem_arid),
    .mem_araddr  (mem_araddr),
    .mem_arlen   (mem_arlen),
    .mem_arsize  (mem_arsize),
    .mem_arburst (mem_arburst),
    .mem_rvalid  (mem_rvalid),
    .mem_rready  (mem_rready),
    .mem_rid     (mem_rid),
    .mem_rlast   (mem_rlast),
    .mem_awvalid (mem_awvalid),
    .mem_awready (mem_awready),
    .mem_awid    (mem_awid),
    .mem_awaddr  (mem_awaddr),
    .mem_awlen   (mem_awlen),
    .mem_awsize  (mem_awsize),
    .mem_awburst (mem_awburst),
    .mem_wvalid  (mem_wvalid),
    .mem_wready  (mem_wready),
    .mem_wdata   (mem_wdata),
    .mem_wlast   (mem_wlast),
    .mem_bready  (mem_bready),
    .axim_r_valid(axim_r_valid),
    .axim_r_beat (axim_r_beat)
);

// Memory master

module kl_axim #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_slice_id,
    trk_ar_valid,
    trk_ar_id,
    trk_ar_line,
    axim_ar_ready,
    axim_r_valid,
    axim_r_id,
    axim_r_beat,
    axim_r_data,
    axim_r_err,
    axim_r_resp,
    evb_aw_valid,
    evb_aw_idx,
    evb_aw_line,
    axim_aw_ready,
    evb_w_valid,
    evb_w_data,
    evb_w_strb,
    evb_w_last,
    axim_w_ready,
    axim_b_valid,
    axim_b_id,
    axim_b_err,
    axim_b_resp,
    mem_arvalid,
    mem_arready,
    mem_arid,
    mem_araddr,
    mem_arlen,
    mem_arsize,
    mem_arburst,
    mem_rvalid,
    mem_rready,
    mem_rid,
    mem_rdata,
    mem_rresp,
    mem_rlast,
    mem_awvalid,
    mem_awready,
    mem_awid,
    mem_awaddr,
    mem_awlen,
    mem_awsize,
    mem_awburst,
    mem_wvalid,
    mem_wready,
    mem_wdata,
    mem_wstrb,
    mem_wlast,
    mem_bvalid,
    mem_bready,
    mem_bid,
    mem_bresp
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  localparam AXI_ID_W = 6;
  localparam [7:0] AXI_LEN_LINE = 8'd1;
  localparam [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'd1;
  localparam [1:0] AXI_RESP_OKAY = 2'd0;
  localparam AR_W = TRK_W + LINE_W;
  localparam AW_W = EVB_W + LINE_W;
  localparam W_W = 1 + BEAT_BYTES + BEAT_BITS;

  input wire clk;
  input wire rst_n;
  input wire [2:0] cfg_slice_id;

  // Reads from the trackers
  input wire trk_ar_valid;
  input wire [TRK_W-1:0] trk_ar_id;
  input wire [LINE_W-1:0] trk_ar_line;
  output wire axim_ar_ready;
  output reg axim_r_valid;
  output reg [TRK_W-1:0] axim_r_id;
  output reg axim_r_beat;
  output reg [BEAT_BITS-1:0] axim_r_data;
  output reg axim_r_err;
  output reg [1:0] axim_r_resp;

  // Writes from the eviction buffer
  input wire evb_aw_valid;
  input wire [EVB_W-1:0] evb_aw_idx;
  input wire [LINE_W-1:0] evb_aw_line;
  output wire axim_aw_ready;
  input wire evb_w_valid;
  input wire [BEAT_BITS-1:0] evb_w_data;
  input wire [BEAT_BYTES-1:0] evb_w_strb;
  input wire evb_w_last;
  output wire axim_w_ready;
  output reg axim_b_valid;
  output reg [EVB_W-1:0] axim_b_id;
  output reg axim_b_err;
  output reg [1:0] axim_b_resp;

  // AXI4 master
  output wire mem_arvalid;
  input wire mem_arready;
  output wire [AXI_ID_W-1:0] mem_arid;
  output wire [ADDR_W-1:0] mem_araddr;
  output wire [7:0] mem_arlen;
  output wire [2:0] mem_arsize;
  output wire [1:0] mem_arburst;
  input wire mem_rvalid;
  output wire mem_rready;
  input wire [AXI_ID_W-1:0] mem_rid;
  input wire [BEAT_BITS-1:0] mem_rdata;
  input wire [1:0] mem_rresp;
  input wire mem_rlast;
  output wire mem_awvalid;
  input wire mem_awready;
  output wire [AXI_ID_W-1:0] mem_awid;
  output wire [ADDR_W-1:0] mem_awaddr;
  output wire [7:0] mem_awlen;
  output wire [2:0] mem_awsize;
  output wire [1:0] mem_awburst;
  output wire mem_wvalid;
  input wire mem_wready;
  output wire [BEAT_BITS-1:0] mem_wdata;
  output wire [BEAT_BYTES-1:0] mem_wstrb;
  output wire mem_wlast;
  input wire mem_bvalid;
  output wire mem_bready;
  input wire [AXI_ID_W-1:0] mem_bid;
  input wire [1:0] mem_bresp;

  reg             resp_ready_q;
  reg             r_beat_q;
  wire            ar_full;
  wire            ar_empty;
  wire [AR_W-1:0] ar_head;
  wire            aw_full;
  wire            aw_empty;
  wire [AW_W-1:0] aw_head;
  wire            w_full;
  wire            w_empty;
  wire [ W_W-1:0] w_head;
  wire [     1:0] unused_ar_count;
  wire [     1:0] unused_aw_count;
  wire [     1:0] unused_w_count;
  wire            unused_inputs;

  // Register each request channel behind a two-entry skid
  kl_lib_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (trk_ar_valid && !ar_full),
      .push_data({trk_ar_id, trk_ar_line}),
      .pop      (mem_arvalid && mem_arready),
      .pop_data (ar_head),
      .full     (ar_full),
      .empty    (ar_empty),
      .count    (unused_ar_count)
  );

  assign axim_ar_ready = !ar_full;
  assign mem_arvalid = !ar_empty;
  assign mem_arid = ar_head[LINE_W+:TRK_W];
  assign mem_araddr = {ar_head[LINE_W-1:0], {LINE_OFFSET_W{1'b0}}};
  assign mem_arlen = AXI_LEN_LINE;
  assign mem_arsize = AXI_SIZE_BEAT;
  assign mem_arburst = AXI_BURST_INCR;

  kl_lib_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (evb_aw_valid && !aw_full),
      .push_data({evb_aw_idx, evb_aw_line}),
      .pop      (mem_awvalid && mem_awready),
      .pop_data (aw_head),
      .full     (aw_full),
      .empty    (aw_empty),
      .count    (unused_aw_count)
  );

  assign axim_aw_ready = !aw_full;
  assign mem_awvalid = !aw_empty;
  assign mem_awid = aw_head[LINE_W+:EVB_W];
  assign mem_awaddr = {aw_head[LINE_W-1:0], {LINE_OFFSET_W{1'b0}}};
  assign mem_awlen = AXI_LEN_LINE;
  assign mem_awsize = AXI_SIZE_BEAT;
  assign mem_awburst = AXI_BURST_INCR;

  kl_lib_fifo #(
      .WIDTH(W_W),
      .DEPTH(2)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (evb_w_valid && !w_full),
      .push_data({evb_w_last, evb_w_strb, evb_w_data}),
      .pop      (mem_wvalid && mem_wready),
      .pop_data (w_head),
      .full     (w_full),
      .empty    (w_empty),
      .count    (unused_w_count)
  );

  assign axim_w_ready = !w_full;
  assign mem_wvalid = !w_empty;
  assign mem_wdata = w_head[BEAT_BITS-1:0];
  assign mem_wstrb = w_head[BEAT_BITS+:BEAT_BYTES];
  assign mem_wlast = w_head[W_W-1];

  // Accept every read beat and write response once out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_ready_q <= 1'b0;
    end else begin
      resp_ready_q <= 1'b1;
    end
  end

  assign mem_rready = resp_ready_q;
  assign mem_bready = resp_ready_q;

  // Number the read beats of each burst, as memory never interleaves bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat_q <= 1'b0;
      axim_r_valid <= 1'b0;
      axim_r_beat <= 1'b0;
    end else begin
      axim_r_valid <= mem_rvalid && resp_ready_q;
      if (mem_rvalid && resp_ready_q) begin
        r_beat_q <= mem_rlast ? 1'b0 : !r_beat_q;
        axim_r_beat <= r_beat_q;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_rvalid && resp_ready_q) begin
      axim_r_id   <= mem_rid;
      axim_r_data <= mem_rdata;
      axim_r_err  <= (mem_rresp != AXI_RESP_OKAY);
      axim_r_resp <= mem_rresp;
    end
  end

  // Register write responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axim_b_valid <= 1'b0;
    end else begin
      axim_b_valid <= mem_bvalid && resp_ready_q;
    end
  end

  always @(posedge clk) begin
    if (mem_bvalid && resp_ready_q) begin
      axim_b_id   <= mem_bid;
      axim_b_err  <= (mem_bresp != AXI_RESP_OKAY);
      axim_b_resp <= mem_bresp;
    end
  end

  assign unused_inputs = ^cfg_slice_id;

endmodule

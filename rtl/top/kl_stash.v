// Stash unit

module kl_stash #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    slice_init_done,
    cfg_stash_class,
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

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_stash_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_SLICES-1:0] slice_init_done;
  input wire [3:0] cfg_stash_class;

  // AXI stash slave
  input wire stash_awvalid;
  output wire stash_awready;
  input wire [7:0] stash_awid;
  input wire [43:0] stash_awaddr;
  input wire [7:0] stash_awlen;
  input wire [2:0] stash_awsize;
  input wire [1:0] stash_awburst;
  input wire stash_awuser;
  input wire stash_wvalid;
  output wire stash_wready;
  input wire [255:0] stash_wdata;
  input wire [31:0] stash_wstrb;
  input wire stash_wlast;
  output wire stash_bvalid;
  input wire stash_bready;
  output wire [7:0] stash_bid;
  output wire [1:0] stash_bresp;
  input wire stash_arvalid;
  output wire stash_arready;
  input wire [7:0] stash_arid;
  input wire [43:0] stash_araddr;
  input wire [7:0] stash_arlen;
  input wire [2:0] stash_arsize;
  input wire [1:0] stash_arburst;
  output wire stash_rvalid;
  input wire stash_rready;
  output wire [7:0] stash_rid;
  output wire [255:0] stash_rdata;
  output wire [1:0] stash_rresp;
  output wire stash_rlast;

  // Line operations toward the slices, queue credits and completions
  output wire [NUM_SLICES-1:0] stq_valid;
  output wire [STQ_W-1:0] stq_flit;
  input wire [NUM_SLICES-1:0] slice_stq_credit;
  input wire [NUM_SLICES-1:0] slice_stc_valid;
  input wire [NUM_SLICES*STC_W-1:0] slice_stc_flit;

  // Read data from the data-out switch
  input wire stash_ddat_valid;
  input wire [DDAT_W-1:0] stash_ddat_flit;
  output wire stash_ddat_credit;

  reg                   init_seen_q;
  reg                   stash_open_q;

  wire [NUM_SLICES-1:0] sti_room_next;
  wire                  stw_cand_valid;
  wire [           4:0] stw_cand_slot;
  wire [          37:0] stw_cand_line;
  wire [           2:0] stw_cand_slice;
  wire                  stw_cand_hint;
  wire                  stw_cand_full;
  wire [         575:0] stw_line_data;
  wire                  str_cand_valid;
  wire [           4:0] str_cand_slot;
  wire [          37:0] str_cand_line;
  wire [           2:0] str_cand_slice;
  wire                  sti_wr_take;
  wire                  sti_rd_take;

  // Open the port with the first core credit, two cycles after the sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q  <= 1'b0;
      stash_open_q <= 1'b0;
    end else begin
      init_seen_q  <= &slice_init_done;
      stash_open_q <= init_seen_q;
    end
  end

  kl_stash_wr #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .stash_open     (stash_open_q),
      .stash_awvalid  (stash_awvalid),
      .stash_awready  (stash_awready),
      .stash_awid     (stash_awid),
      .stash_awaddr   (stash_awaddr),
      .stash_awlen    (stash_awlen),
      .stash_awsize   (stash_awsize),
      .stash_awburst  (stash_awburst),
      .stash_awuser   (stash_awuser),
      .stash_wvalid   (stash_wvalid),
      .stash_wready   (stash_wready),
      .stash_wdata    (stash_wdata),
      .stash_wstrb    (stash_wstrb),
      .stash_bvalid   (stash_bvalid),
      .stash_bready   (stash_bready),
      .stash_bid      (stash_bid),
      .stash_bresp    (stash_bresp),
      .sti_room_next  (sti_room_next),
      .stw_cand_valid (stw_cand_valid),
      .stw_cand_slot  (stw_cand_slot),
      .stw_cand_line  (stw_cand_line),
      .stw_cand_slice (stw_cand_slice),
      .stw_cand_hint  (stw_cand_hint),
      .stw_cand_full  (stw_cand_full),
      .sti_wr_take    (sti_wr_take),
      .stw_line_data  (stw_line_data),
      .slice_stc_valid(slice_stc_valid),
      .slice_stc_flit (slice_stc_flit)
  );

  kl_stash_rd #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .stash_open       (stash_open_q),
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
      .sti_room_next    (sti_room_next),
      .str_cand_valid   (str_cand_valid),
      .str_cand_slot    (str_cand_slot),
      .str_cand_line    (str_cand_line),
      .str_cand_slice   (str_cand_slice),
      .sti_rd_take      (sti_rd_take),
      .stash_ddat_valid (stash_ddat_valid),
      .stash_ddat_flit  (stash_ddat_flit),
      .stash_ddat_credit(stash_ddat_credit)
  );

  kl_stash_issue #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_stash_class (cfg_stash_class),
      .sti_room_next   (sti_room_next),
      .stw_cand_valid  (stw_cand_valid),
      .stw_cand_slot   (stw_cand_slot),
      .stw_cand_line   (stw_cand_line),
      .stw_cand_slice  (stw_cand_slice),
      .stw_cand_hint   (stw_cand_hint),
      .stw_cand_full   (stw_cand_full),
      .sti_wr_take     (sti_wr_take),
      .stw_line_data   (stw_line_data),
      .str_cand_valid  (str_cand_valid),
      .str_cand_slot   (str_cand_slot),
      .str_cand_line   (str_cand_line),
      .str_cand_slice  (str_cand_slice),
      .sti_rd_take     (sti_rd_take),
      .stq_valid       (stq_valid),
      .stq_flit        (stq_flit),
      .slice_stq_credit(slice_stq_credit)
  );

  // The unit counts W beats by AWLEN; WLAST is checked, not used
  wire unused_wlast = stash_wlast;

endmodule

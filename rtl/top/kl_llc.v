// Kithara-LLC top level

module kl_llc #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    core_req_valid,
    core_req_flit,
    core_req_credit,
    core_ursp_valid,
    core_ursp_flit,
    core_ursp_credit,
    core_udat_valid,
    core_udat_flit,
    core_udat_credit,
    core_snp_valid,
    core_snp_flit,
    core_snp_credit,
    core_drsp_valid,
    core_drsp_flit,
    core_drsp_credit,
    core_ddat_valid,
    core_ddat_flit,
    core_ddat_credit,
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
    mem_bresp,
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
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
    irq
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"
  `include "kl_regmap.vh"

  input wire clk;
  input wire rst_n;

  // Core ports
  input wire [NUM_CORES-1:0] core_req_valid;
  input wire [NUM_CORES*REQ_W-1:0] core_req_flit;
  output wire [NUM_CORES-1:0] core_req_credit;
  input wire [NUM_CORES-1:0] core_ursp_valid;
  input wire [NUM_CORES*URSP_W-1:0] core_ursp_flit;
  output wire [NUM_CORES-1:0] core_ursp_credit;
  input wire [NUM_CORES-1:0] core_udat_valid;
  input wire [NUM_CORES*UDAT_W-1:0] core_udat_flit;
  output wire [NUM_CORES-1:0] core_udat_credit;
  output wire [NUM_CORES-1:0] core_snp_valid;
  output wire [NUM_CORES*SNP_W-1:0] core_snp_flit;
  input wire [NUM_CORES-1:0] core_snp_credit;
  output wire [NUM_CORES-1:0] core_drsp_valid;
  output wire [NUM_CORES*DRSP_W-1:0] core_drsp_flit;
  input wire [NUM_CORES-1:0] core_drsp_credit;
  output wire [NUM_CORES-1:0] core_ddat_valid;
  output wire [NUM_CORES*DDAT_W-1:0] core_ddat_flit;
  input wire [NUM_CORES-1:0] core_ddat_credit;

  // Memory masters
  output wire [NUM_SLICES-1:0] mem_arvalid;
  input wire [NUM_SLICES-1:0] mem_arready;
  output wire [NUM_SLICES*6-1:0] mem_arid;
  output wire [NUM_SLICES*44-1:0] mem_araddr;
  output wire [NUM_SLICES*8-1:0] mem_arlen;
  output wire [NUM_SLICES*3-1:0] mem_arsize;
  output wire [NUM_SLICES*2-1:0] mem_arburst;
  input wire [NUM_SLICES-1:0] mem_rvalid;
  output wire [NUM_SLICES-1:0] mem_rready;
  input wire [NUM_SLICES*6-1:0] mem_rid;
  input wire [NUM_SLICES*256-1:0] mem_rdata;
  input wire [NUM_SLICES*2-1:0] mem_rresp;
  input wire [NUM_SLICES-1:0] mem_rlast;
  output wire [NUM_SLICES-1:0] mem_awvalid;
  input wire [NUM_SLICES-1:0] mem_awready;
  output wire [NUM_SLICES*6-1:0] mem_awid;
  output wire [NUM_SLICES*44-1:0] mem_awaddr;
  output wire [NUM_SLICES*8-1:0] mem_awlen;
  output wire [NUM_SLICES*3-1:0] mem_awsize;
  output wire [NUM_SLICES*2-1:0] mem_awburst;
  output wire [NUM_SLICES-1:0] mem_wvalid;
  input wire [NUM_SLICES-1:0] mem_wready;
  output wire [NUM_SLICES*256-1:0] mem_wdata;
  output wire [NUM_SLICES*32-1:0] mem_wstrb;
  output wire [NUM_SLICES-1:0] mem_wlast;
  input wire [NUM_SLICES-1:0] mem_bvalid;
  output wire [NUM_SLICES-1:0] mem_bready;
  input wire [NUM_SLICES*6-1:0] mem_bid;
  input wire [NUM_SLICES*2-1:0] mem_bresp;

  // Stash slave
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

  // Register slave
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [15:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire apb_pready;
  output wire [31:0] apb_prdata;
  output wire apb_pslverr;

  // Interrupt
  output wire irq;


  // Sync the reset of the fabric and registers
  wire top_rst_n;

  kl_lib_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(top_rst_n)
  );

  // Configuration and register bus
  wire [  NUM_CLASSES*NUM_WAYS-1:0] cfg_way_mask;
  wire [         NUM_CLASSES*7-1:0] cfg_quota;
  wire [                       3:0] cfg_stash_class;
  wire [                       4:0] cfg_epoch_log2;
  wire                              cfg_scrub_enable;
  wire [                      15:0] cfg_scrub_interval;
  wire [ NUM_CLASSES*MBW_CFG_W-1:0] cfg_mbw;
  wire [            NUM_SLICES-1:0] regs_req_valid;
  wire                              regs_req_write;
  wire [                       7:0] regs_req_addr;
  wire [                      31:0] regs_req_wdata;
  wire [            NUM_SLICES-1:0] slice_regs_ack;
  wire [         NUM_SLICES*32-1:0] slice_regs_rdata;
  wire [            NUM_SLICES-1:0] slice_regs_err;
  wire [            NUM_SLICES-1:0] slice_init_done;
  wire [            NUM_SLICES-1:0] slice_err_event;

  // Maintenance
  wire [                       1:0] regs_mnt_op;
  wire [                       1:0] regs_mnt_scope;
  wire [                      15:0] regs_mnt_set;
  wire [                       3:0] regs_mnt_way;
  wire [                       2:0] regs_mnt_slice;
  wire [                      37:0] regs_mnt_first;
  wire [                      37:0] regs_mnt_last;
  wire                              regs_mnt_start;
  wire                              regs_mnt_done_clear;
  wire                              regs_init_done;
  wire                              mnt_refuse;
  wire                              mnt_busy;
  wire                              mnt_done;
  wire                              mnt_done_event;
  wire [            NUM_SLICES-1:0] mnt_req_valid;
  wire [                       1:0] mnt_req_op;
  wire [                       1:0] mnt_req_scope;
  wire [                 SET_W-1:0] mnt_req_set;
  wire [                 WAY_W-1:0] mnt_req_way;
  wire [                      37:0] mnt_req_first;
  wire [                      37:0] mnt_req_last;
  wire [            NUM_SLICES-1:0] slice_mnt_done;

  // Fabric to slices
  wire [  NUM_SLICES*NUM_CORES-1:0] fab_req_valid;
  wire [       NUM_CORES*REQ_W-1:0] fab_req_flit;
  wire [  NUM_SLICES*NUM_CORES-1:0] slice_req_ready;
  wire [            NUM_SLICES-1:0] fab_ursp_valid;
  wire [     NUM_SLICES*URSP_W-1:0] fab_ursp_flit;
  wire [          NUM_SLICES*4-1:0] fab_ursp_core;
  wire [            NUM_SLICES-1:0] fab_ursp_bad_slice;
  wire [            NUM_SLICES-1:0] fab_udat_valid;
  wire [     NUM_SLICES*UDAT_W-1:0] fab_udat_flit;
  wire [          NUM_SLICES*4-1:0] fab_udat_core;
  wire [            NUM_SLICES-1:0] fab_udat_bad_slice;
  wire [            NUM_SLICES-1:0] slice_snp_valid;
  wire [          NUM_SLICES*4-1:0] slice_snp_core;
  wire [      NUM_SLICES*SNP_W-1:0] slice_snp_flit;
  wire [            NUM_SLICES-1:0] fab_snp_ready;
  wire [            NUM_SLICES-1:0] slice_drsp_valid;
  wire [          NUM_SLICES*4-1:0] slice_drsp_core;
  wire [     NUM_SLICES*DRSP_W-1:0] slice_drsp_flit;
  wire [            NUM_SLICES-1:0] fab_drsp_ready;
  wire [   NUM_SLICES*NUM_DEST-1:0] slice_dout_req;
  wire [   NUM_SLICES*NUM_DEST-1:0] fab_dout_gnt;
  wire [            NUM_SLICES-1:0] slice_dout_valid;
  wire [NUM_SLICES*DOUT_DEST_W-1:0] slice_dout_dest;
  wire [     NUM_SLICES*DDAT_W-1:0] slice_dout_flit;

  // Stash line operations and completions
  wire [            NUM_SLICES-1:0] stq_valid;
  wire [                 STQ_W-1:0] stq_flit;
  wire [            NUM_SLICES-1:0] slice_stq_credit;
  wire [            NUM_SLICES-1:0] slice_stc_valid;
  wire [      NUM_SLICES*STC_W-1:0] slice_stc_flit;

  // Data toward the stash unit
  wire                              stash_ddat_valid;
  wire [                DDAT_W-1:0] stash_ddat_flit;
  wire                              stash_ddat_credit;

  kl_regs #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_regs (
      .clk                (clk),
      .rst_n              (top_rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_pready         (apb_pready),
      .apb_prdata         (apb_prdata),
      .apb_pslverr        (apb_pslverr),
      .irq                (irq),
      .cfg_way_mask       (cfg_way_mask),
      .cfg_quota          (cfg_quota),
      .cfg_stash_class    (cfg_stash_class),
      .cfg_epoch_log2     (cfg_epoch_log2),
      .cfg_scrub_enable   (cfg_scrub_enable),
      .cfg_scrub_interval (cfg_scrub_interval),
      .cfg_mbw            (cfg_mbw),
      .regs_req_valid     (regs_req_valid),
      .regs_req_write     (regs_req_write),
      .regs_req_addr      (regs_req_addr),
      .regs_req_wdata     (regs_req_wdata),
      .slice_regs_ack     (slice_regs_ack),
      .slice_regs_rdata   (slice_regs_rdata),
      .slice_regs_err     (slice_regs_err),
      .slice_init_done    (slice_init_done),
      .slice_err_event    (slice_err_event),
      .regs_mnt_op        (regs_mnt_op),
      .regs_mnt_scope     (regs_mnt_scope),
      .regs_mnt_set       (regs_mnt_set),
      .regs_mnt_way       (regs_mnt_way),
      .regs_mnt_slice     (regs_mnt_slice),
      .regs_mnt_first     (regs_mnt_first),
      .regs_mnt_last      (regs_mnt_last),
      .regs_mnt_start     (regs_mnt_start),
      .regs_mnt_done_clear(regs_mnt_done_clear),
      .regs_init_done     (regs_init_done),
      .mnt_refuse         (mnt_refuse),
      .mnt_busy           (mnt_busy),
      .mnt_done           (mnt_done),
      .mnt_done_event     (mnt_done_event)
  );

  kl_mnt #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_mnt (
      .clk                (clk),
      .rst_n              (top_rst_n),
      .init_done          (regs_init_done),
      .regs_mnt_op        (regs_mnt_op),
      .regs_mnt_scope     (regs_mnt_scope),
      .regs_mnt_set       (regs_mnt_set),
      .regs_mnt_way       (regs_mnt_way),
      .regs_mnt_slice     (regs_mnt_slice),
      .regs_mnt_first     (regs_mnt_first),
      .regs_mnt_last      (regs_mnt_last),
      .regs_mnt_start     (regs_mnt_start),
      .regs_mnt_done_clear(regs_mnt_done_clear),
      .mnt_refuse         (mnt_refuse),
      .mnt_busy           (mnt_busy),
      .mnt_done           (mnt_done),
      .mnt_done_event     (mnt_done_event),
      .mnt_req_valid      (mnt_req_valid),
      .mnt_req_op         (mnt_req_op),
      .mnt_req_scope      (mnt_req_scope),
      .mnt_req_set        (mnt_req_set),
      .mnt_req_way        (mnt_req_way),
      .mnt_req_first      (mnt_req_first),
      .mnt_req_last       (mnt_req_last),
      .slice_mnt_done     (slice_mnt_done)
  );

  kl_fab #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fab (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .slice_init_done   (slice_init_done),
      .core_req_valid    (core_req_valid),
      .core_req_flit     (core_req_flit),
      .core_req_credit   (core_req_credit),
      .core_ursp_valid   (core_ursp_valid),
      .core_ursp_flit    (core_ursp_flit),
      .core_ursp_credit  (core_ursp_credit),
      .core_udat_valid   (core_udat_valid),
      .core_udat_flit    (core_udat_flit),
      .core_udat_credit  (core_udat_credit),
      .core_snp_valid    (core_snp_valid),
      .core_snp_flit     (core_snp_flit),
      .core_snp_credit   (core_snp_credit),
      .core_drsp_valid   (core_drsp_valid),
      .core_drsp_flit    (core_drsp_flit),
      .core_drsp_credit  (core_drsp_credit),
      .core_ddat_valid   (core_ddat_valid),
      .core_ddat_flit    (core_ddat_flit),
      .core_ddat_credit  (core_ddat_credit),
      .stash_ddat_valid  (stash_ddat_valid),
      .stash_ddat_flit   (stash_ddat_flit),
      .stash_ddat_credit (stash_ddat_credit),
      .fab_req_valid     (fab_req_valid),
      .fab_req_flit      (fab_req_flit),
      .slice_req_ready   (slice_req_ready),
      .fab_ursp_valid    (fab_ursp_valid),
      .fab_ursp_flit     (fab_ursp_flit),
      .fab_ursp_core     (fab_ursp_core),
      .fab_ursp_bad_slice(fab_ursp_bad_slice),
      .fab_udat_valid    (fab_udat_valid),
      .fab_udat_flit     (fab_udat_flit),
      .fab_udat_core     (fab_udat_core),
      .fab_udat_bad_slice(fab_udat_bad_slice),
      .slice_snp_valid   (slice_snp_valid),
      .slice_snp_core    (slice_snp_core),
      .slice_snp_flit    (slice_snp_flit),
      .fab_snp_ready     (fab_snp_ready),
      .slice_drsp_valid  (slice_drsp_valid),
      .slice_drsp_core   (slice_drsp_core),
      .slice_drsp_flit   (slice_drsp_flit),
      .fab_drsp_ready    (fab_drsp_ready),
      .slice_dout_req    (slice_dout_req),
      .fab_dout_gnt      (fab_dout_gnt),
      .slice_dout_valid  (slice_dout_valid),
      .slice_dout_dest   (slice_dout_dest),
      .slice_dout_flit   (slice_dout_flit)
  );

  // Slices
  genvar s;

  generate
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
      localparam integer SLICE_NUM = s;
      localparam [2:0] SLICE_ID = SLICE_NUM[2:0];


      kl_slice #(
          .NUM_SLICES(NUM_SLICES),
          .NUM_SETS  (NUM_SETS),
          .NUM_WAYS  (NUM_WAYS),
          .NUM_CORES (NUM_CORES)
      ) u_slice (
          .clk               (clk),
          .rst_n             (rst_n),
          .cfg_slice_id      (SLICE_ID),
          .cfg_way_mask      (cfg_way_mask),
          .cfg_quota         (cfg_quota),
          .cfg_epoch_log2    (cfg_epoch_log2),
          .cfg_scrub_enable  (cfg_scrub_enable),
          .cfg_scrub_interval(cfg_scrub_interval),
          .cfg_mbw           (cfg_mbw),
          .mnt_req_valid     (mnt_req_valid[s]),
          .mnt_req_op        (mnt_req_op),
          .mnt_req_scope     (mnt_req_scope),
          .mnt_req_set       (mnt_req_set),
          .mnt_req_way       (mnt_req_way),
          .mnt_req_first     (mnt_req_first),
          .mnt_req_last      (mnt_req_last),
          .slice_mnt_done    (slice_mnt_done[s]),
          .fab_req_valid     (fab_req_valid[s*NUM_CORES+:NUM_CORES]),
          .fab_req_flit      (fab_req_flit),
          .slice_req_ready   (slice_req_ready[s*NUM_CORES+:NUM_CORES]),
          .fab_ursp_valid    (fab_ursp_valid[s]),
          .fab_ursp_flit     (fab_ursp_flit[s*URSP_W+:URSP_W]),
          .fab_ursp_core     (fab_ursp_core[s*4+:4]),
          .fab_ursp_bad_slice(fab_ursp_bad_slice[s]),
          .fab_udat_valid    (fab_udat_valid[s]),
          .fab_udat_flit     (fab_udat_flit[s*UDAT_W+:UDAT_W]),
          .fab_udat_core     (fab_udat_core[s*4+:4]),
          .fab_udat_bad_slice(fab_udat_bad_slice[s]),
          .slice_snp_valid   (slice_snp_valid[s]),
          .slice_snp_core    (slice_snp_core[s*4+:4]),
          .slice_snp_flit    (slice_snp_flit[s*SNP_W+:SNP_W]),
          .fab_snp_ready     (fab_snp_ready[s]),
          .slice_drsp_valid  (slice_drsp_valid[s]),
          .slice_drsp_core   (slice_drsp_core[s*4+:4]),
          .slice_drsp_flit   (slice_drsp_flit[s*DRSP_W+:DRSP_W]),
          .fab_drsp_ready    (fab_drsp_ready[s]),
          .slice_dout_req    (slice_dout_req[s*NUM_DEST+:NUM_DEST]),
          .fab_dout_gnt      (fab_dout_gnt[s*NUM_DEST+:NUM_DEST]),
          .slice_dout_valid  (slice_dout_valid[s]),
          .slice_dout_dest   (slice_dout_dest[s*DOUT_DEST_W+:DOUT_DEST_W]),
          .slice_dout_flit   (slice_dout_flit[s*DDAT_W+:DDAT_W]),
          .stq_valid         (stq_valid[s]),
          .stq_flit          (stq_flit),
          .slice_stq_credit  (slice_stq_credit[s]),
          .slice_stc_valid   (slice_stc_valid[s]),
          .slice_stc_flit    (slice_stc_flit[s*STC_W+:STC_W]),
          .regs_req_valid    (regs_req_valid[s]),
          .regs_req_write    (regs_req_write),
          .regs_req_addr     (regs_req_addr),
          .regs_req_wdata    (regs_req_wdata),
          .slice_regs_ack    (slice_regs_ack[s]),
          .slice_regs_rdata  (slice_regs_rdata[s*32+:32]),
          .slice_regs_err    (slice_regs_err[s]),
          .slice_init_done   (slice_init_done[s]),
          .slice_err_event   (slice_err_event[s]),
          .mem_arvalid       (mem_arvalid[s]),
          .mem_arready       (mem_arready[s]),
          .mem_arid          (mem_arid[s*6+:6]),
          .mem_araddr        (mem_araddr[s*44+:44]),
          .mem_arlen         (mem_arlen[s*8+:8]),
          .mem_arsize        (mem_arsize[s*3+:3]),
          .mem_arburst       (mem_arburst[s*2+:2]),
          .mem_rvalid        (mem_rvalid[s]),
          .mem_rready        (mem_rready[s]),
          .mem_rid           (mem_rid[s*6+:6]),
          .mem_rdata         (mem_rdata[s*256+:256]),
          .mem_rresp         (mem_rresp[s*2+:2]),
          .mem_rlast         (mem_rlast[s]),
          .mem_awvalid       (mem_awvalid[s]),
          .mem_awready       (mem_awready[s]),
          .mem_awid          (mem_awid[s*6+:6]),
          .mem_awaddr        (mem_awaddr[s*44+:44]),
          .mem_awlen         (mem_awlen[s*8+:8]),
          .mem_awsize        (mem_awsize[s*3+:3]),
          .mem_awburst       (mem_awburst[s*2+:2]),
          .mem_wvalid        (mem_wvalid[s]),
          .mem_wready        (mem_wready[s]),
          .mem_wdata         (mem_wdata[s*256+:256]),
          .mem_wstrb         (mem_wstrb[s*32+:32]),
          .mem_wlast         (mem_wlast[s]),
          .mem_bvalid        (mem_bvalid[s]),
          .mem_bready        (mem_bready[s]),
          .mem_bid           (mem_bid[s*6+:6]),
          .mem_bresp         (mem_bresp[s*2+:2])
      );
    end
  endgenerate

  // Stash slave
  kl_stash #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_stash (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .slice_init_done  (slice_init_done),
      .cfg_stash_class  (cfg_stash_class),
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

endmodule

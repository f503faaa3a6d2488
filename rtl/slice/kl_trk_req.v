// Tracker request ports

module kl_trk_req #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_slice_id,
    core_all,
    rid_all,
    src_all,
    handle_all,
    line_all,
    set_all,
    own_way_all,
    evb_idx_all,
    evb_line_all,
    rq_drsp,
    drsp_op_all,
    rq_snp,
    snp_op_all,
    snp_line_all,
    snp_mask_all,
    snp_backinv_all,
    rq_mem,
    mem_rd_all,
    mem_wr_all,
    cls_all,
    rq_ealloc,
    rq_commit,
    commit_drop_all,
    rq_dat_rd,
    dat_rd_evb,
    dat_rd_scrub,
    data_op_all,
    evb_fifo_busy,
    rq_buf,
    buf_to_arr_all,
    buf_to_dout_all,
    r_err_all,
    rq_tag,
    fin_all,
    rq_retire,
    rq_rbrel,
    gnt_drsp,
    gnt_snp,
    gnt_mem,
    gnt_ealloc,
    gnt_commit,
    gnt_dat_rd,
    gnt_buf,
    gnt_tag,
    retiring,
    gnt_rbrel,
    slice_drsp_valid,
    slice_drsp_core,
    slice_drsp_flit,
    fab_drsp_ready,
    trk_snp_job_valid,
    trk_snp_job_trk,
    trk_snp_job_op,
    trk_snp_job_line,
    trk_snp_job_mask,
    trk_snp_job_backinv,
    snp_job_ready,
    trk_ar_valid,
    trk_ar_id,
    trk_ar_line,
    axim_ar_ready,
    mbw_allow,
    mbw_gnt_valid,
    mbw_gnt_cls,
    mbw_gnt_rd,
    mbw_gnt_wr,
    mbw_gnt_trk,
    mbw_ask_cls,
    trk_evb_alloc_valid,
    trk_evb_alloc_line,
    evb_alloc_ready,
    trk_evb_commit_valid,
    trk_evb_commit_idx,
    trk_evb_commit_drop,
    trk_dat_rd_valid,
    trk_dat_rd_set,
    trk_dat_rd_way,
    trk_dat_rd_tag,
    dat_trk_rd_ready,
    buf_rd_valid,
    buf_rd_trk,
    buf_rd_out,
    buf_rd_ready,
    trk_tag_wr_valid,
    trk_tag_wr_set,
    trk_tag_wr_way,
    trk_tag_wr_entry,
    tag_trk_wr_ready,
    trk_retire_valid,
    trk_retire_idx,
    trk_rb_release,
    dout_tag_all
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  localparam DRSP_PW = DRSP_OP_W + MSG_RID_W + CORE_W;
  localparam SNP_PW = SNP_OP_W + LINE_W + NUM_CORES + 1;
  localparam COMMIT_PW = EVB_W + 1;
  localparam DRD_PW = SET_W + WAY_W + DTAG_W;
  localparam BUF_PW = 3 + SET_W + WAY_W + DTAG_W;
  localparam TAG_PW = SET_W + WAY_W + TE_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire [2:0] cfg_slice_id;

  // Tracker fields
  input wire [TRK_NUM*CORE_W-1:0] core_all;
  input wire [TRK_NUM*MSG_RID_W-1:0] rid_all;
  input wire [TRK_NUM*SRC_W-1:0] src_all;
  input wire [TRK_NUM*STQ_HANDLE_W-1:0] handle_all;
  input wire [TRK_NUM*LINE_W-1:0] line_all;
  input wire [TRK_NUM*SET_W-1:0] set_all;
  input wire [TRK_NUM*WAY_W-1:0] own_way_all;
  input wire [TRK_NUM*EVB_W-1:0] evb_idx_all;
  input wire [TRK_NUM*LINE_W-1:0] evb_line_all;

  // Requests and their fields
  input wire [TRK_NUM-1:0] rq_drsp;
  input wire [TRK_NUM*DRSP_OP_W-1:0] drsp_op_all;
  input wire [TRK_NUM-1:0] rq_snp;
  input wire [TRK_NUM*SNP_OP_W-1:0] snp_op_all;
  input wire [TRK_NUM*LINE_W-1:0] snp_line_all;
  input wire [TRK_NUM*NUM_CORES-1:0] snp_mask_all;
  input wire [TRK_NUM-1:0] snp_backinv_all;
  input wire [TRK_NUM-1:0] rq_mem;
  input wire [TRK_NUM-1:0] mem_rd_all;
  input wire [TRK_NUM-1:0] mem_wr_all;
  input wire [TRK_NUM*CLS_W-1:0] cls_all;
  input wire [TRK_NUM-1:0] rq_ealloc;
  input wire [TRK_NUM-1:0] rq_commit;
  input wire [TRK_NUM-1:0] commit_drop_all;
  input wire [TRK_NUM-1:0] rq_dat_rd;
  input wire [TRK_NUM-1:0] dat_rd_evb;
  input wire [TRK_NUM-1:0] dat_rd_scrub;
  input wire [TRK_NUM*DDAT_OP_W-1:0] data_op_all;
  input wire evb_fifo_busy;
  input wire [TRK_NUM-1:0] rq_buf;
  input wire [TRK_NUM-1:0] buf_to_arr_all;
  input wire [TRK_NUM-1:0] buf_to_dout_all;
  input wire [TRK_NUM-1:0] r_err_all;
  input wire [TRK_NUM-1:0] rq_tag;
  input wire [TRK_NUM*TE_DATA_W-1:0] fin_all;
  input wire [TRK_NUM-1:0] rq_retire;
  input wire [TRK_NUM-1:0] rq_rbrel;

  // Grants
  output wire [TRK_NUM-1:0] gnt_drsp;
  output wire [TRK_NUM-1:0] gnt_snp;
  output wire [TRK_NUM-1:0] gnt_mem;
  output wire [TRK_NUM-1:0] gnt_ealloc;
  output wire [TRK_NUM-1:0] gnt_commit;
  output wire [TRK_NUM-1:0] gnt_dat_rd;
  output wire [TRK_NUM-1:0] gnt_buf;
  output wire [TRK_NUM-1:0] gnt_tag;
  output wire [TRK_NUM-1:0] retiring;
  output wire [TRK_NUM-1:0] gnt_rbrel;

  // RSP down
  output wire slice_drsp_valid;
  output wire [3:0] slice_drsp_core;
  output wire [DRSP_W-1:0] slice_drsp_flit;
  input wire fab_drsp_ready;

  // Snoop jobs
  output wire trk_snp_job_valid;
  output wire [TRK_W-1:0] trk_snp_job_trk;
  output wire [SNP_OP_W-1:0] trk_snp_job_op;
  output wire [LINE_W-1:0] trk_snp_job_line;
  output wire [NUM_CORES-1:0] trk_snp_job_mask;
  output wire trk_snp_job_backinv;
  input wire snp_job_ready;

  // Memory grants and reads
  output wire trk_ar_valid;
  output wire [TRK_W-1:0] trk_ar_id;
  output wire [LINE_W-1:0] trk_ar_line;
  input wire axim_ar_ready;
  input wire [NUM_CLASSES-1:0] mbw_allow;
  output wire mbw_gnt_valid;
  output wire [CLS_W-1:0] mbw_gnt_cls;
  output wire mbw_gnt_rd;
  output wire mbw_gnt_wr;
  output wire [TRK_W-1:0] mbw_gnt_trk;
  output wire [NUM_CLASSES-1:0] mbw_ask_cls;

  // Eviction buffer
  output wire trk_evb_alloc_valid;
  output wire [LINE_W-1:0] trk_evb_alloc_line;
  input wire evb_alloc_ready;
  output wire trk_evb_commit_valid;
  output wire [EVB_W-1:0] trk_evb_commit_idx;
  output wire trk_evb_commit_drop;

  // Array reads
  output wire trk_dat_rd_valid;
  output wire [SET_W-1:0] trk_dat_rd_set;
  output wire [WAY_W-1:0] trk_dat_rd_way;
  output wire [DTAG_W-1:0] trk_dat_rd_tag;
  input wire dat_trk_rd_ready;

  // Buffer reads
  output wire buf_rd_valid;
  output wire [TRK_W-1:0] buf_rd_trk;
  output wire [BUF_PW-1:0] buf_rd_out;
  input wire buf_rd_ready;

  // Finish writes
  output wire trk_tag_wr_valid;
  output wire [SET_W-1:0] trk_tag_wr_set;
  output wire [WAY_W-1:0] trk_tag_wr_way;
  output wire [TE_DATA_W-1:0] trk_tag_wr_entry;
  input wire tag_trk_wr_ready;

  // Retirement and return-buffer releases
  output wire trk_retire_valid;
  output wire [TRK_W-1:0] trk_retire_idx;
  output wire trk_rb_release;
  output wire [TRK_NUM*DTAG_W-1:0] dout_tag_all;

  wire [TRK_NUM*DRSP_PW-1:0] drsp_pay;
  wire [TRK_NUM*SNP_PW-1:0] snp_pay;
  wire [TRK_NUM*COMMIT_PW-1:0] commit_pay;
  wire [TRK_NUM*DRD_PW-1:0] drd_pay;
  wire [TRK_NUM*BUF_PW-1:0] buf_pay;
  wire [TRK_NUM*TAG_PW-1:0] tag_pay;

  // Payloads of every tracker
  genvar t;
  generate
    for (t = 0; t < TRK_NUM; t = t + 1) begin : g_pay
      reg [DTAG_W-1:0] e_drd_tag;
      reg [DTAG_W-1:0] e_dout_tag;
      // A line is sent S or E, which the low bit of the opcode tells apart
      wire [DDAT_OP_W-1:0] e_data_op = data_op_all[t*DDAT_OP_W+:DDAT_OP_W];
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_op = e_data_op[DDAT_OP_W-1];
      /* verilator lint_on UNUSEDSIGNAL */

      // Device reads go to the stash destination with the handle as RID
      wire e_stash = src_all[t*SRC_W+:SRC_W] == SRC_STASH;
      wire [DOUT_DEST_W-1:0] e_dest = e_stash ? DEST_STASH[DOUT_DEST_W-1:0] :
          {{(DOUT_DEST_W - CORE_W) {1'b0}}, core_all[t*CORE_W+:CORE_W]};
      wire [MSG_RID_W-1:0] e_rid = e_stash ? handle_all[t*STQ_HANDLE_W+:MSG_RID_W] :
          rid_all[t*MSG_RID_W+:MSG_RID_W];

      // Data-array request tags
      always @* begin
        e_drd_tag = {DTAG_W{1'b0}};
        e_drd_tag[DT_TRK_LSB+:TRK_W] = t;
        if (dat_rd_evb[t]) begin
          e_drd_tag[DT_KIND_LSB+:DK_W] = DK_EVB;
          e_drd_tag[DT_EVB_LSB+:EVB_W] = evb_idx_all[t*EVB_W+:EVB_W];
        end else if (dat_rd_scrub[t]) begin
          e_drd_tag[DT_KIND_LSB+:DK_W] = DK_SCRUB;
        end else begin
          e_drd_tag[DT_KIND_LSB+:DK_W] = DK_CORE;
          e_drd_tag[DT_DEST_LSB+:DOUT_DEST_W] = e_dest;
          e_drd_tag[DT_OP_BIT] = e_data_op[0];
          e_drd_tag[DT_RID_LSB+:MSG_RID_W] = e_rid;
          e_drd_tag[DT_HIT_BIT] = 1'b1;
        end
        e_dout_tag = {DTAG_W{1'b0}};
        e_dout_tag[DT_KIND_LSB+:DK_W] = DK_TRK;
        e_dout_tag[DT_TRK_LSB+:TRK_W] = t;
        e_dout_tag[DT_DEST_LSB+:DOUT_DEST_W] = e_dest;
        e_dout_tag[DT_OP_BIT] = e_data_op[0];
        e_dout_tag[DT_RID_LSB+:MSG_RID_W] = e_rid;
      end

      assign drsp_pay[t*DRSP_PW+:DRSP_PW] = {
        core_all[t*CORE_W+:CORE_W],
        rid_all[t*MSG_RID_W+:MSG_RID_W],
        drsp_op_all[t*DRSP_OP_W+:DRSP_OP_W]
      };
      assign snp_pay[t*SNP_PW+:SNP_PW] = {
        snp_backinv_all[t],
        snp_mask_all[t*NUM_CORES+:NUM_CORES],
        snp_line_all[t*LINE_W+:LINE_W],
        snp_op_all[t*SNP_OP_W+:SNP_OP_W]
      };
      assign commit_pay[t*COMMIT_PW+:COMMIT_PW] = {commit_drop_all[t], evb_idx_all[t*EVB_W+:EVB_W]};
      assign drd_pay[t*DRD_PW+:DRD_PW] = {
        e_drd_tag, own_way_all[t*WAY_W+:WAY_W], set_all[t*SET_W+:SET_W]
      };
      assign buf_pay[t*BUF_PW+:BUF_PW] = {
        e_dout_tag,
        own_way_all[t*WAY_W+:WAY_W],
        set_all[t*SET_W+:SET_W],
        r_err_all[t],
        buf_to_dout_all[t],
        buf_to_arr_all[t]
      };
      assign dout_tag_all[t*DTAG_W+:DTAG_W] = e_dout_tag;
      assign tag_pay[t*TAG_PW+:TAG_PW] = {
        fin_all[t*TE_DATA_W+:TE_DATA_W], own_way_all[t*WAY_W+:WAY_W], set_all[t*SET_W+:SET_W]
      };
    end
  endgenerate

  // RSP down
  wire [DRSP_PW-1:0] drsp_out;
  wire [  TRK_W-1:0] drsp_trk;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(DRSP_PW),
      .SKID(1)
  ) u_drsp (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_drsp),
      .req_data(drsp_pay),
      .ready(fab_drsp_ready),
      .valid(slice_drsp_valid),
      .trk(drsp_trk),
      .data(drsp_out),
      .grant(gnt_drsp)
  );

  assign slice_drsp_core = {{(4 - CORE_W) {1'b0}}, drsp_out[DRSP_OP_W+MSG_RID_W+:CORE_W]};
  assign slice_drsp_flit[DRSP_OP_LSB+:DRSP_OP_W] = drsp_out[0+:DRSP_OP_W];
  assign slice_drsp_flit[DRSP_RID_LSB+:MSG_RID_W] = drsp_out[DRSP_OP_W+:MSG_RID_W];
  assign slice_drsp_flit[DRSP_SLICE_LSB+:MSG_SLICE_W] = cfg_slice_id;
  assign slice_drsp_flit[DRSP_TRK_LSB+:MSG_TRK_W] = drsp_trk;

  // Snoop jobs
  wire [SNP_PW-1:0] snp_out;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(SNP_PW)
  ) u_snp_job (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_snp),
      .req_data(snp_pay),
      .ready(snp_job_ready),
      .valid(trk_snp_job_valid),
      .trk(trk_snp_job_trk),
      .data(snp_out),
      .grant(gnt_snp)
  );

  assign trk_snp_job_op = snp_out[0+:SNP_OP_W];
  assign trk_snp_job_line = snp_out[SNP_OP_W+:LINE_W];
  assign trk_snp_job_mask = snp_out[SNP_OP_W+LINE_W+:NUM_CORES];
  assign trk_snp_job_backinv = snp_out[SNP_PW-1];

  // Memory grants, each read's grant being its AR handshake
  kl_trk_mgnt #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_mgnt (
      .clk(clk),
      .rst_n(rst_n),
      .rq_mem(rq_mem),
      .mem_rd_all(mem_rd_all),
      .mem_wr_all(mem_wr_all),
      .cls_all(cls_all),
      .line_all(line_all),
      .mbw_allow(mbw_allow),
      .axim_ar_ready(axim_ar_ready),
      .gnt_mem(gnt_mem),
      .trk_ar_valid(trk_ar_valid),
      .trk_ar_id(trk_ar_id),
      .trk_ar_line(trk_ar_line),
      .mbw_gnt_valid(mbw_gnt_valid),
      .mbw_gnt_cls(mbw_gnt_cls),
      .mbw_gnt_rd(mbw_gnt_rd),
      .mbw_gnt_wr(mbw_gnt_wr),
      .mbw_gnt_trk(mbw_gnt_trk),
      .mbw_ask_cls(mbw_ask_cls)
  );

  // Eviction-buffer reservations and commits
  wire [TRK_W-1:0] ealloc_trk;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(LINE_W)
  ) u_ealloc (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_ealloc),
      .req_data(evb_line_all),
      .ready(evb_alloc_ready),
      .valid(trk_evb_alloc_valid),
      .trk(ealloc_trk),
      .data(trk_evb_alloc_line),
      .grant(gnt_ealloc)
  );

  wire [COMMIT_PW-1:0] commit_out;
  wire [TRK_W-1:0] commit_trk;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(COMMIT_PW)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_commit),
      .req_data(commit_pay),
      .ready(1'b1),
      .valid(trk_evb_commit_valid),
      .trk(commit_trk),
      .data(commit_out),
      .grant(gnt_commit)
  );

  assign trk_evb_commit_idx  = commit_out[0+:EVB_W];
  assign trk_evb_commit_drop = commit_out[EVB_W];

  // Array reads. Victim reads pause while victim snoop data waits for the
  // eviction buffer, because that buffer gives its write port to D4 first.
  wire [DRD_PW-1:0] drd_out;
  wire [ TRK_W-1:0] drd_trk;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(DRD_PW)
  ) u_dat_rd (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_dat_rd & ~(dat_rd_evb &{TRK_NUM{evb_fifo_busy}})),
      .req_data(drd_pay),
      .ready(dat_trk_rd_ready),
      .valid(trk_dat_rd_valid),
      .trk(drd_trk),
      .data(drd_out),
      .grant(gnt_dat_rd)
  );

  assign trk_dat_rd_set = drd_out[0+:SET_W];
  assign trk_dat_rd_way = drd_out[SET_W+:WAY_W];
  assign trk_dat_rd_tag = drd_out[SET_W+WAY_W+:DTAG_W];

  // Buffer reads

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(BUF_PW)
  ) u_buf_rd (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_buf),
      .req_data(buf_pay),
      .ready(buf_rd_ready),
      .valid(buf_rd_valid),
      .trk(buf_rd_trk),
      .data(buf_rd_out),
      .grant(gnt_buf)
  );

  // Finish writes
  wire [TAG_PW-1:0] tag_out;
  wire [ TRK_W-1:0] tag_trk;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(TAG_PW)
  ) u_tag (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_tag),
      .req_data(tag_pay),
      .ready(tag_trk_wr_ready),
      .valid(trk_tag_wr_valid),
      .trk(tag_trk),
      .data(tag_out),
      .grant(gnt_tag)
  );

  assign trk_tag_wr_set   = tag_out[0+:SET_W];
  assign trk_tag_wr_way   = tag_out[SET_W+:WAY_W];
  assign trk_tag_wr_entry = tag_out[SET_W+WAY_W+:TE_DATA_W];

  // Retirement, one per cycle
  wire retire_out;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(1)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_retire),
      .req_data({TRK_NUM{1'b1}}),
      .ready(1'b1),
      .valid(trk_retire_valid),
      .trk(trk_retire_idx),
      .data(retire_out),
      .grant(retiring)
  );

  // Return-buffer releases
  wire rbrel_out;
  wire [TRK_W-1:0] rbrel_trk;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(1)
  ) u_rbrel (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_rbrel),
      .req_data({TRK_NUM{1'b1}}),
      .ready(1'b1),
      .valid(trk_rb_release),
      .trk(rbrel_trk),
      .data(rbrel_out),
      .grant(gnt_rbrel)
  );

  // Only the payload of each choice is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ports = ^{ealloc_trk, commit_trk, drd_trk, tag_trk, retire_out, rbrel_out, rbrel_trk,
                        handle_all};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Transaction trackers

module kl_trk #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_slice_id,
    cfg_quota,
    trk_free_valid,
    trk_free_idx,
    trk_cls_full,
    ing_alloc_valid,
    ing_alloc_trk,
    ing_alloc_pool,
    ing_alloc_op,
    ing_alloc_src,
    ing_alloc_line,
    ing_alloc_cls,
    ing_alloc_core,
    ing_alloc_rid,
    ing_alloc_way,
    trk_reent_valid,
    trk_reent_trk,
    trk_reent_op,
    trk_reent_src,
    trk_reent_line,
    trk_reent_cls,
    trk_reent_core,
    trk_reent_rid,
    trk_reent_way,
    trk_reent_replay,
    ing_reent_take,
    trk_set_block_valid,
    trk_set_block_set,
    trk_set_block_trk,
    pipe_cmp_valid_p1,
    pipe_cmp_line_p1,
    pipe_cmp_trk_p1,
    trk_cmp_hit_p2,
    trk_cmp_pred_p2,
    trk_own_valid,
    trk_own_set,
    trk_own_way,
    pipe_res_valid_p4,
    pipe_res_trk_p4,
    pipe_res_kind_p4,
    pipe_res_act_p4,
    pipe_res_way_p4,
    pipe_res_entry_p4,
    pipe_res_data_op_p4,
    pipe_res_snp_mask_p4,
    pipe_res_vic_valid_p4,
    pipe_res_vic_line_p4,
    pipe_res_vic_dirty_p4,
    pipe_res_vic_evb_p4,
    pipe_res_vic_mask_p4,
    pipe_res_vic_cls_p4,
    pipe_res_pred_p4,
    pipe_res_evb_p4,
    ursp_ack_valid,
    ursp_flit,
    ursp_core,
    fab_udat_valid,
    fab_udat_flit,
    fab_udat_core,
    slice_drsp_valid,
    slice_drsp_core,
    slice_drsp_flit,
    fab_drsp_ready,
    trk_tag_wr_valid,
    trk_tag_wr_set,
    trk_tag_wr_way,
    trk_tag_wr_entry,
    tag_trk_wr_ready,
    trk_dat_rd_valid,
    trk_dat_rd_set,
    trk_dat_rd_way,
    trk_dat_rd_tag,
    dat_trk_rd_ready,
    trk_dat_wr_valid,
    trk_dat_wr_set,
    trk_dat_wr_way,
    trk_dat_wr_trk,
    trk_dat_wr_data,
    dat_trk_wr_ready,
    dat_wr_done_valid,
    dat_wr_done_trk,
    trk_mrg_valid,
    trk_mrg_set,
    trk_mrg_way,
    trk_mrg_trk,
    trk_mrg_full,
    trk_mrg_strb,
    trk_mrg_data,
    dat_mrg_ready,
    dat_mrg_done_valid,
    dat_mrg_done_trk,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    dat_rsp_ue_d4,
    dat_rsp_ce_d4,
    trk_d4_line,
    trk_mnt_active,
    trk_scrub_active,
    trk_dout_valid,
    trk_dout_tag,
    trk_dout_data,
    trk_dout_err,
    dout_trk_ready,
    trk_rb_release,
    trk_snp_job_valid,
    trk_snp_job_trk,
    trk_snp_job_op,
    trk_snp_job_line,
    trk_snp_job_mask,
    trk_snp_job_backinv,
    snp_job_ready,
    snp_done_valid,
    snp_done_trk,
    snp_done_data,
    snp_done_keep,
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
    trk_evb_alloc_valid,
    trk_evb_alloc_line,
    evb_alloc_ready,
    evb_alloc_idx,
    trk_evb_wr_valid,
    trk_evb_wr_idx,
    trk_evb_wr_data,
    trk_evb_wr_strb,
    evb_trk_wr_ready,
    trk_evb_commit_valid,
    trk_evb_commit_idx,
    trk_evb_commit_drop,
    evb_free_valid,
    evb_free_idx,
    evb_free_err,
    stq_adm_handle,
    stq_adm_full,
    stq_adm_strb,
    stq_adm_data,
    slice_stc_valid,
    slice_stc_flit,
    trk_occ_dec_valid,
    trk_occ_dec_cls,
    trk_retire_valid,
    trk_retire_idx,
    trk_err_valid,
    trk_err_type,
    trk_err_set,
    trk_err_way,
    trk_err_line,
    trk_err_syn
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [2:0] cfg_slice_id;
  input wire [NUM_CLASSES*QUOTA_W-1:0] cfg_quota;

  // Allocation
  output wire [2:0] trk_free_valid;
  output wire [3*TRK_W-1:0] trk_free_idx;
  output wire [NUM_CLASSES-1:0] trk_cls_full;
  input wire ing_alloc_valid;
  input wire [TRK_W-1:0] ing_alloc_trk;
  input wire [POOL_W-1:0] ing_alloc_pool;
  input wire [OP_W-1:0] ing_alloc_op;
  input wire [SRC_W-1:0] ing_alloc_src;
  input wire [LINE_W-1:0] ing_alloc_line;
  input wire [CLS_W-1:0] ing_alloc_cls;
  input wire [CORE_W-1:0] ing_alloc_core;
  input wire [MSG_RID_W-1:0] ing_alloc_rid;
  input wire [WAY_W-1:0] ing_alloc_way;

  // Re-entry
  output wire trk_reent_valid;
  output wire [TRK_W-1:0] trk_reent_trk;
  output wire [OP_W-1:0] trk_reent_op;
  output wire [SRC_W-1:0] trk_reent_src;
  output wire [LINE_W-1:0] trk_reent_line;
  output wire [CLS_W-1:0] trk_reent_cls;
  output wire [CORE_W-1:0] trk_reent_core;
  output wire [MSG_RID_W-1:0] trk_reent_rid;
  output wire [WAY_W-1:0] trk_reent_way;
  output wire trk_reent_replay;
  input wire ing_reent_take;
  output wire trk_set_block_valid;
  output wire [SET_W-1:0] trk_set_block_set;
  output wire [TRK_W-1:0] trk_set_block_trk;

  // Line compare and owned ways
  input wire pipe_cmp_valid_p1;
  input wire [LINE_W-1:0] pipe_cmp_line_p1;
  input wire [TRK_W-1:0] pipe_cmp_trk_p1;
  output wire trk_cmp_hit_p2;
  output wire [TRK_W-1:0] trk_cmp_pred_p2;
  output wire [TRK_NUM-1:0] trk_own_valid;
  output wire [TRK_NUM*SET_W-1:0] trk_own_set;
  output wire [TRK_NUM*WAY_W-1:0] trk_own_way;

  // Lookup result
  input wire pipe_res_valid_p4;
  input wire [TRK_W-1:0] pipe_res_trk_p4;
  input wire [RES_W-1:0] pipe_res_kind_p4;
  input wire [ACT_W-1:0] pipe_res_act_p4;
  input wire [WAY_W-1:0] pipe_res_way_p4;
  input wire [TE_DATA_W-1:0] pipe_res_entry_p4;
  input wire [DDAT_OP_W-1:0] pipe_res_data_op_p4;
  input wire [NUM_CORES-1:0] pipe_res_snp_mask_p4;
  input wire pipe_res_vic_valid_p4;
  input wire [LINE_W-1:0] pipe_res_vic_line_p4;
  input wire pipe_res_vic_dirty_p4;
  input wire pipe_res_vic_evb_p4;
  input wire [NUM_CORES-1:0] pipe_res_vic_mask_p4;
  input wire [CLS_W-1:0] pipe_res_vic_cls_p4;
  input wire [TRK_W-1:0] pipe_res_pred_p4;
  input wire [EVB_W-1:0] pipe_res_evb_p4;

  // Core messages
  input wire ursp_ack_valid;
  input wire [URSP_W-1:0] ursp_flit;
  input wire [CORE_W-1:0] ursp_core;
  input wire fab_udat_valid;
  input wire [UDAT_W-1:0] fab_udat_flit;
  input wire [CORE_W-1:0] fab_udat_core;
  output wire slice_drsp_valid;
  output wire [3:0] slice_drsp_core;
  output wire [DRSP_W-1:0] slice_drsp_flit;
  input wire fab_drsp_ready;

  // Tag finish write
  output wire trk_tag_wr_valid;
  output wire [SET_W-1:0] trk_tag_wr_set;
  output wire [WAY_W-1:0] trk_tag_wr_way;
  output wire [TE_DATA_W-1:0] trk_tag_wr_entry;
  input wire tag_trk_wr_ready;

  // Data array
  output wire trk_dat_rd_valid;
  output wire [SET_W-1:0] trk_dat_rd_set;
  output wire [WAY_W-1:0] trk_dat_rd_way;
  output wire [DTAG_W-1:0] trk_dat_rd_tag;
  input wire dat_trk_rd_ready;
  output wire trk_dat_wr_valid;
  output wire [SET_W-1:0] trk_dat_wr_set;
  output wire [WAY_W-1:0] trk_dat_wr_way;
  output wire [TRK_W-1:0] trk_dat_wr_trk;
  output wire [LINE_BITS-1:0] trk_dat_wr_data;
  input wire dat_trk_wr_ready;
  input wire dat_wr_done_valid;
  input wire [TRK_W-1:0] dat_wr_done_trk;
  input wire dat_rsp_valid_d4;
  input wire [DTAG_W-1:0] dat_rsp_tag_d4;
  input wire dat_rsp_ue_d4;
  output wire trk_mrg_valid;
  output wire [SET_W-1:0] trk_mrg_set;
  output wire [WAY_W-1:0] trk_mrg_way;
  output wire [TRK_W-1:0] trk_mrg_trk;
  output wire trk_mrg_full;
  output wire [LINE_BYTES-1:0] trk_mrg_strb;
  output wire [LINE_BITS-1:0] trk_mrg_data;
  input wire dat_mrg_ready;
  input wire dat_mrg_done_valid;
  input wire [TRK_W-1:0] dat_mrg_done_trk;
  input wire dat_rsp_ce_d4;
  output wire [LINE_W-1:0] trk_d4_line;
  output wire trk_mnt_active;
  output wire trk_scrub_active;

  // Data out
  output wire trk_dout_valid;
  output wire [DTAG_W-1:0] trk_dout_tag;
  output wire [LINE_BITS-1:0] trk_dout_data;
  output wire trk_dout_err;
  input wire dout_trk_ready;
  output wire trk_rb_release;

  // Snoop engine
  output wire trk_snp_job_valid;
  output wire [TRK_W-1:0] trk_snp_job_trk;
  output wire [SNP_OP_W-1:0] trk_snp_job_op;
  output wire [LINE_W-1:0] trk_snp_job_line;
  output wire [NUM_CORES-1:0] trk_snp_job_mask;
  output wire trk_snp_job_backinv;
  input wire snp_job_ready;
  input wire snp_done_valid;
  input wire [TRK_W-1:0] snp_done_trk;
  input wire snp_done_data;
  input wire [NUM_CORES-1:0] snp_done_keep;

  // Memory read
  output wire trk_ar_valid;
  output wire [TRK_W-1:0] trk_ar_id;
  output wire [LINE_W-1:0] trk_ar_line;
  input wire axim_ar_ready;
  input wire axim_r_valid;
  input wire [TRK_W-1:0] axim_r_id;
  input wire axim_r_beat;
  input wire [BEAT_BITS-1:0] axim_r_data;
  input wire axim_r_err;
  input wire [1:0] axim_r_resp;

  // Eviction buffer
  output wire trk_evb_alloc_valid;
  output wire [LINE_W-1:0] trk_evb_alloc_line;
  input wire evb_alloc_ready;
  input wire [EVB_W-1:0] evb_alloc_idx;
  output wire trk_evb_wr_valid;
  output wire [EVB_W-1:0] trk_evb_wr_idx;
  output wire [LINE_BITS-1:0] trk_evb_wr_data;
  output wire [LINE_BYTES-1:0] trk_evb_wr_strb;
  input wire evb_trk_wr_ready;
  output wire trk_evb_commit_valid;
  output wire [EVB_W-1:0] trk_evb_commit_idx;
  output wire trk_evb_commit_drop;
  input wire evb_free_valid;
  input wire [EVB_W-1:0] evb_free_idx;
  input wire evb_free_err;

  // Stash operations admitted by ingress, and their completions
  input wire [STQ_HANDLE_W-1:0] stq_adm_handle;
  input wire stq_adm_full;
  input wire [LINE_BYTES-1:0] stq_adm_strb;
  input wire [LINE_BITS-1:0] stq_adm_data;
  output wire slice_stc_valid;
  output wire [STC_W-1:0] slice_stc_flit;

  // Occupancy, retirement and errors
  output reg trk_occ_dec_valid;
  output reg [CLS_W-1:0] trk_occ_dec_cls;
  output wire trk_retire_valid;
  output wire [TRK_W-1:0] trk_retire_idx;
  output reg trk_err_valid;
  output reg [ERR_TYPE_W-1:0] trk_err_type;
  output reg [SET_W-1:0] trk_err_set;
  output reg [WAY_W-1:0] trk_err_way;
  output reg [LINE_W-1:0] trk_err_line;
  output reg [ERR_SYN_W-1:0] trk_err_syn;

  localparam [TRK_NUM-1:0] ONE = {{(TRK_NUM - 1) {1'b0}}, 1'b1};
  localparam DRSP_PW = DRSP_OP_W + MSG_RID_W + CORE_W;
  localparam SNP_PW = SNP_OP_W + LINE_W + NUM_CORES + 1;
  localparam COMMIT_PW = EVB_W + 1;
  localparam DRD_PW = SET_W + WAY_W + DTAG_W;
  localparam BUF_PW = 3 + SET_W + WAY_W + DTAG_W;
  localparam TAG_PW = SET_W + WAY_W + TE_DATA_W;

  // Not used here: allocation takes the pool's one-hot offer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{dat_rsp_tag_d4, pipe_res_vic_cls_p4, ursp_flit[URSP_OP_LSB],
                         ursp_flit[URSP_SLICE_LSB+:MSG_SLICE_W], ursp_flit[URSP_SHARED_BIT],
                         ursp_flit[URSP_DATA_BIT], fab_udat_flit[UDAT_SLICE_LSB+:MSG_SLICE_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-tracker state
  wire [TRK_NUM-1:0] active;
  wire [TRK_NUM-1:0] own_valid;
  wire [TRK_NUM*SET_W-1:0] set_all;
  wire [TRK_NUM*WAY_W-1:0] own_way_all;
  wire [TRK_NUM*LINE_W-1:0] line_all;
  wire [TRK_NUM*LINE_W-1:0] vic_line_all;
  wire [TRK_NUM*OP_W-1:0] op_all;
  wire [TRK_NUM*SRC_W-1:0] src_all;
  wire [TRK_NUM*CLS_W-1:0] cls_all;
  wire [TRK_NUM*CORE_W-1:0] core_all;
  wire [TRK_NUM*MSG_RID_W-1:0] rid_all;
  wire [TRK_NUM*WAY_W-1:0] req_way_all;
  wire [TRK_NUM-1:0] fresh;
  wire [TRK_NUM-1:0] replay;
  wire [TRK_NUM-1:0] reent_ready;
  wire [TRK_NUM-1:0] block_want;
  wire [TRK_NUM-1:0] udat_expect;
  wire [TRK_NUM*NUM_CORES-1:0] udat_mask_all;
  wire [TRK_NUM-1:0] udat_evb;
  wire [TRK_NUM*EVB_W-1:0] evb_idx_all;
  wire [TRK_NUM-1:0] ack_expect;
  wire [TRK_NUM*LINE_W-1:0] evb_line_all;
  wire [TRK_NUM*STQ_HANDLE_W-1:0] handle_all;
  wire [TRK_NUM-1:0] rq_sdat;
  wire [TRK_NUM-1:0] sdat_to_evb;
  wire [TRK_NUM-1:0] rq_stc;
  wire [TRK_NUM*2-1:0] stc_resp_all;
  wire [TRK_NUM-1:0] gnt_sdat;
  wire [TRK_NUM-1:0] gnt_stc;

  wire [TRK_NUM-1:0] rq_drsp;
  wire [TRK_NUM-1:0] rq_snp;
  wire [TRK_NUM-1:0] rq_ar;
  wire [TRK_NUM-1:0] rq_ealloc;
  wire [TRK_NUM-1:0] rq_commit;
  wire [TRK_NUM-1:0] rq_dat_rd;
  wire [TRK_NUM-1:0] dat_rd_evb;
  wire [TRK_NUM-1:0] dat_rd_scrub;
  wire [TRK_NUM-1:0] rq_buf;
  wire [TRK_NUM-1:0] rq_tag;
  wire [TRK_NUM-1:0] rq_retire;
  wire [TRK_NUM-1:0] rq_rbrel;

  wire [TRK_NUM*DRSP_PW-1:0] drsp_pay;
  wire [TRK_NUM*SNP_PW-1:0] snp_pay;
  wire [TRK_NUM*COMMIT_PW-1:0] commit_pay;
  wire [TRK_NUM*DRD_PW-1:0] drd_pay;
  wire [TRK_NUM*BUF_PW-1:0] buf_pay;
  wire [TRK_NUM*TAG_PW-1:0] tag_pay;

  wire [TRK_NUM-1:0] gnt_drsp;
  wire [TRK_NUM-1:0] gnt_snp;
  wire [TRK_NUM-1:0] gnt_ar;
  wire [TRK_NUM-1:0] gnt_ealloc;
  wire [TRK_NUM-1:0] gnt_commit;
  wire [TRK_NUM-1:0] gnt_dat_rd;
  wire [TRK_NUM-1:0] gnt_buf;
  wire [TRK_NUM-1:0] gnt_tag;
  wire [TRK_NUM-1:0] retiring;
  wire [TRK_NUM-1:0] gnt_rbrel;
  wire [TRK_NUM-1:0] reent_take;
  wire [TRK_NUM-1:0] rechain;
  wire [TRK_W-1:0] rechain_trk;
  wire res_now;

  // Completions decoded per tracker
  wire [TRK_W-1:0] ack_trk = ursp_flit[URSP_TRK_LSB+:MSG_TRK_W];
  wire ack_ok = ursp_ack_valid & ack_expect[ack_trk] &
      (core_all[ack_trk*CORE_W+:CORE_W] == ursp_core);
  wire [TRK_NUM-1:0] ack_bit = ack_ok ? (ONE << ack_trk) : {TRK_NUM{1'b0}};
  wire [TRK_W-1:0] d4_trk = dat_rsp_tag_d4[DT_TRK_LSB+:TRK_W];
  wire d4_evb_kind = dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] == DK_EVB;
  wire d4_evb = dat_rsp_valid_d4 & d4_evb_kind;
  wire [TRK_NUM-1:0] d4_evb_bit = d4_evb ? (ONE << d4_trk) : {TRK_NUM{1'b0}};
  wire d4_core_bad = dat_rsp_valid_d4 & dat_rsp_ue_d4 &
      (dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] == DK_CORE);
  wire [TRK_NUM-1:0] d4_bad_bit = d4_core_bad ? (ONE << d4_trk) : {TRK_NUM{1'b0}};
  wire d4_scrub = dat_rsp_valid_d4 & (dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] == DK_SCRUB);
  wire [TRK_NUM-1:0] d4_scrub_bit = d4_scrub ? (ONE << d4_trk) : {TRK_NUM{1'b0}};
  wire d4_scrub_fix = dat_rsp_ce_d4 & ~dat_rsp_ue_d4;
  wire [TRK_NUM-1:0] snp_done_bit = snp_done_valid ? (ONE << snp_done_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] wr_done_bit = dat_wr_done_valid ? (ONE << dat_wr_done_trk) : {TRK_NUM{1'b0}};
  wire d4_core = dat_rsp_valid_d4 & (dat_rsp_tag_d4[DT_KIND_LSB+:DK_W] == DK_CORE);
  wire [TRK_NUM-1:0] d4_core_bit = d4_core ? (ONE << d4_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] mrg_done_bit = dat_mrg_done_valid ? (ONE << dat_mrg_done_trk) :
      {TRK_NUM{1'b0}};
  wire sdat_evb_fire;
  wire [TRK_W-1:0] sdat_evb_trk;
  wire [TRK_NUM-1:0] sdat_evb_bit = sdat_evb_fire ? (ONE << sdat_evb_trk) : {TRK_NUM{1'b0}};

  wire buf_wr_valid;
  wire [TRK_W-1:0] buf_wr_trk;
  wire buf_wr_r;
  wire buf_wr_err;
  wire evb_wr_done_valid;
  wire [TRK_W-1:0] evb_wr_done_trk;
  wire out_release_valid;
  wire dout_acc_valid;
  wire [TRK_NUM-1:0] buf_wr_bit = buf_wr_valid ? (ONE << buf_wr_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] evb_wr_bit = evb_wr_done_valid ? (ONE << evb_wr_done_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] release_bit = out_release_valid ? (ONE << trk_dat_wr_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] dout_acc_bit = dout_acc_valid ? (ONE << trk_dat_wr_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] alloc_bit;
  wire [TRK_NUM-1:0] offer_bit;
  wire [TRK_NUM-1:0] res_bit = pipe_res_valid_p4 ? (ONE << pipe_res_trk_p4) : {TRK_NUM{1'b0}};

  wire retire_own = own_valid[trk_retire_idx];
  wire [SET_W-1:0] retire_set = set_all[trk_retire_idx*SET_W+:SET_W];

  // Tracker entries
  genvar t;
  generate
    for (t = 0; t < TRK_NUM; t = t + 1) begin : g_entry
      wire [LINE_W-1:0] e_snp_line;
      wire [NUM_CORES-1:0] e_snp_mask;
      wire [SNP_OP_W-1:0] e_snp_op;
      wire e_snp_backinv;
      wire [DRSP_OP_W-1:0] e_drsp_op;
      wire e_commit_drop;
      wire [DDAT_OP_W-1:0] e_data_op;
      wire e_buf_to_arr;
      wire e_buf_to_dout;
      wire e_r_err;
      wire [TE_DATA_W-1:0] e_fin;
      reg [DTAG_W-1:0] e_drd_tag;
      reg [DTAG_W-1:0] e_dout_tag;

      kl_trk_entry #(
          .NUM_SLICES(NUM_SLICES),
          .NUM_SETS  (NUM_SETS),
          .NUM_WAYS  (NUM_WAYS),
          .NUM_CORES (NUM_CORES)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .offer(offer_bit[t]),
          .alloc_en(alloc_bit[t]),
          .alloc_op(ing_alloc_op),
          .alloc_src(ing_alloc_src),
          .alloc_line(ing_alloc_line),
          .alloc_cls(ing_alloc_cls),
          .alloc_core(ing_alloc_core),
          .alloc_rid(ing_alloc_rid),
          .alloc_way(ing_alloc_way),
          .alloc_full(stq_adm_full),
          .reent_take(reent_take[t]),
          .res_en(res_bit[t]),
          .res_now(res_now),
          .res_kind(pipe_res_kind_p4),
          .res_act(pipe_res_act_p4),
          .res_way(pipe_res_way_p4),
          .res_entry(pipe_res_entry_p4),
          .res_data_op(pipe_res_data_op_p4),
          .res_snp_mask(pipe_res_snp_mask_p4),
          .res_vic_valid(pipe_res_vic_valid_p4),
          .res_vic_line(pipe_res_vic_line_p4),
          .res_vic_dirty(pipe_res_vic_dirty_p4),
          .res_vic_evb(pipe_res_vic_evb_p4),
          .res_vic_mask(pipe_res_vic_mask_p4),
          .res_pred(pipe_res_pred_p4),
          .res_evb(pipe_res_evb_p4),
          .rechain(rechain[t]),
          .rechain_pred(rechain_trk),
          .retire_valid(trk_retire_valid),
          .retire_idx(trk_retire_idx),
          .retire_own(retire_own),
          .retire_set(retire_set),
          .evb_free_valid(evb_free_valid),
          .evb_free_idx(evb_free_idx),
          .retiring(retiring[t]),
          .gnt_drsp(gnt_drsp[t]),
          .gnt_snp(gnt_snp[t]),
          .gnt_ar(gnt_ar[t]),
          .gnt_ealloc(gnt_ealloc[t]),
          .ealloc_idx(evb_alloc_idx),
          .gnt_commit(gnt_commit[t]),
          .gnt_dat_rd(gnt_dat_rd[t]),
          .gnt_buf(gnt_buf[t]),
          .gnt_tag(gnt_tag[t]),
          .gnt_rbrel(gnt_rbrel[t]),
          .snp_done_en(snp_done_bit[t]),
          .snp_done_data(snp_done_data),
          .snp_done_keep(snp_done_keep),
          .ack_en(ack_bit[t]),
          .buf_wr_en(buf_wr_bit[t]),
          .buf_wr_r(buf_wr_r),
          .buf_wr_err(buf_wr_err),
          .evb_wr_en(evb_wr_bit[t]),
          .buf_release(release_bit[t]),
          .dout_acc(dout_acc_bit[t]),
          .wr_done_en(wr_done_bit[t]),
          .d4_evb_en(d4_evb_bit[t]),
          .d4_bad_en(d4_bad_bit[t]),
          .d4_core_en(d4_core_bit[t]),
          .mrg_done_en(mrg_done_bit[t]),
          .sdat_evb_en(sdat_evb_bit[t]),
          .gnt_sdat(gnt_sdat[t]),
          .gnt_stc(gnt_stc[t]),
          .evb_free_err(evb_free_err),
          .d4_scrub_en(d4_scrub_bit[t]),
          .d4_scrub_fix(d4_scrub_fix),
          .dat_rd_scrub(dat_rd_scrub[t]),
          .active(active[t]),
          .own_valid(own_valid[t]),
          .set(set_all[t*SET_W+:SET_W]),
          .own_way(own_way_all[t*WAY_W+:WAY_W]),
          .line(line_all[t*LINE_W+:LINE_W]),
          .vic_line(vic_line_all[t*LINE_W+:LINE_W]),
          .op(op_all[t*OP_W+:OP_W]),
          .src(src_all[t*SRC_W+:SRC_W]),
          .cls(cls_all[t*CLS_W+:CLS_W]),
          .core(core_all[t*CORE_W+:CORE_W]),
          .rid(rid_all[t*MSG_RID_W+:MSG_RID_W]),
          .req_way(req_way_all[t*WAY_W+:WAY_W]),
          .fresh(fresh[t]),
          .replay(replay[t]),
          .reent_ready(reent_ready[t]),
          .block_want(block_want[t]),
          .rq_drsp(rq_drsp[t]),
          .drsp_op(e_drsp_op),
          .rq_snp(rq_snp[t]),
          .snp_op(e_snp_op),
          .snp_line(e_snp_line),
          .snp_mask(e_snp_mask),
          .snp_backinv(e_snp_backinv),
          .rq_ar(rq_ar[t]),
          .rq_ealloc(rq_ealloc[t]),
          .rq_commit(rq_commit[t]),
          .commit_drop(e_commit_drop),
          .evb_idx(evb_idx_all[t*EVB_W+:EVB_W]),
          .rq_dat_rd(rq_dat_rd[t]),
          .dat_rd_evb(dat_rd_evb[t]),
          .data_op(e_data_op),
          .rq_buf(rq_buf[t]),
          .buf_to_arr(e_buf_to_arr),
          .buf_to_dout(e_buf_to_dout),
          .r_err(e_r_err),
          .rq_tag(rq_tag[t]),
          .fin_entry(e_fin),
          .rq_retire(rq_retire[t]),
          .rq_rbrel(rq_rbrel[t]),
          .udat_expect(udat_expect[t]),
          .udat_mask(udat_mask_all[t*NUM_CORES+:NUM_CORES]),
          .udat_evb(udat_evb[t]),
          .ack_expect(ack_expect[t]),
          .evb_line(evb_line_all[t*LINE_W+:LINE_W]),
          .rq_sdat(rq_sdat[t]),
          .sdat_to_evb(sdat_to_evb[t]),
          .rq_stc(rq_stc[t]),
          .stc_resp(stc_resp_all[t*2+:2])
      );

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
          e_drd_tag[DT_OP_BIT] = e_data_op;
          e_drd_tag[DT_RID_LSB+:MSG_RID_W] = e_rid;
          e_drd_tag[DT_HIT_BIT] = 1'b1;
        end
        e_dout_tag = {DTAG_W{1'b0}};
        e_dout_tag[DT_KIND_LSB+:DK_W] = DK_TRK;
        e_dout_tag[DT_TRK_LSB+:TRK_W] = t;
        e_dout_tag[DT_DEST_LSB+:DOUT_DEST_W] = e_dest;
        e_dout_tag[DT_OP_BIT] = e_data_op;
        e_dout_tag[DT_RID_LSB+:MSG_RID_W] = e_rid;
      end

      assign drsp_pay[t*DRSP_PW+:DRSP_PW] = {
        core_all[t*CORE_W+:CORE_W], rid_all[t*MSG_RID_W+:MSG_RID_W], e_drsp_op
      };
      assign snp_pay[t*SNP_PW+:SNP_PW] = {e_snp_backinv, e_snp_mask, e_snp_line, e_snp_op};
      assign commit_pay[t*COMMIT_PW+:COMMIT_PW] = {e_commit_drop, evb_idx_all[t*EVB_W+:EVB_W]};
      assign drd_pay[t*DRD_PW+:DRD_PW] = {
        e_drd_tag, own_way_all[t*WAY_W+:WAY_W], set_all[t*SET_W+:SET_W]
      };
      assign buf_pay[t*BUF_PW+:BUF_PW] = {
        e_dout_tag,
        own_way_all[t*WAY_W+:WAY_W],
        set_all[t*SET_W+:SET_W],
        e_r_err,
        e_buf_to_dout,
        e_buf_to_arr
      };
      assign tag_pay[t*TAG_PW+:TAG_PW] = {
        e_fin, own_way_all[t*WAY_W+:WAY_W], set_all[t*SET_W+:SET_W]
      };
    end
  endgenerate

  // Name the line of each array read for the error log: a victim read
  // belongs to the tracker's victim line, any other read to its own line
  assign trk_d4_line = d4_evb_kind ? vic_line_all[d4_trk*LINE_W+:LINE_W] :
      line_all[d4_trk*LINE_W+:LINE_W];

  // Flag maintenance and scrub line operations still running in the snoop pool
  reg [TRK_SNP_NUM-1:0] mnt_running;
  reg [TRK_SNP_NUM-1:0] scrub_running;
  integer m;
  always @* begin
    for (m = 0; m < TRK_SNP_NUM; m = m + 1) begin
      mnt_running[m] = active[TRK_SNP_BASE+m] & (src_all[(TRK_SNP_BASE+m)*SRC_W+:SRC_W] == SRC_MNT);
      scrub_running[m] = active[TRK_SNP_BASE+m] &
          (src_all[(TRK_SNP_BASE+m)*SRC_W+:SRC_W] == SRC_SCRUB);
    end
  end
  assign trk_mnt_active = |mnt_running;
  assign trk_scrub_active = |scrub_running;

  assign trk_own_valid = own_valid;
  assign trk_own_set = set_all;
  assign trk_own_way = own_way_all;

  // Pools, chains and re-entry
  wire evb_take = trk_evb_alloc_valid & evb_alloc_ready;

  kl_trk_chain #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_quota(cfg_quota),
      .active(active),
      .own_valid(own_valid),
      .fresh(fresh),
      .reent_ready(reent_ready),
      .block_want(block_want),
      .line_all(line_all),
      .vic_line_all(vic_line_all),
      .set_all(set_all),
      .cls_all(cls_all),
      .op_all(op_all),
      .src_all(src_all),
      .core_all(core_all),
      .rid_all(rid_all),
      .way_all(req_way_all),
      .replay_all(replay),
      .retiring(retiring),
      .retire_valid(trk_retire_valid),
      .retire_idx(trk_retire_idx),
      .ing_alloc_valid(ing_alloc_valid),
      .ing_alloc_pool(ing_alloc_pool),
      .ing_alloc_cls(ing_alloc_cls),
      .alloc_bit(alloc_bit),
      .offer_bit(offer_bit),
      .trk_free_valid(trk_free_valid),
      .trk_free_idx(trk_free_idx),
      .trk_cls_full(trk_cls_full),
      .pipe_cmp_valid_p1(pipe_cmp_valid_p1),
      .pipe_cmp_line_p1(pipe_cmp_line_p1),
      .pipe_cmp_trk_p1(pipe_cmp_trk_p1),
      .trk_cmp_hit_p2(trk_cmp_hit_p2),
      .trk_cmp_pred_p2(trk_cmp_pred_p2),
      .pipe_res_valid_p4(pipe_res_valid_p4),
      .pipe_res_trk_p4(pipe_res_trk_p4),
      .pipe_res_kind_p4(pipe_res_kind_p4),
      .pipe_res_vic_valid_p4(pipe_res_vic_valid_p4),
      .pipe_res_vic_line_p4(pipe_res_vic_line_p4),
      .pipe_res_evb_p4(pipe_res_evb_p4),
      .res_now(res_now),
      .rechain(rechain),
      .rechain_trk(rechain_trk),
      .evb_take_valid(evb_take),
      .evb_take_idx(evb_alloc_idx),
      .evb_free_valid(evb_free_valid),
      .evb_free_idx(evb_free_idx),
      .trk_reent_valid(trk_reent_valid),
      .trk_reent_trk(trk_reent_trk),
      .trk_reent_op(trk_reent_op),
      .trk_reent_src(trk_reent_src),
      .trk_reent_line(trk_reent_line),
      .trk_reent_cls(trk_reent_cls),
      .trk_reent_core(trk_reent_core),
      .trk_reent_rid(trk_reent_rid),
      .trk_reent_way(trk_reent_way),
      .trk_reent_replay(trk_reent_replay),
      .ing_reent_take(ing_reent_take),
      .reent_take(reent_take),
      .trk_set_block_valid(trk_set_block_valid),
      .trk_set_block_set(trk_set_block_set),
      .trk_set_block_trk(trk_set_block_trk)
  );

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

  // Memory reads
  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(LINE_W)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_ar),
      .req_data(line_all),
      .ready(axim_ar_ready),
      .valid(trk_ar_valid),
      .trk(trk_ar_id),
      .data(trk_ar_line),
      .grant(gnt_ar)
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
  wire evb_fifo_busy;
  wire [DRD_PW-1:0] drd_out;
  wire [TRK_W-1:0] drd_trk;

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
  wire buf_rd_valid;
  wire buf_rd_ready;
  wire [TRK_W-1:0] buf_rd_trk;
  wire [BUF_PW-1:0] buf_rd_out;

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

  // Stash store, device line reads and completions
  wire vq_evb_valid;
  wire [EVB_W-1:0] vq_evb_idx;
  wire [LINE_BITS-1:0] vq_evb_data;
  wire sdat_evb_valid;
  wire [EVB_W-1:0] sdat_evb_idx;
  wire [LINE_BYTES-1:0] sdat_evb_strb;
  wire [LINE_BITS-1:0] sdat_evb_data;
  wire sdat_evb_ready = evb_trk_wr_ready & ~vq_evb_valid;

  kl_trk_stash #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_stash (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(ing_alloc_valid & (ing_alloc_src == SRC_STASH)),
      .adm_trk(ing_alloc_trk),
      .adm_handle(stq_adm_handle),
      .adm_strb(stq_adm_strb),
      .adm_data(stq_adm_data),
      .handle_all(handle_all),
      .rq_sdat(rq_sdat),
      .sdat_to_evb(sdat_to_evb),
      .sdat_evb_idx(evb_idx_all),
      .sdat_set(set_all),
      .sdat_way(own_way_all),
      .gnt_sdat(gnt_sdat),
      .trk_mrg_valid(trk_mrg_valid),
      .trk_mrg_set(trk_mrg_set),
      .trk_mrg_way(trk_mrg_way),
      .trk_mrg_trk(trk_mrg_trk),
      .trk_mrg_full(trk_mrg_full),
      .trk_mrg_strb(trk_mrg_strb),
      .trk_mrg_data(trk_mrg_data),
      .dat_mrg_ready(dat_mrg_ready),
      .sdat_evb_valid(sdat_evb_valid),
      .sdat_evb_idx_out(sdat_evb_idx),
      .sdat_evb_trk(sdat_evb_trk),
      .sdat_evb_strb(sdat_evb_strb),
      .sdat_evb_data(sdat_evb_data),
      .sdat_evb_ready(sdat_evb_ready),
      .rq_stc(rq_stc),
      .stc_resp_all(stc_resp_all),
      .gnt_stc(gnt_stc),
      .slice_stc_valid(slice_stc_valid),
      .slice_stc_flit(slice_stc_flit)
  );

  // Victim lines first, then device lines, into the eviction buffer
  assign sdat_evb_fire = sdat_evb_valid & sdat_evb_ready;
  assign trk_evb_wr_valid = vq_evb_valid | sdat_evb_valid;
  assign trk_evb_wr_idx = vq_evb_valid ? vq_evb_idx : sdat_evb_idx;
  assign trk_evb_wr_data = vq_evb_valid ? vq_evb_data : sdat_evb_data;
  assign trk_evb_wr_strb = vq_evb_valid ? {LINE_BYTES{1'b1}} : sdat_evb_strb;

  // Data buffer
  wire mem_err_valid;
  wire [TRK_W-1:0] mem_err_trk;
  wire [1:0] mem_err_resp;
  wire udat_err_valid;
  wire [TRK_W-1:0] udat_err_trk;
  wire [CORE_W-1:0] udat_err_core;

  kl_trk_buf #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .axim_r_valid(axim_r_valid),
      .axim_r_id(axim_r_id),
      .axim_r_beat(axim_r_beat),
      .axim_r_data(axim_r_data),
      .axim_r_err(axim_r_err),
      .axim_r_resp(axim_r_resp),
      .fab_udat_valid(fab_udat_valid),
      .fab_udat_flit(fab_udat_flit),
      .fab_udat_core(fab_udat_core),
      .udat_expect(udat_expect),
      .udat_mask_all(udat_mask_all),
      .udat_evb(udat_evb),
      .evb_idx_all(evb_idx_all),
      .buf_wr_valid(buf_wr_valid),
      .buf_wr_trk(buf_wr_trk),
      .buf_wr_r(buf_wr_r),
      .buf_wr_err(buf_wr_err),
      .mem_err_valid(mem_err_valid),
      .mem_err_trk(mem_err_trk),
      .mem_err_resp(mem_err_resp),
      .udat_err_valid(udat_err_valid),
      .udat_err_trk(udat_err_trk),
      .udat_err_core(udat_err_core),
      .trk_evb_wr_valid(vq_evb_valid),
      .trk_evb_wr_idx(vq_evb_idx),
      .trk_evb_wr_data(vq_evb_data),
      .evb_trk_wr_ready(evb_trk_wr_ready),
      .evb_wr_done_valid(evb_wr_done_valid),
      .evb_wr_done_trk(evb_wr_done_trk),
      .evb_fifo_busy(evb_fifo_busy),
      .rd_valid(buf_rd_valid),
      .rd_trk(buf_rd_trk),
      .rd_to_arr(buf_rd_out[0]),
      .rd_to_dout(buf_rd_out[1]),
      .rd_err(buf_rd_out[2]),
      .rd_set(buf_rd_out[3+:SET_W]),
      .rd_way(buf_rd_out[3+SET_W+:WAY_W]),
      .rd_dtag(buf_rd_out[3+SET_W+WAY_W+:DTAG_W]),
      .rd_ready(buf_rd_ready),
      .trk_dat_wr_valid(trk_dat_wr_valid),
      .trk_dat_wr_set(trk_dat_wr_set),
      .trk_dat_wr_way(trk_dat_wr_way),
      .trk_dat_wr_trk(trk_dat_wr_trk),
      .trk_dat_wr_data(trk_dat_wr_data),
      .dat_trk_wr_ready(dat_trk_wr_ready),
      .trk_dout_valid(trk_dout_valid),
      .trk_dout_tag(trk_dout_tag),
      .trk_dout_data(trk_dout_data),
      .trk_dout_err(trk_dout_err),
      .dout_trk_ready(dout_trk_ready),
      .out_release_valid(out_release_valid),
      .dout_acc_valid(dout_acc_valid)
  );

  // A failed fill returns its way to invalid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_occ_dec_valid <= 1'b0;
      trk_occ_dec_cls   <= {CLS_W{1'b0}};
    end else begin
      trk_occ_dec_valid <= mem_err_valid & own_valid[mem_err_trk];
      trk_occ_dec_cls   <= cls_all[mem_err_trk*CLS_W+:CLS_W];
    end
  end

  // Error events wait one deep per source and leave one per cycle
  reg mem_pend;
  reg [TRK_W-1:0] mem_pend_trk;
  reg [1:0] mem_pend_resp;
  reg ack_pend;
  reg [TRK_W-1:0] ack_pend_trk;
  reg [CORE_W-1:0] ack_pend_core;
  reg udat_pend;
  reg [TRK_W-1:0] udat_pend_trk;
  reg [CORE_W-1:0] udat_pend_core;

  wire ack_err = ursp_ack_valid & ~ack_ok;

  // Syndromes: the protocol kind and the core, or the read response. The
  // memory master passes only an error flag, so a failed read is logged as
  // SLVERR whether memory answered SLVERR or DECERR.
  localparam [3:0] PROTO_COMP_ACK = 4'd2;
  localparam [3:0] PROTO_DAT_UP = 4'd4;
  wire [ERR_SYN_W-1:0] ack_syn = {{(4 - CORE_W) {1'b0}}, ack_pend_core, PROTO_COMP_ACK};
  wire [ERR_SYN_W-1:0] udat_syn = {{(4 - CORE_W) {1'b0}}, udat_pend_core, PROTO_DAT_UP};
  wire send_mem = mem_pend;
  wire send_ack = ack_pend & ~mem_pend;
  wire send_udat = udat_pend & ~mem_pend & ~ack_pend;
  wire [TRK_W-1:0] err_trk = send_mem ? mem_pend_trk : (send_ack ? ack_pend_trk : udat_pend_trk);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_pend <= 1'b0;
      mem_pend_trk <= {TRK_W{1'b0}};
      mem_pend_resp <= 2'd0;
      ack_pend <= 1'b0;
      ack_pend_trk <= {TRK_W{1'b0}};
      ack_pend_core <= {CORE_W{1'b0}};
      udat_pend <= 1'b0;
      udat_pend_trk <= {TRK_W{1'b0}};
      udat_pend_core <= {CORE_W{1'b0}};
    end else begin
      if (mem_err_valid) begin
        mem_pend <= 1'b1;
        mem_pend_trk <= mem_err_trk;
        mem_pend_resp <= mem_err_resp;
      end else if (send_mem) begin
        mem_pend <= 1'b0;
      end
      if (ack_err) begin
        ack_pend <= 1'b1;
        ack_pend_trk <= ack_trk;
        ack_pend_core <= ursp_core;
      end else if (send_ack) begin
        ack_pend <= 1'b0;
      end
      if (udat_err_valid) begin
        udat_pend <= 1'b1;
        udat_pend_trk <= udat_err_trk;
        udat_pend_core <= udat_err_core;
      end else if (send_udat) begin
        udat_pend <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_err_valid <= 1'b0;
      trk_err_type  <= ERR_NONE;
      trk_err_set   <= {SET_W{1'b0}};
      trk_err_way   <= {WAY_W{1'b0}};
      trk_err_line  <= {LINE_W{1'b0}};
      trk_err_syn   <= {ERR_SYN_W{1'b0}};
    end else begin
      trk_err_valid <= send_mem | send_ack | send_udat;
      trk_err_type <= send_mem ? ERR_MEM_RD : ERR_PROTOCOL;
      trk_err_set <= send_mem ? set_all[err_trk*SET_W+:SET_W] : {SET_W{1'b0}};
      trk_err_way <= send_mem ? own_way_all[err_trk*WAY_W+:WAY_W] : {WAY_W{1'b0}};
      trk_err_line <= send_mem ? line_all[err_trk*LINE_W+:LINE_W] : {LINE_W{1'b0}};
      trk_err_syn   <= send_mem ? {{(ERR_SYN_W - 2) {1'b0}}, mem_pend_resp} : (send_ack ? ack_syn : udat_syn);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_outputs = ^{unused_inputs, ealloc_trk, commit_trk, drd_trk, tag_trk, retire_out, handle_all,
                          rbrel_out, rbrel_trk};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

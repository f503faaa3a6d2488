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
    trk_cls_open,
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
    trk_mrg_atomic,
    trk_mrg_at,
    trk_mrg_dirty,
    dat_mrg_ready,
    dat_mrg_done_valid,
    dat_mrg_done_trk,
    dat_mrg_done_wrote,
    dat_mrg_done_refetch,
    dat_mrg_done_at_err,
    dat_mrg_done_old,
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
    trk_fwd_pre,
    trk_fwd_valid,
    trk_fwd_tag,
    trk_fwd_data,
    trk_fwd_err,
    dout_fwd_take,
    trk_at_valid,
    trk_at_tag,
    trk_at_old,
    trk_at_err,
    dout_at_ready,
    trk_atom_done,
    trk_atom_err,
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
    trk_vic_gone,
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
  output wire [NUM_CLASSES-1:0] trk_cls_open;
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
  output wire trk_mrg_atomic;
  output wire [AT_W-1:0] trk_mrg_at;
  output wire trk_mrg_dirty;
  input wire dat_mrg_ready;
  input wire dat_mrg_done_valid;
  input wire [TRK_W-1:0] dat_mrg_done_trk;
  input wire dat_mrg_done_wrote;
  input wire dat_mrg_done_refetch;
  input wire dat_mrg_done_at_err;
  input wire [AT_OPND_W-1:0] dat_mrg_done_old;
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
  output wire trk_fwd_pre;
  output wire trk_fwd_valid;
  output wire [DTAG_W-1:0] trk_fwd_tag;
  output wire [LINE_BITS-1:0] trk_fwd_data;
  output wire trk_fwd_err;
  input wire dout_fwd_take;
  output wire trk_at_valid;
  output wire [DTAG_W-1:0] trk_at_tag;
  output wire [AT_OPND_W-1:0] trk_at_old;
  output wire trk_at_err;
  input wire dout_at_ready;
  output wire trk_atom_done;
  output wire trk_atom_err;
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

  // Memory grants and their charges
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
  output wire trk_occ_dec_valid;
  output wire [CLS_W-1:0] trk_occ_dec_cls;
  output wire trk_retire_valid;
  output wire [TRK_W-1:0] trk_retire_idx;
  output wire [TRK_NUM-1:0] trk_vic_gone;
  output wire trk_err_valid;
  output wire [ERR_TYPE_W-1:0] trk_err_type;
  output wire [SET_W-1:0] trk_err_set;
  output wire [WAY_W-1:0] trk_err_way;
  output wire [LINE_W-1:0] trk_err_line;
  output wire [ERR_SYN_W-1:0] trk_err_syn;

  localparam BUF_PW = 3 + SET_W + WAY_W + DTAG_W;

  // Not used here: allocation takes the pool's one-hot offer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{ing_alloc_trk, pipe_res_vic_cls_p4, ursp_flit[URSP_OP_LSB],
                         ursp_flit[URSP_SLICE_LSB+:MSG_SLICE_W], ursp_flit[URSP_SHARED_BIT],
                         ursp_flit[URSP_DATA_BIT], fab_udat_flit[UDAT_SLICE_LSB+:MSG_SLICE_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Tracker entries, pools and chains. The active flags are read by the
  // bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_NUM-1:0] active;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRK_NUM-1:0] own_valid = trk_own_valid;
  wire [TRK_NUM*SET_W-1:0] set_all = trk_own_set;
  wire [TRK_NUM*WAY_W-1:0] own_way_all = trk_own_way;
  wire [TRK_NUM*LINE_W-1:0] line_all;
  wire [TRK_NUM*CLS_W-1:0] cls_all;
  wire [TRK_NUM*CORE_W-1:0] core_all;
  wire [TRK_NUM*MSG_RID_W-1:0] rid_all;
  wire [TRK_NUM*SRC_W-1:0] src_all;
  wire [TRK_NUM*EVB_W-1:0] evb_idx_all;
  wire [TRK_NUM*LINE_W-1:0] evb_line_all;
  wire [TRK_NUM-1:0] udat_expect;
  wire [TRK_NUM*NUM_CORES-1:0] udat_mask_all;
  wire [TRK_NUM-1:0] udat_evb;
  wire [TRK_NUM-1:0] udat_arr;
  wire [TRK_NUM*STQ_HANDLE_W-1:0] handle_all;
  wire [TRK_NUM-1:0] rq_sdat;
  wire [TRK_NUM-1:0] sdat_to_evb;
  wire [TRK_NUM-1:0] rq_stc;
  wire [TRK_NUM*2-1:0] stc_resp_all;
  wire [TRK_NUM-1:0] gnt_sdat;
  wire [TRK_NUM-1:0] gnt_stc;

  wire [TRK_NUM-1:0] rq_drsp;
  wire [TRK_NUM-1:0] rq_snp;
  wire [TRK_NUM-1:0] rq_mem;
  wire [TRK_NUM-1:0] mem_rd_all;
  wire [TRK_NUM-1:0] mem_wr_all;
  wire [TRK_NUM-1:0] rq_ealloc;
  wire [TRK_NUM-1:0] rq_commit;
  wire [TRK_NUM-1:0] rq_dat_rd;
  wire [TRK_NUM-1:0] dat_rd_evb;
  wire [TRK_NUM-1:0] dat_rd_scrub;
  wire [TRK_NUM-1:0] rq_buf;
  wire [TRK_NUM-1:0] rq_tag;
  wire [TRK_NUM-1:0] rq_retire;
  wire [TRK_NUM-1:0] rq_rbrel;

  wire [TRK_NUM*DRSP_OP_W-1:0] drsp_op_all;
  wire [TRK_NUM*SNP_OP_W-1:0] snp_op_all;
  wire [TRK_NUM*LINE_W-1:0] snp_line_all;
  wire [TRK_NUM*NUM_CORES-1:0] snp_mask_all;
  wire [TRK_NUM-1:0] snp_backinv_all;
  wire [TRK_NUM-1:0] commit_drop_all;
  wire [TRK_NUM*DDAT_OP_W-1:0] data_op_all;
  wire [TRK_NUM-1:0] buf_to_arr_all;
  wire [TRK_NUM-1:0] buf_to_dout_all;
  wire [TRK_NUM-1:0] r_err_all;
  wire [TRK_NUM*TE_DATA_W-1:0] fin_all;

  wire [TRK_NUM-1:0] gnt_drsp;
  wire [TRK_NUM-1:0] gnt_snp;
  wire [TRK_NUM-1:0] gnt_mem;
  wire [TRK_NUM-1:0] gnt_ealloc;
  wire [TRK_NUM-1:0] gnt_commit;
  wire [TRK_NUM-1:0] gnt_dat_rd;
  wire [TRK_NUM-1:0] gnt_buf;
  wire [TRK_NUM-1:0] gnt_tag;
  wire [TRK_NUM-1:0] retiring;
  wire [TRK_NUM-1:0] gnt_rbrel;

  wire ack_ok;
  wire sdat_evb_fire;
  wire [TRK_W-1:0] sdat_evb_trk;
  wire buf_wr_valid;
  wire [TRK_W-1:0] buf_wr_trk;
  wire buf_wr_r;
  wire buf_wr_fwd;
  wire buf_wr_arr;
  wire [TRK_NUM-1:0] arr_ok_all;
  wire [TRK_NUM-1:0] fwd_ok_all;
  wire [TRK_NUM*DTAG_W-1:0] dout_tag_all;
  wire buf_wr_err;
  wire evb_wr_done_valid;
  wire [TRK_W-1:0] evb_wr_done_trk;
  wire wq_take_valid;
  wire [TRK_W-1:0] wq_take_trk;
  wire out_release_valid;
  wire [TRK_W-1:0] out_release_trk;
  wire dout_acc_valid;

  // Atomic operands and answers
  wire [TRK_NUM-1:0] at_op_all;
  wire [TRK_NUM-1:0] at_expect_all;
  wire [TRK_NUM-1:0] at_ready_all;
  wire [TRK_NUM-1:0] rq_aerr;
  wire [TRK_NUM-1:0] gnt_aerr;
  wire [TRK_NUM-1:0] mrg_dirty_all;
  wire [TRK_NUM-1:0] refetch_all;
  wire [TRK_NUM-1:0] reran_all;
  wire [TRK_NUM*CLS_W-1:0] inv_cls_all;
  wire at_in_valid;
  wire [TRK_W-1:0] at_in_trk;
  wire at_in_bad;
  wire at_wr_valid;
  wire [TRK_W-1:0] at_wr_trk;
  wire [AT_W-1:0] at_wr_data;
  wire at_err_valid;
  wire [3:0] at_err_kind;
  wire [CORE_W-1:0] at_err_core;
  wire [TRK_W-1:0] at_err_trk;
  wire ans_done_valid;
  wire [TRK_W-1:0] ans_done_trk;
  wire ans_done_direct;
  wire [TRK_W-1:0] ans_flight_trk;
  wire at_mrg_room;
  wire at_mrg_fire;

  kl_trk_table #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_quota(cfg_quota),
      .trk_free_valid(trk_free_valid),
      .trk_free_idx(trk_free_idx),
      .trk_cls_open(trk_cls_open),
      .ing_alloc_valid(ing_alloc_valid),
      .ing_alloc_pool(ing_alloc_pool),
      .ing_alloc_op(ing_alloc_op),
      .ing_alloc_src(ing_alloc_src),
      .ing_alloc_line(ing_alloc_line),
      .ing_alloc_cls(ing_alloc_cls),
      .ing_alloc_core(ing_alloc_core),
      .ing_alloc_rid(ing_alloc_rid),
      .ing_alloc_way(ing_alloc_way),
      .stq_adm_full(stq_adm_full),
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
      .trk_set_block_valid(trk_set_block_valid),
      .trk_set_block_set(trk_set_block_set),
      .trk_set_block_trk(trk_set_block_trk),
      .pipe_cmp_valid_p1(pipe_cmp_valid_p1),
      .pipe_cmp_line_p1(pipe_cmp_line_p1),
      .pipe_cmp_trk_p1(pipe_cmp_trk_p1),
      .trk_cmp_hit_p2(trk_cmp_hit_p2),
      .trk_cmp_pred_p2(trk_cmp_pred_p2),
      .pipe_res_valid_p4(pipe_res_valid_p4),
      .pipe_res_trk_p4(pipe_res_trk_p4),
      .pipe_res_kind_p4(pipe_res_kind_p4),
      .pipe_res_act_p4(pipe_res_act_p4),
      .pipe_res_way_p4(pipe_res_way_p4),
      .pipe_res_entry_p4(pipe_res_entry_p4),
      .pipe_res_data_op_p4(pipe_res_data_op_p4),
      .pipe_res_snp_mask_p4(pipe_res_snp_mask_p4),
      .pipe_res_vic_valid_p4(pipe_res_vic_valid_p4),
      .pipe_res_vic_line_p4(pipe_res_vic_line_p4),
      .pipe_res_vic_dirty_p4(pipe_res_vic_dirty_p4),
      .pipe_res_vic_evb_p4(pipe_res_vic_evb_p4),
      .pipe_res_vic_mask_p4(pipe_res_vic_mask_p4),
      .pipe_res_pred_p4(pipe_res_pred_p4),
      .pipe_res_evb_p4(pipe_res_evb_p4),
      .ursp_ack_valid(ursp_ack_valid),
      .ack_trk(ursp_flit[URSP_TRK_LSB+:MSG_TRK_W]),
      .ursp_core(ursp_core),
      .ack_match(ack_ok),
      .dat_rsp_valid_d4(dat_rsp_valid_d4),
      .dat_rsp_tag_d4(dat_rsp_tag_d4),
      .dat_rsp_ue_d4(dat_rsp_ue_d4),
      .dat_rsp_ce_d4(dat_rsp_ce_d4),
      .trk_d4_line(trk_d4_line),
      .dat_wr_done_valid(dat_wr_done_valid),
      .dat_wr_done_trk(dat_wr_done_trk),
      .dat_mrg_done_valid(dat_mrg_done_valid),
      .dat_mrg_done_trk(dat_mrg_done_trk),
      .dat_mrg_done_wrote(dat_mrg_done_wrote),
      .dat_mrg_done_refetch(dat_mrg_done_refetch),
      .at_in_valid(at_in_valid),
      .at_in_trk(at_in_trk),
      .at_in_bad(at_in_bad),
      .gnt_aerr(gnt_aerr),
      .ans_done_valid(ans_done_valid),
      .ans_done_trk(ans_done_trk),
      .ans_done_direct(ans_done_direct),
      .ans_flight_trk(ans_flight_trk),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .snp_done_data(snp_done_data),
      .snp_done_keep(snp_done_keep),
      .evb_take_valid(trk_evb_alloc_valid & evb_alloc_ready),
      .evb_alloc_idx(evb_alloc_idx),
      .evb_free_valid(evb_free_valid),
      .evb_free_idx(evb_free_idx),
      .evb_free_err(evb_free_err),
      .sdat_evb_fire(sdat_evb_fire),
      .sdat_evb_trk(sdat_evb_trk),
      .buf_wr_valid(buf_wr_valid),
      .buf_wr_trk(buf_wr_trk),
      .buf_wr_r(buf_wr_r),
      .buf_wr_fwd(buf_wr_fwd),
      .buf_wr_arr(buf_wr_arr),
      .buf_wr_err(buf_wr_err),
      .evb_wr_done_valid(evb_wr_done_valid),
      .evb_wr_done_trk(evb_wr_done_trk),
      .wq_take_valid(wq_take_valid),
      .wq_take_trk(wq_take_trk),
      .out_release_valid(out_release_valid),
      .dout_acc_valid(dout_acc_valid),
      .dat_wr_trk(out_release_trk),
      .gnt_drsp(gnt_drsp),
      .gnt_snp(gnt_snp),
      .gnt_mem(gnt_mem),
      .gnt_ealloc(gnt_ealloc),
      .gnt_commit(gnt_commit),
      .gnt_dat_rd(gnt_dat_rd),
      .gnt_buf(gnt_buf),
      .gnt_tag(gnt_tag),
      .retiring(retiring),
      .gnt_rbrel(gnt_rbrel),
      .gnt_sdat(gnt_sdat),
      .gnt_stc(gnt_stc),
      .trk_retire_valid(trk_retire_valid),
      .trk_retire_idx(trk_retire_idx),
      .trk_mnt_active(trk_mnt_active),
      .trk_scrub_active(trk_scrub_active),
      .active(active),
      .trk_own_valid(trk_own_valid),
      .trk_own_set(trk_own_set),
      .trk_own_way(trk_own_way),
      .line_all(line_all),
      .cls_all(cls_all),
      .core_all(core_all),
      .rid_all(rid_all),
      .src_all(src_all),
      .evb_idx_all(evb_idx_all),
      .evb_line_all(evb_line_all),
      .udat_expect(udat_expect),
      .udat_mask_all(udat_mask_all),
      .udat_evb(udat_evb),
      .udat_arr(udat_arr),
      .rq_drsp(rq_drsp),
      .rq_snp(rq_snp),
      .rq_mem(rq_mem),
      .mem_rd_all(mem_rd_all),
      .mem_wr_all(mem_wr_all),
      .rq_ealloc(rq_ealloc),
      .rq_commit(rq_commit),
      .rq_dat_rd(rq_dat_rd),
      .dat_rd_evb(dat_rd_evb),
      .dat_rd_scrub(dat_rd_scrub),
      .rq_buf(rq_buf),
      .rq_tag(rq_tag),
      .rq_retire(rq_retire),
      .rq_rbrel(rq_rbrel),
      .rq_sdat(rq_sdat),
      .rq_stc(rq_stc),
      .drsp_op_all(drsp_op_all),
      .snp_op_all(snp_op_all),
      .snp_line_all(snp_line_all),
      .snp_mask_all(snp_mask_all),
      .snp_backinv_all(snp_backinv_all),
      .commit_drop_all(commit_drop_all),
      .data_op_all(data_op_all),
      .buf_to_arr_all(buf_to_arr_all),
      .buf_to_dout_all(buf_to_dout_all),
      .r_err_all(r_err_all),
      .fwd_ok_all(fwd_ok_all),
      .arr_ok_all(arr_ok_all),
      .fin_all(fin_all),
      .sdat_to_evb(sdat_to_evb),
      .stc_resp_all(stc_resp_all),
      .at_op_all(at_op_all),
      .at_expect_all(at_expect_all),
      .at_ready_all(at_ready_all),
      .rq_aerr(rq_aerr),
      .mrg_dirty_all(mrg_dirty_all),
      .refetch_all(refetch_all),
      .reran_all(reran_all),
      .vic_gone_all(trk_vic_gone),
      .inv_cls_all(inv_cls_all)
  );

  // Note an unheld atomic hit with its operand in, which the entry answers by
  // asking for its merge at once
  reg fast_valid;
  reg [TRK_W-1:0] fast_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_valid <= 1'b0;
      fast_trk   <= {TRK_W{1'b0}};
    end else begin
      fast_valid <= pipe_res_valid_p4 & (pipe_res_act_p4 == ACT_AT_HIT) &
          ~(|pipe_res_snp_mask_p4) & at_ready_all[pipe_res_trk_p4];
      fast_trk <= pipe_res_trk_p4;
    end
  end

  // Request ports
  wire evb_fifo_busy;
  wire buf_rd_valid;
  wire buf_rd_ready;
  wire [TRK_W-1:0] buf_rd_trk;
  wire [BUF_PW-1:0] buf_rd_out;

  kl_trk_req #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_slice_id(cfg_slice_id),
      .core_all(core_all),
      .rid_all(rid_all),
      .src_all(src_all),
      .handle_all(handle_all),
      .line_all(line_all),
      .set_all(set_all),
      .own_way_all(own_way_all),
      .evb_idx_all(evb_idx_all),
      .evb_line_all(evb_line_all),
      .rq_drsp(rq_drsp),
      .drsp_op_all(drsp_op_all),
      .rq_snp(rq_snp),
      .snp_op_all(snp_op_all),
      .snp_line_all(snp_line_all),
      .snp_mask_all(snp_mask_all),
      .snp_backinv_all(snp_backinv_all),
      .rq_mem(rq_mem),
      .mem_rd_all(mem_rd_all),
      .mem_wr_all(mem_wr_all),
      .cls_all(cls_all),
      .mbw_allow(mbw_allow),
      .rq_ealloc(rq_ealloc),
      .rq_commit(rq_commit),
      .commit_drop_all(commit_drop_all),
      .rq_dat_rd(rq_dat_rd),
      .dat_rd_evb(dat_rd_evb),
      .dat_rd_scrub(dat_rd_scrub),
      .data_op_all(data_op_all),
      .evb_fifo_busy(evb_fifo_busy),
      .rq_buf(rq_buf),
      .buf_to_arr_all(buf_to_arr_all),
      .buf_to_dout_all(buf_to_dout_all),
      .r_err_all(r_err_all),
      .rq_tag(rq_tag),
      .fin_all(fin_all),
      .rq_retire(rq_retire),
      .rq_rbrel(rq_rbrel),
      .gnt_drsp(gnt_drsp),
      .gnt_snp(gnt_snp),
      .gnt_mem(gnt_mem),
      .gnt_ealloc(gnt_ealloc),
      .gnt_commit(gnt_commit),
      .gnt_dat_rd(gnt_dat_rd),
      .gnt_buf(gnt_buf),
      .gnt_tag(gnt_tag),
      .retiring(retiring),
      .gnt_rbrel(gnt_rbrel),
      .slice_drsp_valid(slice_drsp_valid),
      .slice_drsp_core(slice_drsp_core),
      .slice_drsp_flit(slice_drsp_flit),
      .fab_drsp_ready(fab_drsp_ready),
      .trk_snp_job_valid(trk_snp_job_valid),
      .trk_snp_job_trk(trk_snp_job_trk),
      .trk_snp_job_op(trk_snp_job_op),
      .trk_snp_job_line(trk_snp_job_line),
      .trk_snp_job_mask(trk_snp_job_mask),
      .trk_snp_job_backinv(trk_snp_job_backinv),
      .snp_job_ready(snp_job_ready),
      .trk_ar_valid(trk_ar_valid),
      .trk_ar_id(trk_ar_id),
      .trk_ar_line(trk_ar_line),
      .axim_ar_ready(axim_ar_ready),
      .mbw_gnt_valid(mbw_gnt_valid),
      .mbw_gnt_cls(mbw_gnt_cls),
      .mbw_gnt_rd(mbw_gnt_rd),
      .mbw_gnt_wr(mbw_gnt_wr),
      .mbw_gnt_trk(mbw_gnt_trk),
      .mbw_ask_cls(mbw_ask_cls),
      .trk_evb_alloc_valid(trk_evb_alloc_valid),
      .trk_evb_alloc_line(trk_evb_alloc_line),
      .evb_alloc_ready(evb_alloc_ready),
      .trk_evb_commit_valid(trk_evb_commit_valid),
      .trk_evb_commit_idx(trk_evb_commit_idx),
      .trk_evb_commit_drop(trk_evb_commit_drop),
      .trk_dat_rd_valid(trk_dat_rd_valid),
      .trk_dat_rd_set(trk_dat_rd_set),
      .trk_dat_rd_way(trk_dat_rd_way),
      .trk_dat_rd_tag(trk_dat_rd_tag),
      .dat_trk_rd_ready(dat_trk_rd_ready),
      .buf_rd_valid(buf_rd_valid),
      .buf_rd_trk(buf_rd_trk),
      .buf_rd_out(buf_rd_out),
      .buf_rd_ready(buf_rd_ready),
      .trk_tag_wr_valid(trk_tag_wr_valid),
      .trk_tag_wr_set(trk_tag_wr_set),
      .trk_tag_wr_way(trk_tag_wr_way),
      .trk_tag_wr_entry(trk_tag_wr_entry),
      .tag_trk_wr_ready(tag_trk_wr_ready),
      .trk_retire_valid(trk_retire_valid),
      .trk_retire_idx(trk_retire_idx),
      .trk_rb_release(trk_rb_release),
      .dout_tag_all(dout_tag_all)
  );

  // Stash store, device line reads and completions. Stash operations take
  // general trackers, so the queue head is written into the offered general
  // tracker in every cycle. The late allocation strobe then reaches neither
  // the handles nor the RAM, and a slot whose tracker takes another request
  // is never read.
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
      .adm_valid(trk_free_valid[POOL_GEN]),
      .adm_trk(trk_free_idx[POOL_GEN*TRK_W+:TRK_W]),
      .adm_handle(stq_adm_handle),
      .adm_strb(stq_adm_strb),
      .adm_data(stq_adm_data),
      .handle_all(handle_all),
      .rq_sdat(rq_sdat),
      .sdat_to_evb(sdat_to_evb),
      .sdat_evb_idx(evb_idx_all),
      .sdat_set(set_all),
      .sdat_way(own_way_all),
      .sdat_atomic(at_op_all),
      .sdat_dirty(mrg_dirty_all),
      .gnt_sdat(gnt_sdat),
      .at_wr_valid(at_wr_valid),
      .at_wr_trk(at_wr_trk),
      .at_wr_data(at_wr_data),
      .at_mrg_room(at_mrg_room),
      .at_mrg_fire(at_mrg_fire),
      .fast_valid(fast_valid),
      .fast_trk(fast_trk),
      .trk_mrg_valid(trk_mrg_valid),
      .trk_mrg_set(trk_mrg_set),
      .trk_mrg_way(trk_mrg_way),
      .trk_mrg_trk(trk_mrg_trk),
      .trk_mrg_full(trk_mrg_full),
      .trk_mrg_strb(trk_mrg_strb),
      .trk_mrg_data(trk_mrg_data),
      .trk_mrg_atomic(trk_mrg_atomic),
      .trk_mrg_at(trk_mrg_at),
      .trk_mrg_dirty(trk_mrg_dirty),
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
      .fwd_ok_all(fwd_ok_all),
      .arr_ok_all(arr_ok_all),
      .dout_tag_all(dout_tag_all),
      .trk_fwd_pre(trk_fwd_pre),
      .trk_fwd_valid(trk_fwd_valid),
      .trk_fwd_tag(trk_fwd_tag),
      .trk_fwd_data(trk_fwd_data),
      .trk_fwd_err(trk_fwd_err),
      .dout_fwd_take(dout_fwd_take),
      .fab_udat_valid(fab_udat_valid & ~fab_udat_flit[UDAT_KIND_BIT]),
      .fab_udat_flit(fab_udat_flit),
      .fab_udat_core(fab_udat_core),
      .udat_expect(udat_expect),
      .udat_mask_all(udat_mask_all),
      .udat_evb(udat_evb),
      .udat_arr(udat_arr),
      .evb_idx_all(evb_idx_all),
      .set_all(set_all),
      .own_way_all(own_way_all),
      .buf_wr_valid(buf_wr_valid),
      .buf_wr_trk(buf_wr_trk),
      .buf_wr_r(buf_wr_r),
      .buf_wr_fwd(buf_wr_fwd),
      .buf_wr_arr(buf_wr_arr),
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
      .wq_take_valid(wq_take_valid),
      .wq_take_trk(wq_take_trk),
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
      .out_release_trk(out_release_trk),
      .dout_acc_valid(dout_acc_valid)
  );

  // Atomic operands from DAT up
  kl_trk_opnd #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_opnd (
      .clk(clk),
      .rst_n(rst_n),
      .fab_udat_valid(fab_udat_valid),
      .fab_udat_flit(fab_udat_flit),
      .fab_udat_core(fab_udat_core),
      .at_expect_all(at_expect_all),
      .core_all(core_all),
      .at_in_valid(at_in_valid),
      .at_in_trk(at_in_trk),
      .at_in_bad(at_in_bad),
      .at_wr_valid(at_wr_valid),
      .at_wr_trk(at_wr_trk),
      .at_wr_data(at_wr_data),
      .at_err_valid(at_err_valid),
      .at_err_kind(at_err_kind),
      .at_err_core(at_err_core),
      .at_err_trk(at_err_trk)
  );

  // Answer a second uncorrectable word in a re-run's line with the error
  // flag, because the request does not run again
  wire mrg_stuck = dat_mrg_done_refetch & reran_all[dat_mrg_done_trk];

  // Atomic answers toward data out
  kl_trk_ans #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_ans (
      .clk(clk),
      .rst_n(rst_n),
      .core_all(core_all),
      .rid_all(rid_all),
      .trk_mrg_valid(trk_mrg_valid),
      .trk_mrg_trk(trk_mrg_trk),
      .trk_mrg_atomic(trk_mrg_atomic),
      .dat_mrg_ready(dat_mrg_ready),
      .dat_mrg_done_valid(dat_mrg_done_valid),
      .dat_mrg_done_trk(dat_mrg_done_trk),
      .dat_mrg_done_refetch(dat_mrg_done_refetch & ~mrg_stuck),
      .dat_mrg_done_at_err(dat_mrg_done_at_err | mrg_stuck),
      .dat_mrg_done_old(dat_mrg_done_old),
      .at_mrg_fire(at_mrg_fire),
      .at_mrg_room(at_mrg_room),
      .rq_aerr(rq_aerr),
      .gnt_aerr(gnt_aerr),
      .ans_done_valid(ans_done_valid),
      .ans_done_trk(ans_done_trk),
      .ans_done_direct(ans_done_direct),
      .ans_flight_trk(ans_flight_trk),
      .trk_at_valid(trk_at_valid),
      .trk_at_tag(trk_at_tag),
      .trk_at_old(trk_at_old),
      .trk_at_err(trk_at_err),
      .dout_at_ready(dout_at_ready),
      .trk_atom_done(trk_atom_done),
      .trk_atom_err(trk_atom_err)
  );

  // Name the class of the way a refetch invalidates, by its finish write.
  // The tag port grants one tracker at a time, so the class is an AND-OR of
  // the one-hot grant rather than a priority search.
  wire [TRK_NUM-1:0] inv_bit = gnt_tag & refetch_all;
  wire inv_valid = |inv_bit;
  reg [CLS_W-1:0] inv_cls;
  integer inv_t;

  always @* begin
    inv_cls = {CLS_W{1'b0}};
    for (inv_t = 0; inv_t < TRK_NUM; inv_t = inv_t + 1) begin
      inv_cls = inv_cls | ({CLS_W{inv_bit[inv_t]}} & inv_cls_all[inv_t*CLS_W+:CLS_W]);
    end
  end

  // Occupancy returns and error log
  wire ack_err = ursp_ack_valid & ~ack_ok;

  kl_trk_err #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .own_valid(own_valid),
      .cls_all(cls_all),
      .set_all(set_all),
      .own_way_all(own_way_all),
      .line_all(line_all),
      .mem_err_valid(mem_err_valid),
      .mem_err_trk(mem_err_trk),
      .mem_err_resp(mem_err_resp),
      .ack_err(ack_err),
      .ack_trk(ursp_flit[URSP_TRK_LSB+:MSG_TRK_W]),
      .ack_core(ursp_core),
      .udat_err_valid(udat_err_valid),
      .udat_err_trk(udat_err_trk),
      .udat_err_core(udat_err_core),
      .at_err_valid(at_err_valid),
      .at_err_kind(at_err_kind),
      .at_err_core(at_err_core),
      .at_err_trk(at_err_trk),
      .inv_valid(inv_valid),
      .inv_cls(inv_cls),
      .trk_occ_dec_valid(trk_occ_dec_valid),
      .trk_occ_dec_cls(trk_occ_dec_cls),
      .trk_err_valid(trk_err_valid),
      .trk_err_type(trk_err_type),
      .trk_err_set(trk_err_set),
      .trk_err_way(trk_err_way),
      .trk_err_line(trk_err_line),
      .trk_err_syn(trk_err_syn)
  );

endmodule

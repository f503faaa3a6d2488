// Tracker table

module kl_trk_table #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_quota,
    trk_free_valid,
    trk_free_idx,
    trk_cls_open,
    ing_alloc_valid,
    ing_alloc_pool,
    ing_alloc_op,
    ing_alloc_src,
    ing_alloc_line,
    ing_alloc_cls,
    ing_alloc_core,
    ing_alloc_rid,
    ing_alloc_way,
    stq_adm_full,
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
    pipe_res_pred_p4,
    pipe_res_evb_p4,
    ursp_ack_valid,
    ack_trk,
    ursp_core,
    ack_match,
    dat_rsp_valid_d4,
    dat_rsp_tag_d4,
    dat_rsp_ue_d4,
    dat_rsp_ce_d4,
    trk_d4_line,
    dat_wr_done_valid,
    dat_wr_done_trk,
    dat_mrg_done_valid,
    dat_mrg_done_trk,
    dat_mrg_done_wrote,
    dat_mrg_done_refetch,
    at_in_valid,
    at_in_trk,
    at_in_bad,
    gnt_aerr,
    ans_done_valid,
    ans_done_trk,
    ans_done_direct,
    ans_flight_trk,
    snp_done_valid,
    snp_done_trk,
    snp_done_data,
    snp_done_keep,
    evb_take_valid,
    evb_alloc_idx,
    evb_free_valid,
    evb_free_idx,
    evb_free_err,
    sdat_evb_fire,
    sdat_evb_trk,
    buf_wr_valid,
    buf_wr_trk,
    buf_wr_r,
    buf_wr_fwd,
    buf_wr_arr,
    buf_wr_err,
    evb_wr_done_valid,
    evb_wr_done_trk,
    wq_take_valid,
    wq_take_trk,
    out_release_valid,
    dout_acc_valid,
    dat_wr_trk,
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
    gnt_sdat,
    gnt_stc,
    trk_retire_valid,
    trk_retire_idx,
    trk_mnt_active,
    trk_scrub_active,
    active,
    trk_own_valid,
    trk_own_set,
    trk_own_way,
    line_all,
    cls_all,
    core_all,
    rid_all,
    src_all,
    evb_idx_all,
    evb_line_all,
    udat_expect,
    udat_mask_all,
    udat_evb,
    udat_arr,
    rq_drsp,
    rq_snp,
    rq_mem,
    mem_rd_all,
    mem_wr_all,
    rq_ealloc,
    rq_commit,
    rq_dat_rd,
    dat_rd_evb,
    dat_rd_scrub,
    rq_buf,
    rq_tag,
    rq_retire,
    rq_rbrel,
    rq_sdat,
    rq_stc,
    drsp_op_all,
    snp_op_all,
    snp_line_all,
    snp_mask_all,
    snp_backinv_all,
    commit_drop_all,
    data_op_all,
    buf_to_arr_all,
    buf_to_dout_all,
    r_err_all,
    fwd_ok_all,
    arr_ok_all,
    fin_all,
    sdat_to_evb,
    stc_resp_all,
    at_op_all,
    at_expect_all,
    at_ready_all,
    rq_aerr,
    mrg_dirty_all,
    refetch_all,
    reran_all,
    vic_gone_all,
    inv_cls_all
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CLASSES*QUOTA_W-1:0] cfg_quota;
  output wire [2:0] trk_free_valid;
  output wire [3*TRK_W-1:0] trk_free_idx;
  output wire [NUM_CLASSES-1:0] trk_cls_open;
  input wire ing_alloc_valid;
  input wire [POOL_W-1:0] ing_alloc_pool;
  input wire [OP_W-1:0] ing_alloc_op;
  input wire [SRC_W-1:0] ing_alloc_src;
  input wire [LINE_W-1:0] ing_alloc_line;
  input wire [CLS_W-1:0] ing_alloc_cls;
  input wire [CORE_W-1:0] ing_alloc_core;
  input wire [MSG_RID_W-1:0] ing_alloc_rid;
  input wire [WAY_W-1:0] ing_alloc_way;
  input wire stq_adm_full;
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
  input wire pipe_cmp_valid_p1;
  input wire [LINE_W-1:0] pipe_cmp_line_p1;
  input wire [TRK_W-1:0] pipe_cmp_trk_p1;
  output wire trk_cmp_hit_p2;
  output wire [TRK_W-1:0] trk_cmp_pred_p2;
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
  input wire [TRK_W-1:0] pipe_res_pred_p4;
  input wire [EVB_W-1:0] pipe_res_evb_p4;
  input wire ursp_ack_valid;
  input wire [TRK_W-1:0] ack_trk;
  input wire [CORE_W-1:0] ursp_core;
  output wire ack_match;
  input wire dat_rsp_valid_d4;
  input wire [DTAG_W-1:0] dat_rsp_tag_d4;
  input wire dat_rsp_ue_d4;
  input wire dat_rsp_ce_d4;
  output wire [LINE_W-1:0] trk_d4_line;
  input wire dat_wr_done_valid;
  input wire [TRK_W-1:0] dat_wr_done_trk;
  input wire dat_mrg_done_valid;
  input wire [TRK_W-1:0] dat_mrg_done_trk;
  input wire dat_mrg_done_wrote;
  input wire dat_mrg_done_refetch;
  input wire at_in_valid;
  input wire [TRK_W-1:0] at_in_trk;
  input wire at_in_bad;
  input wire [TRK_NUM-1:0] gnt_aerr;
  input wire ans_done_valid;
  input wire [TRK_W-1:0] ans_done_trk;
  input wire ans_done_direct;
  input wire [TRK_W-1:0] ans_flight_trk;
  input wire snp_done_valid;
  input wire [TRK_W-1:0] snp_done_trk;
  input wire snp_done_data;
  input wire [NUM_CORES-1:0] snp_done_keep;
  input wire evb_take_valid;
  input wire [EVB_W-1:0] evb_alloc_idx;
  input wire evb_free_valid;
  input wire [EVB_W-1:0] evb_free_idx;
  input wire evb_free_err;
  input wire sdat_evb_fire;
  input wire [TRK_W-1:0] sdat_evb_trk;
  input wire buf_wr_valid;
  input wire [TRK_W-1:0] buf_wr_trk;
  input wire buf_wr_r;
  input wire buf_wr_fwd;
  input wire buf_wr_arr;
  input wire buf_wr_err;
  input wire evb_wr_done_valid;
  input wire [TRK_W-1:0] evb_wr_done_trk;
  input wire wq_take_valid;
  input wire [TRK_W-1:0] wq_take_trk;
  input wire out_release_valid;
  input wire dout_acc_valid;
  input wire [TRK_W-1:0] dat_wr_trk;
  input wire [TRK_NUM-1:0] gnt_drsp;
  input wire [TRK_NUM-1:0] gnt_snp;
  input wire [TRK_NUM-1:0] gnt_mem;
  input wire [TRK_NUM-1:0] gnt_ealloc;
  input wire [TRK_NUM-1:0] gnt_commit;
  input wire [TRK_NUM-1:0] gnt_dat_rd;
  input wire [TRK_NUM-1:0] gnt_buf;
  input wire [TRK_NUM-1:0] gnt_tag;
  input wire [TRK_NUM-1:0] retiring;
  input wire [TRK_NUM-1:0] gnt_rbrel;
  input wire [TRK_NUM-1:0] gnt_sdat;
  input wire [TRK_NUM-1:0] gnt_stc;
  input wire trk_retire_valid;
  input wire [TRK_W-1:0] trk_retire_idx;
  output wire trk_mnt_active;
  output wire trk_scrub_active;
  output wire [TRK_NUM-1:0] active;
  output wire [TRK_NUM-1:0] trk_own_valid;
  output wire [TRK_NUM*SET_W-1:0] trk_own_set;
  output wire [TRK_NUM*WAY_W-1:0] trk_own_way;
  output wire [TRK_NUM*LINE_W-1:0] line_all;
  output wire [TRK_NUM*CLS_W-1:0] cls_all;
  output wire [TRK_NUM*CORE_W-1:0] core_all;
  output wire [TRK_NUM*MSG_RID_W-1:0] rid_all;
  output wire [TRK_NUM*SRC_W-1:0] src_all;
  output wire [TRK_NUM*EVB_W-1:0] evb_idx_all;
  output wire [TRK_NUM*LINE_W-1:0] evb_line_all;
  output wire [TRK_NUM-1:0] udat_expect;
  output wire [TRK_NUM*NUM_CORES-1:0] udat_mask_all;
  output wire [TRK_NUM-1:0] udat_evb;
  output wire [TRK_NUM-1:0] udat_arr;
  output wire [TRK_NUM-1:0] rq_drsp;
  output wire [TRK_NUM-1:0] rq_snp;
  output wire [TRK_NUM-1:0] rq_mem;
  output wire [TRK_NUM-1:0] mem_rd_all;
  output wire [TRK_NUM-1:0] mem_wr_all;
  output wire [TRK_NUM-1:0] rq_ealloc;
  output wire [TRK_NUM-1:0] rq_commit;
  output wire [TRK_NUM-1:0] rq_dat_rd;
  output wire [TRK_NUM-1:0] dat_rd_evb;
  output wire [TRK_NUM-1:0] dat_rd_scrub;
  output wire [TRK_NUM-1:0] rq_buf;
  output wire [TRK_NUM-1:0] rq_tag;
  output wire [TRK_NUM-1:0] rq_retire;
  output wire [TRK_NUM-1:0] rq_rbrel;
  output wire [TRK_NUM-1:0] rq_sdat;
  output wire [TRK_NUM-1:0] rq_stc;
  output wire [TRK_NUM*DRSP_OP_W-1:0] drsp_op_all;
  output wire [TRK_NUM*SNP_OP_W-1:0] snp_op_all;
  output wire [TRK_NUM*LINE_W-1:0] snp_line_all;
  output wire [TRK_NUM*NUM_CORES-1:0] snp_mask_all;
  output wire [TRK_NUM-1:0] snp_backinv_all;
  output wire [TRK_NUM-1:0] commit_drop_all;
  output wire [TRK_NUM*DDAT_OP_W-1:0] data_op_all;
  output wire [TRK_NUM-1:0] buf_to_arr_all;
  output wire [TRK_NUM-1:0] buf_to_dout_all;
  output wire [TRK_NUM-1:0] r_err_all;
  output wire [TRK_NUM-1:0] fwd_ok_all;
  output wire [TRK_NUM-1:0] arr_ok_all;
  output wire [TRK_NUM*TE_DATA_W-1:0] fin_all;
  output wire [TRK_NUM-1:0] sdat_to_evb;
  output wire [TRK_NUM*2-1:0] stc_resp_all;
  output wire [TRK_NUM-1:0] at_op_all;
  output wire [TRK_NUM-1:0] at_expect_all;
  output wire [TRK_NUM-1:0] at_ready_all;
  output wire [TRK_NUM-1:0] rq_aerr;
  output wire [TRK_NUM-1:0] mrg_dirty_all;
  output wire [TRK_NUM-1:0] refetch_all;
  output wire [TRK_NUM-1:0] reran_all;
  output wire [TRK_NUM-1:0] vic_gone_all;
  output wire [TRK_NUM*CLS_W-1:0] inv_cls_all;

  localparam [TRK_NUM-1:0] ONE = {{(TRK_NUM - 1) {1'b0}}, 1'b1};

  // Only the kind and tracker fields of the array read tag are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_tag = ^dat_rsp_tag_d4;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-tracker state
  wire [TRK_NUM-1:0] own_valid;
  wire [TRK_NUM*SET_W-1:0] set_all;
  wire [TRK_NUM*WAY_W-1:0] own_way_all;
  wire [TRK_NUM*LINE_W-1:0] vic_line_all;
  wire [TRK_NUM*OP_W-1:0] op_all;
  wire [TRK_NUM*WAY_W-1:0] req_way_all;
  wire [TRK_NUM-1:0] fresh;
  wire [TRK_NUM-1:0] replay;
  wire [TRK_NUM-1:0] reent_ready;
  wire [TRK_NUM-1:0] evb_waiting;
  wire [TRK_NUM-1:0] way_waiting;
  wire [TRK_NUM-1:0] block_want;
  wire [TRK_NUM-1:0] ack_expect;
  wire [TRK_NUM*TRK_W-1:0] pred_all;
  wire [TRK_NUM-1:0] vic_gone;

  assign vic_gone_all = vic_gone;

  wire [TRK_NUM-1:0] reent_take;
  wire [TRK_NUM-1:0] rechain;
  wire [TRK_W-1:0] rechain_trk;
  wire [TRK_NUM-1:0] pred_vic_gone;
  wire res_now;
  wire res_vic_chain;

  // Completions decoded per tracker
  wire ack_ok = ursp_ack_valid & ack_expect[ack_trk] &
      (core_all[ack_trk*CORE_W+:CORE_W] == ursp_core);
  wire [TRK_NUM-1:0] ack_bit = ack_ok ? (ONE << ack_trk) : {TRK_NUM{1'b0}};
  assign ack_match = ack_ok;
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
  wire [TRK_NUM-1:0] sdat_evb_bit = sdat_evb_fire ? (ONE << sdat_evb_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] at_in_bit = at_in_valid ? (ONE << at_in_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] ans_done_bit = (ans_done_valid ? (ONE << ans_done_trk) : {TRK_NUM{1'b0}}) |
      (ans_done_direct ? (mrg_done_bit & (ONE << ans_flight_trk)) : {TRK_NUM{1'b0}});

  wire [TRK_NUM-1:0] buf_wr_bit = buf_wr_valid ? (ONE << buf_wr_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] evb_wr_bit = evb_wr_done_valid ? (ONE << evb_wr_done_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] wq_take_bit = wq_take_valid ? (ONE << wq_take_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] release_bit = out_release_valid ? (ONE << dat_wr_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] dout_acc_bit = dout_acc_valid ? (ONE << dat_wr_trk) : {TRK_NUM{1'b0}};
  wire [TRK_NUM-1:0] alloc_bit;
  wire [TRK_NUM-1:0] offer_bit;
  wire [TRK_NUM-1:0] res_bit = pipe_res_valid_p4 ? (ONE << pipe_res_trk_p4) : {TRK_NUM{1'b0}};

  wire retire_own = own_valid[trk_retire_idx];
  wire [SET_W-1:0] retire_set = set_all[trk_retire_idx*SET_W+:SET_W];

  // Flow start of the lookup result, decoded once for every tracker
  wire start_ack_open;
  wire start_drsp;
  wire [DRSP_OP_W-1:0] start_drsp_op;
  wire start_snp;
  wire start_hit_snp;
  wire [NUM_CORES-1:0] start_snp_mask;
  wire start_backinv;
  wire start_udat_open;
  wire start_udat_evb;
  wire start_mem_rd;
  wire start_mem_partial;
  wire start_mem_wr;
  wire start_ealloc;
  wire start_vic_pend;
  wire start_srd;
  wire start_merge_full;
  wire start_merge_vic;

  kl_trk_start #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_start (
      .res_kind(pipe_res_kind_p4),
      .res_act(pipe_res_act_p4),
      .res_snp_mask(pipe_res_snp_mask_p4),
      .res_vic_valid(pipe_res_vic_valid_p4),
      .res_vic_evb(pipe_res_vic_evb_p4),
      .res_vic_mask(pipe_res_vic_mask_p4),
      .start_ack_open(start_ack_open),
      .start_drsp(start_drsp),
      .start_drsp_op(start_drsp_op),
      .start_snp(start_snp),
      .start_hit_snp(start_hit_snp),
      .start_snp_mask(start_snp_mask),
      .start_backinv(start_backinv),
      .start_udat_open(start_udat_open),
      .start_udat_evb(start_udat_evb),
      .start_mem_rd(start_mem_rd),
      .start_mem_partial(start_mem_partial),
      .start_mem_wr(start_mem_wr),
      .start_ealloc(start_ealloc),
      .start_vic_pend(start_vic_pend),
      .start_srd(start_srd),
      .start_merge_full(start_merge_full),
      .start_merge_vic(start_merge_vic)
  );

  // Tracker entries
  genvar t;
  generate
    for (t = 0; t < TRK_NUM; t = t + 1) begin : g_entry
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
          .res_vic_valid(pipe_res_vic_valid_p4),
          .res_vic_line(pipe_res_vic_line_p4),
          .res_vic_dirty(pipe_res_vic_dirty_p4),
          .res_vic_evb(pipe_res_vic_evb_p4),
          .res_pred(pipe_res_pred_p4),
          .res_evb(pipe_res_evb_p4),
          .res_vic_chain(res_vic_chain),
          .start_ack_open(start_ack_open),
          .start_drsp(start_drsp),
          .start_drsp_op(start_drsp_op),
          .start_snp(start_snp),
          .start_hit_snp(start_hit_snp),
          .start_snp_mask(start_snp_mask),
          .start_backinv(start_backinv),
          .start_udat_open(start_udat_open),
          .start_udat_evb(start_udat_evb),
          .start_mem_rd(start_mem_rd),
          .start_mem_partial(start_mem_partial),
          .start_mem_wr(start_mem_wr),
          .start_ealloc(start_ealloc),
          .start_vic_pend(start_vic_pend),
          .start_srd(start_srd),
          .start_merge_full(start_merge_full),
          .start_merge_vic(start_merge_vic),
          .rechain(rechain[t]),
          .rechain_pred(rechain_trk),
          .pred_vic_gone(pred_vic_gone[t]),
          .retire_valid(trk_retire_valid),
          .retire_idx(trk_retire_idx),
          .retire_own(retire_own),
          .retire_set(retire_set),
          .evb_free_valid(evb_free_valid),
          .evb_free_idx(evb_free_idx),
          .retiring(retiring[t]),
          .gnt_drsp(gnt_drsp[t]),
          .gnt_snp(gnt_snp[t]),
          .gnt_mem(gnt_mem[t]),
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
          .buf_wr_fwd(buf_wr_fwd),
          .buf_wr_arr(buf_wr_arr),
          .buf_wr_err(buf_wr_err),
          .evb_wr_en(evb_wr_bit[t]),
          .wq_take_en(wq_take_bit[t]),
          .buf_release(release_bit[t]),
          .dout_acc(dout_acc_bit[t]),
          .wr_done_en(wr_done_bit[t]),
          .d4_evb_en(d4_evb_bit[t]),
          .d4_bad_en(d4_bad_bit[t]),
          .d4_core_en(d4_core_bit[t]),
          .mrg_done_en(mrg_done_bit[t]),
          .mrg_wrote(dat_mrg_done_wrote),
          .mrg_refetch(dat_mrg_done_refetch),
          .sdat_evb_en(sdat_evb_bit[t]),
          .at_in_en(at_in_bit[t]),
          .at_in_bad(at_in_bad),
          .gnt_aerr(gnt_aerr[t]),
          .ans_done_en(ans_done_bit[t]),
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
          .pred(pred_all[t*TRK_W+:TRK_W]),
          .vic_gone(vic_gone[t]),
          .reent_ready(reent_ready[t]),
          .evb_waiting(evb_waiting[t]),
          .way_waiting(way_waiting[t]),
          .block_want(block_want[t]),
          .rq_drsp(rq_drsp[t]),
          .drsp_op(drsp_op_all[t*DRSP_OP_W+:DRSP_OP_W]),
          .rq_snp(rq_snp[t]),
          .snp_op(snp_op_all[t*SNP_OP_W+:SNP_OP_W]),
          .snp_line(snp_line_all[t*LINE_W+:LINE_W]),
          .snp_mask(snp_mask_all[t*NUM_CORES+:NUM_CORES]),
          .snp_backinv(snp_backinv_all[t]),
          .rq_mem(rq_mem[t]),
          .mem_rd(mem_rd_all[t]),
          .mem_wr(mem_wr_all[t]),
          .rq_ealloc(rq_ealloc[t]),
          .rq_commit(rq_commit[t]),
          .commit_drop(commit_drop_all[t]),
          .evb_idx(evb_idx_all[t*EVB_W+:EVB_W]),
          .rq_dat_rd(rq_dat_rd[t]),
          .dat_rd_evb(dat_rd_evb[t]),
          .data_op(data_op_all[t*DDAT_OP_W+:DDAT_OP_W]),
          .rq_buf(rq_buf[t]),
          .buf_to_arr(buf_to_arr_all[t]),
          .buf_to_dout(buf_to_dout_all[t]),
          .r_err(r_err_all[t]),
          .fwd_ok(fwd_ok_all[t]),
          .arr_ok(arr_ok_all[t]),
          .rq_tag(rq_tag[t]),
          .fin_entry(fin_all[t*TE_DATA_W+:TE_DATA_W]),
          .rq_retire(rq_retire[t]),
          .rq_rbrel(rq_rbrel[t]),
          .udat_expect(udat_expect[t]),
          .udat_mask(udat_mask_all[t*NUM_CORES+:NUM_CORES]),
          .udat_evb(udat_evb[t]),
          .udat_arr(udat_arr[t]),
          .ack_expect(ack_expect[t]),
          .evb_line(evb_line_all[t*LINE_W+:LINE_W]),
          .rq_sdat(rq_sdat[t]),
          .sdat_to_evb(sdat_to_evb[t]),
          .rq_stc(rq_stc[t]),
          .stc_resp(stc_resp_all[t*2+:2]),
          .at_op(at_op_all[t]),
          .at_expect(at_expect_all[t]),
          .at_ready(at_ready_all[t]),
          .rq_aerr(rq_aerr[t]),
          .mrg_dirty(mrg_dirty_all[t]),
          .reran(reran_all[t]),
          .inv_way(refetch_all[t]),
          .inv_cls(inv_cls_all[t*CLS_W+:CLS_W])
      );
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
      .evb_waiting(evb_waiting),
      .way_waiting(way_waiting),
      .block_want(block_want),
      .vic_gone(vic_gone),
      .pred_all(pred_all),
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
      .trk_cls_open(trk_cls_open),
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
      .res_vic_chain(res_vic_chain),
      .rechain(rechain),
      .rechain_trk(rechain_trk),
      .pred_vic_gone(pred_vic_gone),
      .evb_take_valid(evb_take_valid),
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

endmodule

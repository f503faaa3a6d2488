// Tracker testbench signals

interface kl_trk_tb_if #(
    parameter NUM_SLICES = 2,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4
) (
    input logic clk
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  logic rst_n;
  logic [NUM_CLASSES*QUOTA_W-1:0] cfg_quota;

  // Ingress side
  logic [2:0] trk_free_valid;
  logic [3*TRK_W-1:0] trk_free_idx;
  logic [NUM_CLASSES-1:0] trk_cls_open;
  logic ing_alloc_valid;
  logic [TRK_W-1:0] ing_alloc_trk;
  logic [POOL_W-1:0] ing_alloc_pool;
  logic [OP_W-1:0] ing_alloc_op;
  logic [SRC_W-1:0] ing_alloc_src;
  logic [LINE_W-1:0] ing_alloc_line;
  logic [CLS_W-1:0] ing_alloc_cls;
  logic [CORE_W-1:0] ing_alloc_core;
  logic [MSG_RID_W-1:0] ing_alloc_rid;
  logic [WAY_W-1:0] ing_alloc_way;
  logic trk_reent_valid;
  logic [TRK_W-1:0] trk_reent_trk;
  logic [OP_W-1:0] trk_reent_op;
  logic [SRC_W-1:0] trk_reent_src;
  logic [LINE_W-1:0] trk_reent_line;
  logic [CLS_W-1:0] trk_reent_cls;
  logic [CORE_W-1:0] trk_reent_core;
  logic [MSG_RID_W-1:0] trk_reent_rid;
  logic [WAY_W-1:0] trk_reent_way;
  logic trk_reent_replay;
  logic ing_reent_take;
  logic trk_set_block_valid;
  logic [SET_W-1:0] trk_set_block_set;
  logic [TRK_W-1:0] trk_set_block_trk;

  // Pipeline side
  logic pipe_cmp_valid_p1;
  logic [LINE_W-1:0] pipe_cmp_line_p1;
  logic [TRK_W-1:0] pipe_cmp_trk_p1;
  logic trk_cmp_hit_p2;
  logic [TRK_W-1:0] trk_cmp_pred_p2;
  logic [TRK_NUM-1:0] trk_own_valid;
  logic [TRK_NUM*SET_W-1:0] trk_own_set;
  logic [TRK_NUM*WAY_W-1:0] trk_own_way;
  logic [TRK_NUM-1:0] trk_vic_gone;
  logic pipe_res_valid_p4;
  logic [TRK_W-1:0] pipe_res_trk_p4;
  logic [RES_W-1:0] pipe_res_kind_p4;
  logic [ACT_W-1:0] pipe_res_act_p4;
  logic [WAY_W-1:0] pipe_res_way_p4;
  logic [TE_DATA_W-1:0] pipe_res_entry_p4;
  logic [DDAT_OP_W-1:0] pipe_res_data_op_p4;
  logic [NUM_CORES-1:0] pipe_res_snp_mask_p4;
  logic pipe_res_vic_valid_p4;
  logic [LINE_W-1:0] pipe_res_vic_line_p4;
  logic pipe_res_vic_dirty_p4;
  logic pipe_res_vic_evb_p4;
  logic [NUM_CORES-1:0] pipe_res_vic_mask_p4;
  logic [CLS_W-1:0] pipe_res_vic_cls_p4;
  logic [TRK_W-1:0] pipe_res_pred_p4;
  logic [EVB_W-1:0] pipe_res_evb_p4;

  // Core side
  logic fab_ursp_valid;
  logic [URSP_W-1:0] fab_ursp_flit;
  logic [CORE_W-1:0] fab_ursp_core;
  logic fab_udat_valid;
  logic [UDAT_W-1:0] fab_udat_flit;
  logic [CORE_W-1:0] fab_udat_core;
  logic slice_drsp_valid;
  logic [3:0] slice_drsp_core;
  logic [DRSP_W-1:0] slice_drsp_flit;
  logic fab_drsp_ready;
  logic slice_snp_valid;
  logic [3:0] slice_snp_core;
  logic [SNP_W-1:0] slice_snp_flit;
  logic fab_snp_ready;

  // Tag and data arrays
  logic trk_tag_wr_valid;
  logic [SET_W-1:0] trk_tag_wr_set;
  logic [WAY_W-1:0] trk_tag_wr_way;
  logic [TE_DATA_W-1:0] trk_tag_wr_entry;
  logic tag_trk_wr_ready;
  logic trk_dat_rd_valid;
  logic [SET_W-1:0] trk_dat_rd_set;
  logic [WAY_W-1:0] trk_dat_rd_way;
  logic [DTAG_W-1:0] trk_dat_rd_tag;
  logic dat_trk_rd_ready;
  logic trk_dat_wr_valid;
  logic [SET_W-1:0] trk_dat_wr_set;
  logic [WAY_W-1:0] trk_dat_wr_way;
  logic [TRK_W-1:0] trk_dat_wr_trk;
  logic [LINE_BITS-1:0] trk_dat_wr_data;
  logic dat_trk_wr_ready;
  logic dat_wr_done_valid;
  logic [TRK_W-1:0] dat_wr_done_trk;
  logic dat_rsp_valid_d4;
  logic [DTAG_W-1:0] dat_rsp_tag_d4;
  logic [LINE_BITS-1:0] dat_rsp_data_d4;
  logic dat_rsp_ue_d4;

  // Data out
  logic trk_dout_valid;
  logic [DTAG_W-1:0] trk_dout_tag;
  logic [LINE_BITS-1:0] trk_dout_data;
  logic trk_dout_err;
  logic dout_trk_ready;
  logic trk_fwd_valid;
  logic [DTAG_W-1:0] trk_fwd_tag;
  logic [LINE_BITS-1:0] trk_fwd_data;
  logic trk_fwd_err;
  logic fwd_ready;
  logic dout_fwd_take;
  logic fwd_seen;
  logic [DTAG_W-1:0] fwd_seen_tag;
  logic [LINE_BITS-1:0] fwd_seen_data;
  logic fwd_seen_err;
  logic trk_rb_release;

  // Memory
  logic trk_ar_valid;
  logic [TRK_W-1:0] trk_ar_id;
  logic [LINE_W-1:0] trk_ar_line;
  logic axim_ar_ready;
  logic axim_r_valid;
  logic [TRK_W-1:0] axim_r_id;
  logic axim_r_beat;
  logic [BEAT_BITS-1:0] axim_r_data;
  logic axim_r_err;
  logic [1:0] axim_r_resp;
  logic [LINE_W-1:0] trk_d4_line;

  // Eviction buffer
  logic trk_evb_alloc_valid;
  logic [LINE_W-1:0] trk_evb_alloc_line;
  logic evb_alloc_ready;
  logic [EVB_W-1:0] evb_alloc_idx;
  logic trk_evb_wr_valid;
  logic [EVB_W-1:0] trk_evb_wr_idx;
  logic [LINE_BITS-1:0] trk_evb_wr_data;
  logic evb_trk_wr_ready;
  logic trk_evb_commit_valid;
  logic [EVB_W-1:0] trk_evb_commit_idx;
  logic trk_evb_commit_drop;
  logic evb_free_valid;
  logic [EVB_W-1:0] evb_free_idx;

  // Events
  logic trk_occ_dec_valid;
  logic [CLS_W-1:0] trk_occ_dec_cls;
  logic trk_retire_valid;
  logic [TRK_W-1:0] trk_retire_idx;
  logic trk_err_valid;
  logic [ERR_TYPE_W-1:0] trk_err_type;
  logic [SET_W-1:0] trk_err_set;
  logic [WAY_W-1:0] trk_err_way;
  logic [LINE_W-1:0] trk_err_line;
  logic [ERR_SYN_W-1:0] trk_err_syn;
  logic snp_ev_snoop;
  logic snp_ev_backinv;
  logic snp_err_valid;
  logic [ERR_TYPE_W-1:0] snp_err_type;
  logic [ERR_SYN_W-1:0] snp_err_syn;
  logic [LINE_W-1:0] snp_err_line;

  // Hold every input of the units quiet, with the readies of the neighbours
  // at the given value
  function automatic void quiet_inputs(bit ready);
    rst_n = 0;
    cfg_quota = {16{7'd61}};
    ing_alloc_valid = 0;
    ing_alloc_trk = '0;
    ing_alloc_pool = '0;
    ing_alloc_op = '0;
    ing_alloc_src = '0;
    ing_alloc_line = '0;
    ing_alloc_cls = '0;
    ing_alloc_core = '0;
    ing_alloc_rid = '0;
    ing_alloc_way = '0;
    ing_reent_take = 0;
    pipe_cmp_valid_p1 = 0;
    pipe_cmp_line_p1 = '0;
    pipe_cmp_trk_p1 = '0;
    pipe_res_valid_p4 = 0;
    pipe_res_trk_p4 = '0;
    pipe_res_kind_p4 = '0;
    pipe_res_act_p4 = '0;
    pipe_res_way_p4 = '0;
    pipe_res_entry_p4 = '0;
    pipe_res_data_op_p4 = '0;
    pipe_res_snp_mask_p4 = '0;
    pipe_res_vic_valid_p4 = 0;
    pipe_res_vic_line_p4 = '0;
    pipe_res_vic_dirty_p4 = 0;
    pipe_res_vic_evb_p4 = 0;
    pipe_res_vic_mask_p4 = '0;
    pipe_res_vic_cls_p4 = '0;
    pipe_res_pred_p4 = '0;
    pipe_res_evb_p4 = '0;
    fab_ursp_valid = 0;
    fab_ursp_flit = '0;
    fab_ursp_core = '0;
    fab_udat_valid = 0;
    fab_udat_flit = '0;
    fab_udat_core = '0;
    fab_drsp_ready = ready;
    fab_snp_ready = ready;
    tag_trk_wr_ready = ready;
    dat_trk_rd_ready = ready;
    dat_trk_wr_ready = ready;
    dat_wr_done_valid = 0;
    dat_wr_done_trk = '0;
    dat_rsp_valid_d4 = 0;
    dat_rsp_tag_d4 = '0;
    dat_rsp_data_d4 = '0;
    dat_rsp_ue_d4 = 0;
    dout_trk_ready = ready;
    fwd_ready = ready;
    axim_ar_ready = ready;
    axim_r_valid = 0;
    axim_r_id = '0;
    axim_r_beat = 0;
    axim_r_data = '0;
    axim_r_err = 0;
    axim_r_resp = 0;
    evb_alloc_ready = ready;
    evb_alloc_idx = '0;
    evb_trk_wr_ready = ready;
    evb_free_valid = 0;
    evb_free_idx = '0;
  endfunction

endinterface

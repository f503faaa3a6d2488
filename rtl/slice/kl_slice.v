// LLC slice

module kl_slice #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_slice_id,
    cfg_way_mask,
    cfg_quota,
    cfg_epoch_log2,
    cfg_scrub_enable,
    cfg_scrub_interval,
    cfg_mbw,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_scope,
    mnt_req_set,
    mnt_req_way,
    mnt_req_first,
    mnt_req_last,
    slice_mnt_done,
    fab_req_valid,
    fab_req_flit,
    slice_req_ready,
    fab_ursp_valid,
    fab_ursp_flit,
    fab_ursp_core,
    fab_ursp_bad_slice,
    fab_udat_valid,
    fab_udat_flit,
    fab_udat_core,
    fab_udat_bad_slice,
    stq_valid,
    stq_flit,
    slice_stq_credit,
    slice_stc_valid,
    slice_stc_flit,
    slice_snp_valid,
    slice_snp_core,
    slice_snp_flit,
    fab_snp_ready,
    slice_drsp_valid,
    slice_drsp_core,
    slice_drsp_flit,
    fab_drsp_ready,
    slice_dout_req,
    fab_dout_gnt,
    slice_dout_valid,
    slice_dout_dest,
    slice_dout_flit,
    regs_req_valid,
    regs_req_write,
    regs_req_addr,
    regs_req_wdata,
    slice_regs_ack,
    slice_regs_rdata,
    slice_regs_err,
    slice_init_done,
    slice_err_event,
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
  `include "kl_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire [MSG_SLICE_W-1:0] cfg_slice_id;

  // Configuration broadcast by the register block
  input wire [NUM_CLASSES*NUM_WAYS-1:0] cfg_way_mask;
  input wire [NUM_CLASSES*QUOTA_W-1:0] cfg_quota;
  input wire [EPOCH_LOG2_W-1:0] cfg_epoch_log2;
  input wire cfg_scrub_enable;
  input wire [SCRUB_INTERVAL_W-1:0] cfg_scrub_interval;
  input wire [NUM_CLASSES*MBW_CFG_W-1:0] cfg_mbw;

  // Maintenance operation from the top-level engine
  input wire mnt_req_valid;
  input wire [MNT_OP_W-1:0] mnt_req_op;
  input wire [MNT_SCOPE_W-1:0] mnt_req_scope;
  input wire [SET_W-1:0] mnt_req_set;
  input wire [WAY_W-1:0] mnt_req_way;
  input wire [LINE_W-1:0] mnt_req_first;
  input wire [LINE_W-1:0] mnt_req_last;
  output wire slice_mnt_done;

  // Requests from the fabric, one buffer per core
  input wire [NUM_CORES-1:0] fab_req_valid;
  input wire [NUM_CORES*REQ_W-1:0] fab_req_flit;
  output wire [NUM_CORES-1:0] slice_req_ready;

  // RSP up and DAT up, always accepted
  input wire fab_ursp_valid;
  input wire [URSP_W-1:0] fab_ursp_flit;
  input wire [MSG_CORE_W-1:0] fab_ursp_core;
  input wire fab_udat_valid;
  input wire [UDAT_W-1:0] fab_udat_flit;
  input wire [MSG_CORE_W-1:0] fab_udat_core;

  // Flits whose slice ID is out of range, already dropped by the fabric
  input wire fab_ursp_bad_slice;
  input wire fab_udat_bad_slice;

  // Stash line operations (STQ_W and STC_W wide) and completions
  input wire stq_valid;
  input wire [STQ_W-1:0] stq_flit;
  output wire slice_stq_credit;
  output wire slice_stc_valid;
  output wire [STC_W-1:0] slice_stc_flit;

  // SNP down
  output wire slice_snp_valid;
  output wire [MSG_CORE_W-1:0] slice_snp_core;
  output wire [SNP_W-1:0] slice_snp_flit;
  input wire fab_snp_ready;

  // RSP down
  output wire slice_drsp_valid;
  output wire [MSG_CORE_W-1:0] slice_drsp_core;
  output wire [DRSP_W-1:0] slice_drsp_flit;
  input wire fab_drsp_ready;

  // DAT down request-grant
  output wire [NUM_DEST-1:0] slice_dout_req;
  input wire [NUM_DEST-1:0] fab_dout_gnt;
  output wire slice_dout_valid;
  output wire [DOUT_DEST_W-1:0] slice_dout_dest;
  output wire [DDAT_W-1:0] slice_dout_flit;

  // Register bus
  input wire regs_req_valid;
  input wire regs_req_write;
  input wire [REGS_SLICE_AW-1:0] regs_req_addr;
  input wire [31:0] regs_req_wdata;
  output wire slice_regs_ack;
  output wire [31:0] slice_regs_rdata;
  output wire slice_regs_err;
  output wire slice_init_done;
  output wire slice_err_event;

  // Memory master
  output wire mem_arvalid;
  input wire mem_arready;
  output wire [TRK_W-1:0] mem_arid;
  output wire [ADDR_W-1:0] mem_araddr;
  output wire [7:0] mem_arlen;
  output wire [2:0] mem_arsize;
  output wire [1:0] mem_arburst;
  input wire mem_rvalid;
  output wire mem_rready;
  input wire [TRK_W-1:0] mem_rid;
  input wire [BEAT_BITS-1:0] mem_rdata;
  input wire [1:0] mem_rresp;
  input wire mem_rlast;
  output wire mem_awvalid;
  input wire mem_awready;
  output wire [EVB_W-1:0] mem_awid;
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
  input wire [EVB_W-1:0] mem_bid;
  input wire [1:0] mem_bresp;

  // Synchronized reset
  wire slice_rst_n;

  kl_lib_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(slice_rst_n)
  );

  // Ingress to pipeline and trackers
  wire ing_valid_p1;
  wire [TRK_W-1:0] ing_trk_p1;
  wire [OP_W-1:0] ing_op_p1;
  wire [SRC_W-1:0] ing_src_p1;
  wire [LINE_W-1:0] ing_line_p1;
  wire [CLS_W-1:0] ing_cls_p1;
  wire [CORE_W-1:0] ing_core_p1;
  wire [MSG_RID_W-1:0] ing_rid_p1;
  wire [WAY_W-1:0] ing_way_p1;
  wire ing_reent_p1;
  wire ing_replay_p1;
  wire ing_alloc_valid;
  wire [TRK_W-1:0] ing_alloc_trk;
  wire [POOL_W-1:0] ing_alloc_pool;
  wire [OP_W-1:0] ing_alloc_op;
  wire [SRC_W-1:0] ing_alloc_src;
  wire [LINE_W-1:0] ing_alloc_line;
  wire [CLS_W-1:0] ing_alloc_cls;
  wire [CORE_W-1:0] ing_alloc_core;
  wire [MSG_RID_W-1:0] ing_alloc_rid;
  wire [WAY_W-1:0] ing_alloc_way;
  wire ing_reent_take;
  wire ing_adm_valid_p0;
  wire [SET_W-1:0] ing_adm_set_p0;
  wire ing_rb_reserve;
  wire ing_err_valid;
  wire [ERR_TYPE_W-1:0] ing_err_type;
  wire [SET_W-1:0] ing_err_set;
  wire [WAY_W-1:0] ing_err_way;
  wire [LINE_W-1:0] ing_err_line;
  wire [ERR_SYN_W-1:0] ing_err_syn;
  wire ing_aux_ready;
  wire ing_probe_p1;

  // Aux sources
  wire aux_req_valid;
  wire [SRC_W-1:0] aux_req_src;
  wire [OP_W-1:0] aux_req_op;
  wire [LINE_W-1:0] aux_req_line;
  wire [CLS_W-1:0] aux_req_cls;
  wire [WAY_W-1:0] aux_req_way;
  wire aux_req_probe;
  wire aux_req_urgent;
  wire walk_req_valid;
  wire [OP_W-1:0] walk_req_op;
  wire [LINE_W-1:0] walk_req_line;
  wire [WAY_W-1:0] walk_req_way;
  wire walk_req_probe;
  wire arb_mnt_ready;
  wire arb_stash_ready;
  wire arb_scrub_ready;
  wire scrub_req_valid;
  wire [OP_W-1:0] scrub_req_op;
  wire [LINE_W-1:0] scrub_req_line;
  wire [WAY_W-1:0] scrub_req_way;
  wire scrub_req_probe;
  wire mnt_range_valid;
  wire [LINE_W-1:0] mnt_range_first;
  wire [LINE_W-1:0] mnt_range_last;

  // Stash queue
  wire stq_req_valid;
  wire [OP_W-1:0] stq_req_op;
  wire [LINE_W-1:0] stq_req_line;
  wire [CLS_W-1:0] stq_req_cls;
  wire [STQ_HANDLE_W-1:0] stq_adm_handle;
  wire stq_adm_full;
  wire [LINE_BYTES-1:0] stq_adm_strb;
  wire [LINE_BITS-1:0] stq_adm_data;

  // Pipeline
  wire pipe_tag_rd_valid_p1;
  wire [SET_W-1:0] pipe_tag_rd_set_p1;
  wire pipe_cmp_valid_p1;
  wire [LINE_W-1:0] pipe_cmp_line_p1;
  wire [TRK_W-1:0] pipe_cmp_trk_p1;
  wire [5*SET_W-1:0] pipe_stage_set;
  wire [4:0] pipe_stage_valid;
  wire pipe_rp_valid_p3;
  wire [SET_W-1:0] pipe_rp_set_p3;
  wire [RS_SET_W-1:0] pipe_rp_rs_p3;
  wire [NUM_WAYS-1:0] pipe_rp_valid_ways_p3;
  wire [NUM_WAYS-1:0] pipe_rp_cand_p3;
  wire pipe_rp_hit_p3;
  wire [WAY_W-1:0] pipe_rp_hit_way_p3;
  wire [CLS_W-1:0] pipe_rp_cls_p3;
  wire pipe_rp_demand_p3;
  wire pipe_rp_commit_p4;
  wire pipe_dat_rd_valid_p4;
  wire [SET_W-1:0] pipe_dat_rd_set_p4;
  wire [WAY_W-1:0] pipe_dat_rd_way_p4;
  wire [DTAG_W-1:0] pipe_dat_rd_tag_p4;
  wire pipe_tag_wr_valid_p4;
  wire [SET_W-1:0] pipe_tag_wr_set_p4;
  wire [WAY_W-1:0] pipe_tag_wr_way_p4;
  wire [TE_DATA_W-1:0] pipe_tag_wr_entry_p4;
  wire pipe_res_valid_p4;
  wire [TRK_W-1:0] pipe_res_trk_p4;
  wire [RES_W-1:0] pipe_res_kind_p4;
  wire [ACT_W-1:0] pipe_res_act_p4;
  wire [WAY_W-1:0] pipe_res_way_p4;
  wire [TE_DATA_W-1:0] pipe_res_entry_p4;
  wire [DDAT_OP_W-1:0] pipe_res_data_op_p4;
  wire [NUM_CORES-1:0] pipe_res_snp_mask_p4;
  wire pipe_res_vic_valid_p4;
  wire [LINE_W-1:0] pipe_res_vic_line_p4;
  wire pipe_res_vic_dirty_p4;
  wire pipe_res_vic_evb_p4;
  wire [NUM_CORES-1:0] pipe_res_vic_mask_p4;
  wire [CLS_W-1:0] pipe_res_vic_cls_p4;
  wire [TRK_W-1:0] pipe_res_pred_p4;
  wire [EVB_W-1:0] pipe_res_evb_p4;
  wire pipe_rb_release_p4;
  wire pipe_occ_inc_valid_p4;
  wire [CLS_W-1:0] pipe_occ_inc_cls_p4;
  wire pipe_occ_dec_valid_p4;
  wire [CLS_W-1:0] pipe_occ_dec_cls_p4;
  wire pipe_ev_lookup;
  wire pipe_ev_hit;
  wire pipe_ev_miss;
  wire pipe_ev_fill;
  wire pipe_ev_evict;
  wire [NUM_CLASSES-1:0] pipe_ev_cls_hit;
  wire [NUM_CLASSES-1:0] pipe_ev_cls_miss;
  wire pipe_err_valid;
  wire [ERR_TYPE_W-1:0] pipe_err_type;
  wire [SET_W-1:0] pipe_err_set;
  wire [WAY_W-1:0] pipe_err_way;
  wire [LINE_W-1:0] pipe_err_line;
  wire [ERR_SYN_W-1:0] pipe_err_syn;
  wire pipe_mnt_valid_p4;
  wire pipe_mnt_retry_p4;
  wire [SRC_W-1:0] pipe_mnt_src_p4;
  wire [LINE_W-1:0] pipe_mnt_line_p4;
  wire [WAY_W-1:0] pipe_mnt_way_p4;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound observation monitor reads what a probe did
  wire [1:0] pipe_mnt_act_p4;
  wire [WAY_W-1:0] pipe_mnt_res_way_p4;
  // verilator lint_on UNUSEDSIGNAL

  // Tag and directory array
  wire [NUM_WAYS*TE_W-1:0] tag_rd_entry_p2;
  wire [RS_SET_W-1:0] tag_rd_rs_p2;
  wire [TAG_BANKS-1:0] tag_bank_ok;
  wire tag_trk_wr_ready;
  wire tag_init_done;

  // Replacement engine
  wire repl_victim_valid_p4;
  wire [WAY_W-1:0] repl_victim_way_p4;
  wire repl_rs_wr_valid_p5;
  wire [SET_W-1:0] repl_rs_wr_set_p5;
  wire [RS_SET_W-1:0] repl_rs_wr_data_p5;
  wire [3*4-1:0] repl_escape_points;
  wire [NUM_CLASSES*2-1:0] repl_winners;
  wire repl_err_valid;
  wire [ERR_TYPE_W-1:0] repl_err_type;
  wire [SET_W-1:0] repl_err_set;
  wire [WAY_W-1:0] repl_err_way;
  wire [LINE_W-1:0] repl_err_line;
  wire [ERR_SYN_W-1:0] repl_err_syn;

  // Data array
  wire dat_trk_rd_ready;
  wire dat_trk_wr_ready;
  wire dat_wr_done_valid;
  wire [TRK_W-1:0] dat_wr_done_trk;
  wire dat_mrg_ready;
  wire dat_mrg_done_valid;
  wire [TRK_W-1:0] dat_mrg_done_trk;
  wire dat_mrg_done_wrote;
  wire dat_mrg_done_refetch;
  wire dat_mrg_done_at_err;
  wire [AT_OPND_W-1:0] dat_mrg_done_old;
  wire dat_pre_valid_d3;
  wire [DTAG_W-1:0] dat_pre_tag_d3;
  wire dat_rsp_valid_d4;
  wire [DTAG_W-1:0] dat_rsp_tag_d4;
  wire [LINE_BITS-1:0] dat_rsp_data_d4;
  wire dat_rsp_ue_d4;
  wire dat_rsp_ce_d4;
  wire dat_bubble_req;
  wire dat_err_valid;
  wire [ERR_TYPE_W-1:0] dat_err_type;
  wire [SET_W-1:0] dat_err_set;
  wire [WAY_W-1:0] dat_err_way;
  wire [ERR_SYN_W-1:0] dat_err_syn;

  // Trackers
  wire [2:0] trk_free_valid;
  wire [3*TRK_W-1:0] trk_free_idx;
  wire [NUM_CLASSES-1:0] trk_cls_open;
  wire trk_reent_valid;
  wire [TRK_W-1:0] trk_reent_trk;
  wire [OP_W-1:0] trk_reent_op;
  wire [SRC_W-1:0] trk_reent_src;
  wire [LINE_W-1:0] trk_reent_line;
  wire [CLS_W-1:0] trk_reent_cls;
  wire [CORE_W-1:0] trk_reent_core;
  wire [MSG_RID_W-1:0] trk_reent_rid;
  wire [WAY_W-1:0] trk_reent_way;
  wire trk_reent_replay;
  wire trk_set_block_valid;
  wire [SET_W-1:0] trk_set_block_set;
  wire [TRK_W-1:0] trk_set_block_trk;
  wire trk_cmp_hit_p2;
  wire [TRK_W-1:0] trk_cmp_pred_p2;
  wire [TRK_NUM-1:0] trk_own_valid;
  wire [TRK_NUM*SET_W-1:0] trk_own_set;
  wire [TRK_NUM*WAY_W-1:0] trk_own_way;
  wire trk_tag_wr_valid;
  wire [SET_W-1:0] trk_tag_wr_set;
  wire [WAY_W-1:0] trk_tag_wr_way;
  wire [TE_DATA_W-1:0] trk_tag_wr_entry;
  wire trk_dat_rd_valid;
  wire [SET_W-1:0] trk_dat_rd_set;
  wire [WAY_W-1:0] trk_dat_rd_way;
  wire [DTAG_W-1:0] trk_dat_rd_tag;
  wire trk_dat_wr_valid;
  wire [SET_W-1:0] trk_dat_wr_set;
  wire [WAY_W-1:0] trk_dat_wr_way;
  wire [TRK_W-1:0] trk_dat_wr_trk;
  wire [LINE_BITS-1:0] trk_dat_wr_data;
  wire trk_dout_valid;
  wire [DTAG_W-1:0] trk_dout_tag;
  wire [LINE_BITS-1:0] trk_dout_data;
  wire trk_dout_err;
  wire trk_fwd_pre;
  wire trk_fwd_valid;
  wire [DTAG_W-1:0] trk_fwd_tag;
  wire [LINE_BITS-1:0] trk_fwd_data;
  wire trk_fwd_err;
  wire dout_fwd_take;
  wire trk_rb_release;
  wire trk_snp_job_valid;
  wire [TRK_W-1:0] trk_snp_job_trk;
  wire [SNP_OP_W-1:0] trk_snp_job_op;
  wire [LINE_W-1:0] trk_snp_job_line;
  wire [NUM_CORES-1:0] trk_snp_job_mask;
  wire trk_snp_job_backinv;
  wire trk_ar_valid;
  wire [TRK_W-1:0] trk_ar_id;
  wire [LINE_W-1:0] trk_ar_line;
  wire trk_evb_alloc_valid;
  wire [LINE_W-1:0] trk_evb_alloc_line;
  wire trk_evb_wr_valid;
  wire [EVB_W-1:0] trk_evb_wr_idx;
  wire [LINE_BITS-1:0] trk_evb_wr_data;
  wire [LINE_BYTES-1:0] trk_evb_wr_strb;
  wire trk_mrg_valid;
  wire [SET_W-1:0] trk_mrg_set;
  wire [WAY_W-1:0] trk_mrg_way;
  wire [TRK_W-1:0] trk_mrg_trk;
  wire trk_mrg_full;
  wire [LINE_BYTES-1:0] trk_mrg_strb;
  wire [LINE_BITS-1:0] trk_mrg_data;
  wire trk_mrg_atomic;
  wire [AT_W-1:0] trk_mrg_at;
  wire trk_mrg_dirty;
  wire trk_at_valid;
  wire [DTAG_W-1:0] trk_at_tag;
  wire [AT_OPND_W-1:0] trk_at_old;
  wire trk_at_err;
  wire dout_at_ready;
  wire trk_atom_done;
  wire trk_atom_err;
  wire trk_evb_commit_valid;
  wire [EVB_W-1:0] trk_evb_commit_idx;
  wire trk_evb_commit_drop;
  wire trk_occ_dec_valid;
  wire [CLS_W-1:0] trk_occ_dec_cls;
  wire trk_retire_valid;
  wire [TRK_W-1:0] trk_retire_idx;
  wire [TRK_NUM-1:0] trk_vic_gone;
  wire trk_err_valid;
  wire [ERR_TYPE_W-1:0] trk_err_type;
  wire [SET_W-1:0] trk_err_set;
  wire [WAY_W-1:0] trk_err_way;
  wire [LINE_W-1:0] trk_err_line;
  wire [ERR_SYN_W-1:0] trk_err_syn;
  wire [LINE_W-1:0] trk_d4_line;
  wire trk_mnt_active;
  wire trk_scrub_active;
  wire walk_busy;

  // Memory bandwidth regulator
  wire [NUM_CLASSES-1:0] mbw_allow;
  wire mbw_gnt_valid;
  wire [CLS_W-1:0] mbw_gnt_cls;
  wire mbw_gnt_rd;
  wire mbw_gnt_wr;
  wire [TRK_W-1:0] mbw_gnt_trk;
  wire [NUM_CLASSES-1:0] mbw_ask_cls;

  // Snoop engine
  wire snp_job_ready;
  wire snp_done_valid;
  wire [TRK_W-1:0] snp_done_trk;
  wire snp_done_data;
  wire [NUM_CORES-1:0] snp_done_keep;
  wire snp_ev_snoop;
  wire snp_ev_backinv;
  wire snp_err_valid;
  wire [ERR_TYPE_W-1:0] snp_err_type;
  wire [SET_W-1:0] snp_err_set;
  wire [WAY_W-1:0] snp_err_way;
  wire [LINE_W-1:0] snp_err_line;
  wire [ERR_SYN_W-1:0] snp_err_syn;

  // Eviction buffer
  wire evb_alloc_ready;
  wire [EVB_W-1:0] evb_alloc_idx;
  wire evb_trk_wr_ready;
  wire evb_free_valid;
  wire [EVB_W-1:0] evb_free_idx;
  wire evb_free_err;
  wire evb_cmp_hit_p2;
  wire [EVB_W-1:0] evb_cmp_idx_p2;
  wire [EVB_NUM-1:0] evb_busy;
  wire evb_aw_valid;
  wire [EVB_W-1:0] evb_aw_idx;
  wire [LINE_W-1:0] evb_aw_line;
  wire evb_w_valid;
  wire [BEAT_BITS-1:0] evb_w_data;
  wire [BEAT_BYTES-1:0] evb_w_strb;
  wire evb_w_last;
  wire evb_ev_writeback;
  wire evb_err_valid;
  wire [ERR_TYPE_W-1:0] evb_err_type;
  wire [SET_W-1:0] evb_err_set;
  wire [WAY_W-1:0] evb_err_way;
  wire [LINE_W-1:0] evb_err_line;
  wire [ERR_SYN_W-1:0] evb_err_syn;

  // Memory master
  wire axim_ar_ready;
  wire axim_r_valid;
  wire [TRK_W-1:0] axim_r_id;
  wire axim_r_beat;
  wire [BEAT_BITS-1:0] axim_r_data;
  wire axim_r_err;
  wire [1:0] axim_r_resp;
  wire axim_aw_ready;
  wire axim_w_ready;
  wire axim_b_valid;
  wire [EVB_W-1:0] axim_b_id;
  wire axim_b_err;
  wire [1:0] axim_b_resp;

  // Data out
  wire dout_rb_avail;
  wire dout_trk_ready;

  // Partitioning
  wire [NUM_CLASSES*OCC_W-1:0] qos_occ_count;

  // RSP up split by opcode
  wire ursp_is_ack = fab_ursp_flit[URSP_OP_LSB+:URSP_OP_W] == URSP_COMP_ACK;
  wire ursp_ack_valid = fab_ursp_valid & ursp_is_ack;
  wire ursp_snp_valid = fab_ursp_valid & ~ursp_is_ack;

  // Stash queue
  kl_stq #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_stq (
      .clk(clk),
      .rst_n(slice_rst_n),
      .tag_init_done(tag_init_done),
      .stq_valid(stq_valid),
      .stq_flit(stq_flit),
      .slice_stq_credit(slice_stq_credit),
      .stq_req_valid(stq_req_valid),
      .stq_req_op(stq_req_op),
      .stq_req_line(stq_req_line),
      .stq_req_cls(stq_req_cls),
      .ing_stq_take(arb_stash_ready),
      .stq_adm_handle(stq_adm_handle),
      .stq_adm_full(stq_adm_full),
      .stq_adm_strb(stq_adm_strb),
      .stq_adm_data(stq_adm_data)
  );

  // Maintenance walker and patrol scrub
  kl_mnt_walk #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_mnt_walk (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_slice_id(cfg_slice_id),
      .mnt_req_valid(mnt_req_valid),
      .mnt_req_op(mnt_req_op),
      .mnt_req_scope(mnt_req_scope),
      .mnt_req_set(mnt_req_set),
      .mnt_req_way(mnt_req_way),
      .mnt_req_first(mnt_req_first),
      .mnt_req_last(mnt_req_last),
      .walk_req_valid(walk_req_valid),
      .walk_req_op(walk_req_op),
      .walk_req_line(walk_req_line),
      .walk_req_way(walk_req_way),
      .walk_req_probe(walk_req_probe),
      .walk_req_ready(arb_mnt_ready),
      .snp_free(trk_free_valid[POOL_SNP]),
      .pipe_mnt_valid_p4(pipe_mnt_valid_p4),
      .pipe_mnt_retry_p4(pipe_mnt_retry_p4),
      .pipe_mnt_src_p4(pipe_mnt_src_p4),
      .pipe_mnt_line_p4(pipe_mnt_line_p4),
      .pipe_mnt_way_p4(pipe_mnt_way_p4),
      .trk_mnt_active(trk_mnt_active),
      .evb_busy(evb_busy),
      .evb_free_valid(evb_free_valid),
      .evb_free_idx(evb_free_idx),
      .mnt_range_valid(mnt_range_valid),
      .mnt_range_first(mnt_range_first),
      .mnt_range_last(mnt_range_last),
      .walk_busy(walk_busy),
      .slice_mnt_done(slice_mnt_done)
  );

  kl_scrub #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_scrub (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_scrub_enable(cfg_scrub_enable),
      .cfg_scrub_interval(cfg_scrub_interval),
      .scrub_req_valid(scrub_req_valid),
      .scrub_req_op(scrub_req_op),
      .scrub_req_line(scrub_req_line),
      .scrub_req_way(scrub_req_way),
      .scrub_req_probe(scrub_req_probe),
      .scrub_req_ready(arb_scrub_ready),
      .snp_free(trk_free_valid[POOL_SNP]),
      .trk_scrub_active(trk_scrub_active),
      .walk_busy(walk_busy),
      .pipe_mnt_valid_p4(pipe_mnt_valid_p4),
      .pipe_mnt_retry_p4(pipe_mnt_retry_p4),
      .pipe_mnt_src_p4(pipe_mnt_src_p4)
  );

  // Aux source arbiter
  kl_aux_arb #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_aux_arb (
      .clk(clk),
      .rst_n(slice_rst_n),
      .mnt_req_valid(walk_req_valid),
      .mnt_req_op(walk_req_op),
      .mnt_req_line(walk_req_line),
      .mnt_req_way(walk_req_way),
      .mnt_req_probe(walk_req_probe),
      .arb_mnt_ready(arb_mnt_ready),
      .stash_req_valid(stq_req_valid),
      .stash_req_op(stq_req_op),
      .stash_req_line(stq_req_line),
      .stash_req_cls(stq_req_cls),
      .arb_stash_ready(arb_stash_ready),
      .scrub_req_valid(scrub_req_valid),
      .scrub_req_op(scrub_req_op),
      .scrub_req_line(scrub_req_line),
      .scrub_req_way(scrub_req_way),
      .scrub_req_probe(scrub_req_probe),
      .arb_scrub_ready(arb_scrub_ready),
      .aux_req_valid(aux_req_valid),
      .aux_req_src(aux_req_src),
      .aux_req_op(aux_req_op),
      .aux_req_line(aux_req_line),
      .aux_req_cls(aux_req_cls),
      .aux_req_way(aux_req_way),
      .aux_req_probe(aux_req_probe),
      .aux_req_urgent(aux_req_urgent),
      .ing_aux_ready(ing_aux_ready)
  );

  // Ingress and lookup pipeline
  kl_ingress #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_ingress (
      .clk(clk),
      .rst_n(slice_rst_n),
      .fab_req_valid(fab_req_valid),
      .fab_req_flit(fab_req_flit),
      .ing_req_ready(slice_req_ready),
      .aux_req_valid(aux_req_valid),
      .aux_req_src(aux_req_src),
      .aux_req_op(aux_req_op),
      .aux_req_line(aux_req_line),
      .aux_req_cls(aux_req_cls),
      .aux_req_way(aux_req_way),
      .aux_req_probe(aux_req_probe),
      .aux_req_urgent(aux_req_urgent),
      .ing_aux_ready(ing_aux_ready),
      .tag_init_done(tag_init_done),
      .tag_bank_ok(tag_bank_ok),
      .pipe_stage_valid(pipe_stage_valid),
      .pipe_stage_set(pipe_stage_set),
      .trk_free_valid(trk_free_valid),
      .trk_free_idx(trk_free_idx),
      .trk_cls_open(trk_cls_open),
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
      .dat_bubble_req(dat_bubble_req),
      .dout_rb_avail(dout_rb_avail),
      .ing_rb_reserve(ing_rb_reserve),
      .ing_adm_valid_p0(ing_adm_valid_p0),
      .ing_adm_set_p0(ing_adm_set_p0),
      .ing_alloc_valid(ing_alloc_valid),
      .ing_alloc_trk(ing_alloc_trk),
      .ing_alloc_pool(ing_alloc_pool),
      .ing_alloc_op(ing_alloc_op),
      .ing_alloc_src(ing_alloc_src),
      .ing_alloc_line(ing_alloc_line),
      .ing_alloc_cls(ing_alloc_cls),
      .ing_alloc_core(ing_alloc_core),
      .ing_alloc_rid(ing_alloc_rid),
      .ing_alloc_way(ing_alloc_way),
      .ing_valid_p1(ing_valid_p1),
      .ing_trk_p1(ing_trk_p1),
      .ing_op_p1(ing_op_p1),
      .ing_src_p1(ing_src_p1),
      .ing_line_p1(ing_line_p1),
      .ing_cls_p1(ing_cls_p1),
      .ing_core_p1(ing_core_p1),
      .ing_rid_p1(ing_rid_p1),
      .ing_way_p1(ing_way_p1),
      .ing_reent_p1(ing_reent_p1),
      .ing_replay_p1(ing_replay_p1),
      .ing_probe_p1(ing_probe_p1),
      .ing_err_valid(ing_err_valid),
      .ing_err_type(ing_err_type),
      .ing_err_set(ing_err_set),
      .ing_err_way(ing_err_way),
      .ing_err_line(ing_err_line),
      .ing_err_syn(ing_err_syn)
  );

  kl_pipe #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_pipe (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_slice_id(cfg_slice_id),
      .cfg_way_mask(cfg_way_mask),
      .ing_valid_p1(ing_valid_p1),
      .ing_trk_p1(ing_trk_p1),
      .ing_op_p1(ing_op_p1),
      .ing_src_p1(ing_src_p1),
      .ing_line_p1(ing_line_p1),
      .ing_cls_p1(ing_cls_p1),
      .ing_core_p1(ing_core_p1),
      .ing_rid_p1(ing_rid_p1),
      .ing_way_p1(ing_way_p1),
      .ing_reent_p1(ing_reent_p1),
      .ing_replay_p1(ing_replay_p1),
      .ing_probe_p1(ing_probe_p1),
      .mnt_range_valid(mnt_range_valid),
      .mnt_range_first(mnt_range_first),
      .mnt_range_last(mnt_range_last),
      .pipe_stage_valid(pipe_stage_valid),
      .pipe_stage_set(pipe_stage_set),
      .pipe_tag_rd_valid_p1(pipe_tag_rd_valid_p1),
      .pipe_tag_rd_set_p1(pipe_tag_rd_set_p1),
      .tag_rd_entry_p2(tag_rd_entry_p2),
      .tag_rd_rs_p2(tag_rd_rs_p2),
      .pipe_cmp_valid_p1(pipe_cmp_valid_p1),
      .pipe_cmp_line_p1(pipe_cmp_line_p1),
      .pipe_cmp_trk_p1(pipe_cmp_trk_p1),
      .trk_cmp_hit_p2(trk_cmp_hit_p2),
      .trk_cmp_pred_p2(trk_cmp_pred_p2),
      .evb_cmp_hit_p2(evb_cmp_hit_p2),
      .evb_cmp_idx_p2(evb_cmp_idx_p2),
      .trk_own_valid(trk_own_valid),
      .trk_own_set(trk_own_set),
      .trk_own_way(trk_own_way),
      .pipe_rp_valid_p3(pipe_rp_valid_p3),
      .pipe_rp_set_p3(pipe_rp_set_p3),
      .pipe_rp_rs_p3(pipe_rp_rs_p3),
      .pipe_rp_valid_ways_p3(pipe_rp_valid_ways_p3),
      .pipe_rp_cand_p3(pipe_rp_cand_p3),
      .pipe_rp_hit_p3(pipe_rp_hit_p3),
      .pipe_rp_hit_way_p3(pipe_rp_hit_way_p3),
      .pipe_rp_cls_p3(pipe_rp_cls_p3),
      .pipe_rp_demand_p3(pipe_rp_demand_p3),
      .repl_victim_valid_p4(repl_victim_valid_p4),
      .repl_victim_way_p4(repl_victim_way_p4),
      .pipe_rp_commit_p4(pipe_rp_commit_p4),
      .pipe_dat_rd_valid_p4(pipe_dat_rd_valid_p4),
      .pipe_dat_rd_set_p4(pipe_dat_rd_set_p4),
      .pipe_dat_rd_way_p4(pipe_dat_rd_way_p4),
      .pipe_dat_rd_tag_p4(pipe_dat_rd_tag_p4),
      .pipe_tag_wr_valid_p4(pipe_tag_wr_valid_p4),
      .pipe_tag_wr_set_p4(pipe_tag_wr_set_p4),
      .pipe_tag_wr_way_p4(pipe_tag_wr_way_p4),
      .pipe_tag_wr_entry_p4(pipe_tag_wr_entry_p4),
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
      .pipe_res_vic_cls_p4(pipe_res_vic_cls_p4),
      .pipe_res_pred_p4(pipe_res_pred_p4),
      .pipe_res_evb_p4(pipe_res_evb_p4),
      .pipe_rb_release_p4(pipe_rb_release_p4),
      .pipe_occ_inc_valid_p4(pipe_occ_inc_valid_p4),
      .pipe_occ_inc_cls_p4(pipe_occ_inc_cls_p4),
      .pipe_occ_dec_valid_p4(pipe_occ_dec_valid_p4),
      .pipe_occ_dec_cls_p4(pipe_occ_dec_cls_p4),
      .pipe_ev_lookup(pipe_ev_lookup),
      .pipe_ev_hit(pipe_ev_hit),
      .pipe_ev_miss(pipe_ev_miss),
      .pipe_ev_fill(pipe_ev_fill),
      .pipe_ev_evict(pipe_ev_evict),
      .pipe_ev_cls_hit(pipe_ev_cls_hit),
      .pipe_ev_cls_miss(pipe_ev_cls_miss),
      .pipe_err_valid(pipe_err_valid),
      .pipe_err_type(pipe_err_type),
      .pipe_err_set(pipe_err_set),
      .pipe_err_way(pipe_err_way),
      .pipe_err_line(pipe_err_line),
      .pipe_err_syn(pipe_err_syn),
      .pipe_mnt_valid_p4(pipe_mnt_valid_p4),
      .pipe_mnt_retry_p4(pipe_mnt_retry_p4),
      .pipe_mnt_src_p4(pipe_mnt_src_p4),
      .pipe_mnt_line_p4(pipe_mnt_line_p4),
      .pipe_mnt_way_p4(pipe_mnt_way_p4),
      .pipe_mnt_act_p4(pipe_mnt_act_p4),
      .pipe_mnt_res_way_p4(pipe_mnt_res_way_p4)
  );

  kl_qos #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_qos (
      .clk(clk),
      .rst_n(slice_rst_n),
      .pipe_occ_inc_valid_p4(pipe_occ_inc_valid_p4),
      .pipe_occ_inc_cls_p4(pipe_occ_inc_cls_p4),
      .pipe_occ_dec_valid_p4(pipe_occ_dec_valid_p4),
      .pipe_occ_dec_cls_p4(pipe_occ_dec_cls_p4),
      .trk_occ_dec_valid(trk_occ_dec_valid),
      .trk_occ_dec_cls(trk_occ_dec_cls),
      .qos_occ_count(qos_occ_count)
  );

  // Tag, replacement state and data arrays
  kl_tag #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_tag (
      .clk(clk),
      .rst_n(slice_rst_n),
      .ing_adm_valid_p0(ing_adm_valid_p0),
      .ing_adm_set_p0(ing_adm_set_p0),
      .tag_bank_ok(tag_bank_ok),
      .pipe_tag_rd_valid_p1(pipe_tag_rd_valid_p1),
      .pipe_tag_rd_set_p1(pipe_tag_rd_set_p1),
      .tag_rd_entry_p2(tag_rd_entry_p2),
      .tag_rd_rs_p2(tag_rd_rs_p2),
      .pipe_tag_wr_valid_p4(pipe_tag_wr_valid_p4),
      .pipe_tag_wr_set_p4(pipe_tag_wr_set_p4),
      .pipe_tag_wr_way_p4(pipe_tag_wr_way_p4),
      .pipe_tag_wr_entry_p4(pipe_tag_wr_entry_p4),
      .repl_rs_wr_valid_p5(repl_rs_wr_valid_p5),
      .repl_rs_wr_set_p5(repl_rs_wr_set_p5),
      .repl_rs_wr_data_p5(repl_rs_wr_data_p5),
      .trk_tag_wr_valid(trk_tag_wr_valid),
      .trk_tag_wr_set(trk_tag_wr_set),
      .trk_tag_wr_way(trk_tag_wr_way),
      .trk_tag_wr_entry(trk_tag_wr_entry),
      .tag_trk_wr_ready(tag_trk_wr_ready),
      .tag_init_done(tag_init_done)
  );

  kl_repl #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_repl (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_epoch_log2(cfg_epoch_log2),
      .pipe_rp_valid_p3(pipe_rp_valid_p3),
      .pipe_rp_set_p3(pipe_rp_set_p3),
      .pipe_rp_rs_p3(pipe_rp_rs_p3),
      .pipe_rp_valid_ways_p3(pipe_rp_valid_ways_p3),
      .pipe_rp_cand_p3(pipe_rp_cand_p3),
      .pipe_rp_hit_p3(pipe_rp_hit_p3),
      .pipe_rp_hit_way_p3(pipe_rp_hit_way_p3),
      .pipe_rp_cls_p3(pipe_rp_cls_p3),
      .pipe_rp_demand_p3(pipe_rp_demand_p3),
      .repl_victim_valid_p4(repl_victim_valid_p4),
      .repl_victim_way_p4(repl_victim_way_p4),
      .pipe_rp_commit_p4(pipe_rp_commit_p4),
      .repl_rs_wr_valid_p5(repl_rs_wr_valid_p5),
      .repl_rs_wr_set_p5(repl_rs_wr_set_p5),
      .repl_rs_wr_data_p5(repl_rs_wr_data_p5),
      .repl_escape_points(repl_escape_points),
      .repl_winners(repl_winners),
      .repl_err_valid(repl_err_valid),
      .repl_err_type(repl_err_type),
      .repl_err_set(repl_err_set),
      .repl_err_way(repl_err_way),
      .repl_err_line(repl_err_line),
      .repl_err_syn(repl_err_syn)
  );

  kl_data #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_data (
      .clk(clk),
      .rst_n(slice_rst_n),
      .pipe_dat_rd_valid_p4(pipe_dat_rd_valid_p4),
      .pipe_dat_rd_set_p4(pipe_dat_rd_set_p4),
      .pipe_dat_rd_way_p4(pipe_dat_rd_way_p4),
      .pipe_dat_rd_tag_p4(pipe_dat_rd_tag_p4),
      .trk_dat_rd_valid(trk_dat_rd_valid),
      .trk_dat_rd_set(trk_dat_rd_set),
      .trk_dat_rd_way(trk_dat_rd_way),
      .trk_dat_rd_tag(trk_dat_rd_tag),
      .dat_trk_rd_ready(dat_trk_rd_ready),
      .trk_dat_wr_valid(trk_dat_wr_valid),
      .trk_dat_wr_set(trk_dat_wr_set),
      .trk_dat_wr_way(trk_dat_wr_way),
      .trk_dat_wr_trk(trk_dat_wr_trk),
      .trk_dat_wr_data(trk_dat_wr_data),
      .dat_trk_wr_ready(dat_trk_wr_ready),
      .dat_wr_done_valid(dat_wr_done_valid),
      .dat_wr_done_trk(dat_wr_done_trk),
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
      .dat_mrg_done_valid(dat_mrg_done_valid),
      .dat_mrg_done_trk(dat_mrg_done_trk),
      .dat_mrg_done_wrote(dat_mrg_done_wrote),
      .dat_mrg_done_refetch(dat_mrg_done_refetch),
      .dat_mrg_done_at_err(dat_mrg_done_at_err),
      .dat_mrg_done_old(dat_mrg_done_old),
      .dat_pre_valid_d3(dat_pre_valid_d3),
      .dat_pre_tag_d3(dat_pre_tag_d3),
      .dat_rsp_valid_d4(dat_rsp_valid_d4),
      .dat_rsp_tag_d4(dat_rsp_tag_d4),
      .dat_rsp_data_d4(dat_rsp_data_d4),
      .dat_rsp_ue_d4(dat_rsp_ue_d4),
      .dat_rsp_ce_d4(dat_rsp_ce_d4),
      .dat_bubble_req(dat_bubble_req),
      .dat_err_valid(dat_err_valid),
      .dat_err_type(dat_err_type),
      .dat_err_set(dat_err_set),
      .dat_err_way(dat_err_way),
      .dat_err_syn(dat_err_syn)
  );

  // Register the bandwidth settings at the slice input
  localparam [MBW_CFG_W-1:0] MBW_CFG_RESET = {
    MBW_RESET[MBW_EN_BIT],
    MBW_RESET[MBW_BURST_LSB+:MBW_BURST_W],
    MBW_RESET[MBW_RATE_LSB+:MBW_RATE_W]
  };

  reg [NUM_CLASSES*MBW_CFG_W-1:0] cfg_mbw_q;

  always @(posedge clk or negedge slice_rst_n) begin
    if (!slice_rst_n) begin
      cfg_mbw_q <= {NUM_CLASSES{MBW_CFG_RESET}};
    end else begin
      cfg_mbw_q <= cfg_mbw;
    end
  end

  // Memory bandwidth regulator
  kl_mbw #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_mbw (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_mbw(cfg_mbw_q),
      .mbw_gnt_valid(mbw_gnt_valid),
      .mbw_gnt_cls(mbw_gnt_cls),
      .mbw_gnt_rd(mbw_gnt_rd),
      .mbw_gnt_wr(mbw_gnt_wr),
      .mbw_allow(mbw_allow)
  );

  // Trackers and snoops
  kl_trk #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_trk (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_slice_id(cfg_slice_id),
      .cfg_quota(cfg_quota),
      .trk_free_valid(trk_free_valid),
      .trk_free_idx(trk_free_idx),
      .trk_cls_open(trk_cls_open),
      .ing_alloc_valid(ing_alloc_valid),
      .ing_alloc_trk(ing_alloc_trk),
      .ing_alloc_pool(ing_alloc_pool),
      .ing_alloc_op(ing_alloc_op),
      .ing_alloc_src(ing_alloc_src),
      .ing_alloc_line(ing_alloc_line),
      .ing_alloc_cls(ing_alloc_cls),
      .ing_alloc_core(ing_alloc_core),
      .ing_alloc_rid(ing_alloc_rid),
      .ing_alloc_way(ing_alloc_way),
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
      .trk_own_valid(trk_own_valid),
      .trk_own_set(trk_own_set),
      .trk_own_way(trk_own_way),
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
      .pipe_res_vic_cls_p4(pipe_res_vic_cls_p4),
      .pipe_res_pred_p4(pipe_res_pred_p4),
      .pipe_res_evb_p4(pipe_res_evb_p4),
      .ursp_ack_valid(ursp_ack_valid),
      .ursp_flit(fab_ursp_flit),
      .ursp_core(fab_ursp_core[CORE_W-1:0]),
      .fab_udat_valid(fab_udat_valid),
      .fab_udat_flit(fab_udat_flit),
      .fab_udat_core(fab_udat_core[CORE_W-1:0]),
      .slice_drsp_valid(slice_drsp_valid),
      .slice_drsp_core(slice_drsp_core),
      .slice_drsp_flit(slice_drsp_flit),
      .fab_drsp_ready(fab_drsp_ready),
      .trk_tag_wr_valid(trk_tag_wr_valid),
      .trk_tag_wr_set(trk_tag_wr_set),
      .trk_tag_wr_way(trk_tag_wr_way),
      .trk_tag_wr_entry(trk_tag_wr_entry),
      .tag_trk_wr_ready(tag_trk_wr_ready),
      .trk_dat_rd_valid(trk_dat_rd_valid),
      .trk_dat_rd_set(trk_dat_rd_set),
      .trk_dat_rd_way(trk_dat_rd_way),
      .trk_dat_rd_tag(trk_dat_rd_tag),
      .dat_trk_rd_ready(dat_trk_rd_ready),
      .trk_dat_wr_valid(trk_dat_wr_valid),
      .trk_dat_wr_set(trk_dat_wr_set),
      .trk_dat_wr_way(trk_dat_wr_way),
      .trk_dat_wr_trk(trk_dat_wr_trk),
      .trk_dat_wr_data(trk_dat_wr_data),
      .dat_trk_wr_ready(dat_trk_wr_ready),
      .dat_wr_done_valid(dat_wr_done_valid),
      .dat_wr_done_trk(dat_wr_done_trk),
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
      .dat_mrg_done_valid(dat_mrg_done_valid),
      .dat_mrg_done_trk(dat_mrg_done_trk),
      .dat_mrg_done_wrote(dat_mrg_done_wrote),
      .dat_mrg_done_refetch(dat_mrg_done_refetch),
      .dat_mrg_done_at_err(dat_mrg_done_at_err),
      .dat_mrg_done_old(dat_mrg_done_old),
      .dat_rsp_valid_d4(dat_rsp_valid_d4),
      .dat_rsp_tag_d4(dat_rsp_tag_d4),
      .dat_rsp_ue_d4(dat_rsp_ue_d4),
      .dat_rsp_ce_d4(dat_rsp_ce_d4),
      .trk_d4_line(trk_d4_line),
      .trk_mnt_active(trk_mnt_active),
      .trk_scrub_active(trk_scrub_active),
      .trk_dout_valid(trk_dout_valid),
      .trk_dout_tag(trk_dout_tag),
      .trk_dout_data(trk_dout_data),
      .trk_dout_err(trk_dout_err),
      .dout_trk_ready(dout_trk_ready),
      .trk_fwd_pre(trk_fwd_pre),
      .trk_fwd_valid(trk_fwd_valid),
      .trk_fwd_tag(trk_fwd_tag),
      .trk_fwd_data(trk_fwd_data),
      .trk_fwd_err(trk_fwd_err),
      .dout_fwd_take(dout_fwd_take),
      .trk_at_valid(trk_at_valid),
      .trk_at_tag(trk_at_tag),
      .trk_at_old(trk_at_old),
      .trk_at_err(trk_at_err),
      .dout_at_ready(dout_at_ready),
      .trk_atom_done(trk_atom_done),
      .trk_atom_err(trk_atom_err),
      .trk_rb_release(trk_rb_release),
      .trk_snp_job_valid(trk_snp_job_valid),
      .trk_snp_job_trk(trk_snp_job_trk),
      .trk_snp_job_op(trk_snp_job_op),
      .trk_snp_job_line(trk_snp_job_line),
      .trk_snp_job_mask(trk_snp_job_mask),
      .trk_snp_job_backinv(trk_snp_job_backinv),
      .snp_job_ready(snp_job_ready),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .snp_done_data(snp_done_data),
      .snp_done_keep(snp_done_keep),
      .trk_ar_valid(trk_ar_valid),
      .trk_ar_id(trk_ar_id),
      .trk_ar_line(trk_ar_line),
      .axim_ar_ready(axim_ar_ready),
      .mbw_allow(mbw_allow),
      .mbw_gnt_valid(mbw_gnt_valid),
      .mbw_gnt_cls(mbw_gnt_cls),
      .mbw_gnt_rd(mbw_gnt_rd),
      .mbw_gnt_wr(mbw_gnt_wr),
      .mbw_gnt_trk(mbw_gnt_trk),
      .mbw_ask_cls(mbw_ask_cls),
      .axim_r_valid(axim_r_valid),
      .axim_r_id(axim_r_id),
      .axim_r_beat(axim_r_beat),
      .axim_r_data(axim_r_data),
      .axim_r_err(axim_r_err),
      .axim_r_resp(axim_r_resp),
      .trk_evb_alloc_valid(trk_evb_alloc_valid),
      .trk_evb_alloc_line(trk_evb_alloc_line),
      .evb_alloc_ready(evb_alloc_ready),
      .evb_alloc_idx(evb_alloc_idx),
      .trk_evb_wr_valid(trk_evb_wr_valid),
      .trk_evb_wr_idx(trk_evb_wr_idx),
      .trk_evb_wr_data(trk_evb_wr_data),
      .trk_evb_wr_strb(trk_evb_wr_strb),
      .evb_trk_wr_ready(evb_trk_wr_ready),
      .trk_evb_commit_valid(trk_evb_commit_valid),
      .trk_evb_commit_idx(trk_evb_commit_idx),
      .trk_evb_commit_drop(trk_evb_commit_drop),
      .evb_free_valid(evb_free_valid),
      .evb_free_idx(evb_free_idx),
      .evb_free_err(evb_free_err),
      .stq_adm_handle(stq_adm_handle),
      .stq_adm_full(stq_adm_full),
      .stq_adm_strb(stq_adm_strb),
      .stq_adm_data(stq_adm_data),
      .slice_stc_valid(slice_stc_valid),
      .slice_stc_flit(slice_stc_flit),
      .trk_occ_dec_valid(trk_occ_dec_valid),
      .trk_occ_dec_cls(trk_occ_dec_cls),
      .trk_retire_valid(trk_retire_valid),
      .trk_retire_idx(trk_retire_idx),
      .trk_vic_gone(trk_vic_gone),
      .trk_err_valid(trk_err_valid),
      .trk_err_type(trk_err_type),
      .trk_err_set(trk_err_set),
      .trk_err_way(trk_err_way),
      .trk_err_line(trk_err_line),
      .trk_err_syn(trk_err_syn)
  );

  kl_snp #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_snp (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_slice_id(cfg_slice_id),
      .trk_snp_job_valid(trk_snp_job_valid),
      .trk_snp_job_trk(trk_snp_job_trk),
      .trk_snp_job_op(trk_snp_job_op),
      .trk_snp_job_line(trk_snp_job_line),
      .trk_snp_job_mask(trk_snp_job_mask),
      .trk_snp_job_backinv(trk_snp_job_backinv),
      .snp_job_ready(snp_job_ready),
      .slice_snp_valid(slice_snp_valid),
      .slice_snp_core(slice_snp_core),
      .slice_snp_flit(slice_snp_flit),
      .fab_snp_ready(fab_snp_ready),
      .ursp_snp_valid(ursp_snp_valid),
      .ursp_flit(fab_ursp_flit),
      .ursp_core(fab_ursp_core[CORE_W-1:0]),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .snp_done_data(snp_done_data),
      .snp_done_keep(snp_done_keep),
      .snp_ev_snoop(snp_ev_snoop),
      .snp_ev_backinv(snp_ev_backinv),
      .snp_err_valid(snp_err_valid),
      .snp_err_type(snp_err_type),
      .snp_err_set(snp_err_set),
      .snp_err_way(snp_err_way),
      .snp_err_line(snp_err_line),
      .snp_err_syn(snp_err_syn)
  );

  // Eviction buffer, memory master and data out
  kl_evb #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_evb (
      .clk(clk),
      .rst_n(slice_rst_n),
      .trk_evb_alloc_valid(trk_evb_alloc_valid),
      .trk_evb_alloc_line(trk_evb_alloc_line),
      .evb_alloc_ready(evb_alloc_ready),
      .evb_alloc_idx(evb_alloc_idx),
      .trk_evb_wr_valid(trk_evb_wr_valid),
      .trk_evb_wr_idx(trk_evb_wr_idx),
      .trk_evb_wr_data(trk_evb_wr_data),
      .trk_evb_wr_strb(trk_evb_wr_strb),
      .evb_trk_wr_ready(evb_trk_wr_ready),
      .dat_rsp_valid_d4(dat_rsp_valid_d4),
      .dat_rsp_tag_d4(dat_rsp_tag_d4),
      .dat_rsp_data_d4(dat_rsp_data_d4),
      .trk_evb_commit_valid(trk_evb_commit_valid),
      .trk_evb_commit_idx(trk_evb_commit_idx),
      .trk_evb_commit_drop(trk_evb_commit_drop),
      .evb_free_valid(evb_free_valid),
      .evb_free_idx(evb_free_idx),
      .evb_free_err(evb_free_err),
      .pipe_cmp_valid_p1(pipe_cmp_valid_p1),
      .pipe_cmp_line_p1(pipe_cmp_line_p1),
      .evb_cmp_hit_p2(evb_cmp_hit_p2),
      .evb_cmp_idx_p2(evb_cmp_idx_p2),
      .evb_busy(evb_busy),
      .evb_aw_valid(evb_aw_valid),
      .evb_aw_idx(evb_aw_idx),
      .evb_aw_line(evb_aw_line),
      .axim_aw_ready(axim_aw_ready),
      .evb_w_valid(evb_w_valid),
      .evb_w_data(evb_w_data),
      .evb_w_strb(evb_w_strb),
      .evb_w_last(evb_w_last),
      .axim_w_ready(axim_w_ready),
      .axim_b_valid(axim_b_valid),
      .axim_b_id(axim_b_id),
      .axim_b_err(axim_b_err),
      .axim_b_resp(axim_b_resp),
      .evb_ev_writeback(evb_ev_writeback),
      .evb_err_valid(evb_err_valid),
      .evb_err_type(evb_err_type),
      .evb_err_set(evb_err_set),
      .evb_err_way(evb_err_way),
      .evb_err_line(evb_err_line),
      .evb_err_syn(evb_err_syn)
  );

  kl_axim #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_axim (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_slice_id(cfg_slice_id),
      .trk_ar_valid(trk_ar_valid),
      .trk_ar_id(trk_ar_id),
      .trk_ar_line(trk_ar_line),
      .axim_ar_ready(axim_ar_ready),
      .axim_r_valid(axim_r_valid),
      .axim_r_id(axim_r_id),
      .axim_r_beat(axim_r_beat),
      .axim_r_data(axim_r_data),
      .axim_r_err(axim_r_err),
      .axim_r_resp(axim_r_resp),
      .evb_aw_valid(evb_aw_valid),
      .evb_aw_idx(evb_aw_idx),
      .evb_aw_line(evb_aw_line),
      .axim_aw_ready(axim_aw_ready),
      .evb_w_valid(evb_w_valid),
      .evb_w_data(evb_w_data),
      .evb_w_strb(evb_w_strb),
      .evb_w_last(evb_w_last),
      .axim_w_ready(axim_w_ready),
      .axim_b_valid(axim_b_valid),
      .axim_b_id(axim_b_id),
      .axim_b_err(axim_b_err),
      .axim_b_resp(axim_b_resp),
      .mem_arvalid(mem_arvalid),
      .mem_arready(mem_arready),
      .mem_arid(mem_arid),
      .mem_araddr(mem_araddr),
      .mem_arlen(mem_arlen),
      .mem_arsize(mem_arsize),
      .mem_arburst(mem_arburst),
      .mem_rvalid(mem_rvalid),
      .mem_rready(mem_rready),
      .mem_rid(mem_rid),
      .mem_rdata(mem_rdata),
      .mem_rresp(mem_rresp),
      .mem_rlast(mem_rlast),
      .mem_awvalid(mem_awvalid),
      .mem_awready(mem_awready),
      .mem_awid(mem_awid),
      .mem_awaddr(mem_awaddr),
      .mem_awlen(mem_awlen),
      .mem_awsize(mem_awsize),
      .mem_awburst(mem_awburst),
      .mem_wvalid(mem_wvalid),
      .mem_wready(mem_wready),
      .mem_wdata(mem_wdata),
      .mem_wstrb(mem_wstrb),
      .mem_wlast(mem_wlast),
      .mem_bvalid(mem_bvalid),
      .mem_bready(mem_bready),
      .mem_bid(mem_bid),
      .mem_bresp(mem_bresp)
  );

  kl_dout #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_dout (
      .clk(clk),
      .rst_n(slice_rst_n),
      .cfg_slice_id(cfg_slice_id),
      .ing_rb_reserve(ing_rb_reserve),
      .pipe_rb_release_p4(pipe_rb_release_p4),
      .trk_rb_release(trk_rb_release),
      .dout_rb_avail(dout_rb_avail),
      .dat_pre_valid_d3(dat_pre_valid_d3),
      .dat_pre_tag_d3(dat_pre_tag_d3),
      .dat_rsp_valid_d4(dat_rsp_valid_d4),
      .dat_rsp_tag_d4(dat_rsp_tag_d4),
      .dat_rsp_data_d4(dat_rsp_data_d4),
      .dat_rsp_ue_d4(dat_rsp_ue_d4),
      .trk_dout_valid(trk_dout_valid),
      .trk_dout_tag(trk_dout_tag),
      .trk_dout_data(trk_dout_data),
      .trk_dout_err(trk_dout_err),
      .dout_trk_ready(dout_trk_ready),
      .trk_fwd_pre(trk_fwd_pre),
      .trk_fwd_valid(trk_fwd_valid),
      .trk_fwd_tag(trk_fwd_tag),
      .trk_fwd_data(trk_fwd_data),
      .trk_fwd_err(trk_fwd_err),
      .dout_fwd_take(dout_fwd_take),
      .trk_at_valid(trk_at_valid),
      .trk_at_tag(trk_at_tag),
      .trk_at_old(trk_at_old),
      .trk_at_err(trk_at_err),
      .dout_at_ready(dout_at_ready),
      .slice_dout_req(slice_dout_req),
      .fab_dout_gnt(fab_dout_gnt),
      .slice_dout_valid(slice_dout_valid),
      .slice_dout_dest(slice_dout_dest),
      .slice_dout_flit(slice_dout_flit)
  );

  // Log a slice ID out of range with the core that sent it
  localparam [3:0] PROTO_SLICE_ID = 4'd5;
  wire [ERR_SYN_W-1:0] ursp_slice_err_syn = {fab_ursp_core, PROTO_SLICE_ID};
  wire [ERR_SYN_W-1:0] udat_slice_err_syn = {fab_udat_core, PROTO_SLICE_ID};

  // Counters and error log
  kl_sregs #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_sregs (
      .clk(clk),
      .rst_n(slice_rst_n),
      .regs_req_valid(regs_req_valid),
      .regs_req_write(regs_req_write),
      .regs_req_addr(regs_req_addr),
      .regs_req_wdata(regs_req_wdata),
      .slice_regs_ack(slice_regs_ack),
      .slice_regs_rdata(slice_regs_rdata),
      .slice_regs_err(slice_regs_err),
      .ev_lookup(pipe_ev_lookup),
      .ev_hit(pipe_ev_hit),
      .ev_miss(pipe_ev_miss),
      .ev_fill(pipe_ev_fill),
      .ev_evict(pipe_ev_evict),
      .trk_atom_done(trk_atom_done),
      .trk_atom_err(trk_atom_err),
      .mbw_gnt_valid(mbw_gnt_valid),
      .mbw_gnt_cls(mbw_gnt_cls),
      .mbw_gnt_rd(mbw_gnt_rd),
      .mbw_gnt_wr(mbw_gnt_wr),
      .mbw_ask_cls(mbw_ask_cls),
      .mbw_allow(mbw_allow),
      .ev_writeback(evb_ev_writeback),
      .ev_snoop(snp_ev_snoop),
      .ev_backinv(snp_ev_backinv),
      .ev_cls_hit(pipe_ev_cls_hit),
      .ev_cls_miss(pipe_ev_cls_miss),
      .occ_count(qos_occ_count),
      .repl_escape_points(repl_escape_points),
      .repl_winners(repl_winners),
      .err_valid({
        fab_udat_bad_slice,
        fab_ursp_bad_slice,
        ing_err_valid,
        evb_err_valid,
        snp_err_valid,
        trk_err_valid,
        dat_err_valid,
        repl_err_valid,
        pipe_err_valid
      }),
      .err_type({
        ERR_PROTOCOL,
        ERR_PROTOCOL,
        ing_err_type,
        evb_err_type,
        snp_err_type,
        trk_err_type,
        dat_err_type,
        repl_err_type,
        pipe_err_type
      }),
      .err_set({
        {(2 * SET_W) {1'b0}},
        ing_err_set,
        evb_err_set,
        snp_err_set,
        trk_err_set,
        dat_err_set,
        repl_err_set,
        pipe_err_set
      }),
      .err_way({
        {(2 * WAY_W) {1'b0}},
        ing_err_way,
        evb_err_way,
        snp_err_way,
        trk_err_way,
        dat_err_way,
        repl_err_way,
        pipe_err_way
      }),
      .err_line({
        {(2 * LINE_W) {1'b0}},
        ing_err_line,
        evb_err_line,
        snp_err_line,
        trk_err_line,
        trk_d4_line,
        repl_err_line,
        pipe_err_line
      }),
      .err_syn({
        udat_slice_err_syn,
        ursp_slice_err_syn,
        ing_err_syn,
        evb_err_syn,
        snp_err_syn,
        trk_err_syn,
        dat_err_syn,
        repl_err_syn,
        pipe_err_syn
      }),
      .slice_err_event(slice_err_event)
  );

  assign slice_init_done = tag_init_done;

endmodule

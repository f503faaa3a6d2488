// Tracker entry with its flow start decode

module kl_fv_entry_top #(
    parameter NUM_SLICES = 1,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4,
    parameter LIMITS     = 1,
    parameter LIM_GRANT  = 2,
    parameter LIM_MEM    = 3,
    parameter LIM_CORE   = 3,
    parameter LIM_PIPE   = 3,
    parameter LIM_DATA   = 2,
    parameter LIM_WAKE   = 3,
    parameter LIM_RETRY  = 1,
    parameter REFETCH    = 1,
    parameter ATOMICS    = 2
) (
    clk,
    rst_n,
    offer,
    alloc_en,
    alloc_op,
    alloc_src,
    alloc_line,
    alloc_cls,
    alloc_core,
    alloc_rid,
    alloc_way,
    alloc_full,
    reent_take,
    res_en,
    res_now,
    res_kind,
    res_act,
    res_way,
    res_entry,
    res_data_op,
    res_vic_valid,
    res_vic_line,
    res_vic_dirty,
    res_vic_evb,
    res_pred,
    res_evb,
    res_snp_mask,
    res_vic_mask,
    res_vic_chain,
    rechain,
    rechain_pred,
    pred_vic_gone,
    retire_valid,
    retire_idx,
    retire_own,
    retire_set,
    evb_free_valid,
    evb_free_idx,
    retiring,
    gnt_drsp,
    gnt_snp,
    gnt_mem,
    gnt_ealloc,
    ealloc_idx,
    gnt_commit,
    gnt_dat_rd,
    gnt_buf,
    gnt_tag,
    gnt_rbrel,
    snp_done_en,
    snp_done_data,
    snp_done_keep,
    ack_en,
    buf_wr_en,
    buf_wr_r,
    buf_wr_fwd,
    buf_wr_arr,
    buf_wr_err,
    evb_wr_en,
    wq_take_en,
    buf_release,
    dout_acc,
    wr_done_en,
    d4_evb_en,
    d4_bad_en,
    d4_scrub_en,
    d4_scrub_fix,
    d4_core_en,
    mrg_done_en,
    mrg_wrote,
    mrg_refetch,
    at_in_en,
    at_in_bad,
    gnt_aerr,
    ans_done_en,
    sdat_evb_en,
    gnt_sdat,
    gnt_stc,
    evb_free_err,
    active,
    own_valid,
    set,
    own_way,
    line,
    vic_line,
    op,
    src,
    cls,
    core,
    rid,
    req_way,
    fresh,
    replay,
    pred,
    vic_gone,
    reent_ready,
    block_want,
    rq_drsp,
    drsp_op,
    rq_snp,
    snp_op,
    snp_line,
    snp_mask,
    snp_backinv,
    rq_mem,
    mem_rd,
    mem_wr,
    rq_ealloc,
    rq_commit,
    commit_drop,
    evb_idx,
    rq_dat_rd,
    dat_rd_evb,
    dat_rd_scrub,
    data_op,
    rq_buf,
    buf_to_arr,
    buf_to_dout,
    r_err,
    fwd_ok,
    arr_ok,
    rq_tag,
    fin_entry,
    rq_retire,
    rq_rbrel,
    udat_expect,
    udat_mask,
    udat_evb,
    udat_arr,
    ack_expect,
    evb_line,
    rq_sdat,
    sdat_to_evb,
    rq_stc,
    stc_resp,
    evb_waiting,
    way_waiting,
    at_op,
    at_expect,
    at_ready,
    rq_aerr,
    mrg_dirty,
    reran,
    inv_way,
    inv_cls
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  // Allocation and re-entry
  input wire offer;
  input wire alloc_en;
  input wire [OP_W-1:0] alloc_op;
  input wire [SRC_W-1:0] alloc_src;
  input wire [LINE_W-1:0] alloc_line;
  input wire [CLS_W-1:0] alloc_cls;
  input wire [CORE_W-1:0] alloc_core;
  input wire [MSG_RID_W-1:0] alloc_rid;
  input wire [WAY_W-1:0] alloc_way;
  input wire alloc_full;
  input wire reent_take;

  // Lookup result
  input wire res_en;
  input wire res_now;
  input wire [RES_W-1:0] res_kind;
  input wire [ACT_W-1:0] res_act;
  input wire [WAY_W-1:0] res_way;
  input wire [TE_DATA_W-1:0] res_entry;
  input wire [DDAT_OP_W-1:0] res_data_op;
  input wire res_vic_valid;
  input wire [LINE_W-1:0] res_vic_line;
  input wire res_vic_dirty;
  input wire res_vic_evb;
  input wire [TRK_W-1:0] res_pred;
  input wire [EVB_W-1:0] res_evb;
  input wire [NUM_CORES-1:0] res_snp_mask;
  input wire [NUM_CORES-1:0] res_vic_mask;
  input wire res_vic_chain;
  input wire rechain;
  input wire [TRK_W-1:0] rechain_pred;
  input wire pred_vic_gone;

  // Wake-up sources
  input wire retire_valid;
  input wire [TRK_W-1:0] retire_idx;
  input wire retire_own;
  input wire [SET_W-1:0] retire_set;
  input wire evb_free_valid;
  input wire [EVB_W-1:0] evb_free_idx;
  input wire retiring;

  // Grants
  input wire gnt_drsp;
  input wire gnt_snp;
  input wire gnt_mem;
  input wire gnt_ealloc;
  input wire [EVB_W-1:0] ealloc_idx;
  input wire gnt_commit;
  input wire gnt_dat_rd;
  input wire gnt_buf;
  input wire gnt_tag;
  input wire gnt_rbrel;

  // Completions
  input wire snp_done_en;
  input wire snp_done_data;
  input wire [NUM_CORES-1:0] snp_done_keep;
  input wire ack_en;
  input wire buf_wr_en;
  input wire buf_wr_r;
  input wire buf_wr_fwd;
  input wire buf_wr_arr;
  input wire buf_wr_err;
  input wire evb_wr_en;
  input wire wq_take_en;
  input wire buf_release;
  input wire dout_acc;
  input wire wr_done_en;
  input wire d4_evb_en;
  input wire d4_bad_en;
  input wire d4_scrub_en;
  input wire d4_scrub_fix;
  input wire d4_core_en;
  input wire mrg_done_en;
  input wire mrg_wrote;
  input wire mrg_refetch;
  input wire at_in_en;
  input wire at_in_bad;
  input wire gnt_aerr;
  input wire ans_done_en;
  input wire sdat_evb_en;
  input wire gnt_sdat;
  input wire gnt_stc;
  input wire evb_free_err;

  // State
  output wire active;
  output wire own_valid;
  output wire [SET_W-1:0] set;
  output wire [WAY_W-1:0] own_way;
  output wire [LINE_W-1:0] line;
  output wire [LINE_W-1:0] vic_line;
  output wire [OP_W-1:0] op;
  output wire [SRC_W-1:0] src;
  output wire [CLS_W-1:0] cls;
  output wire [CORE_W-1:0] core;
  output wire [MSG_RID_W-1:0] rid;
  output wire [WAY_W-1:0] req_way;
  output wire fresh;
  output wire replay;
  output wire [TRK_W-1:0] pred;
  output wire vic_gone;
  output wire reent_ready;
  output wire block_want;

  // Requests
  output wire rq_drsp;
  output wire [DRSP_OP_W-1:0] drsp_op;
  output wire rq_snp;
  output wire [SNP_OP_W-1:0] snp_op;
  output wire [LINE_W-1:0] snp_line;
  output wire [NUM_CORES-1:0] snp_mask;
  output wire snp_backinv;
  output wire rq_mem;
  output wire mem_rd;
  output wire mem_wr;
  output wire rq_ealloc;
  output wire rq_commit;
  output wire commit_drop;
  output wire [EVB_W-1:0] evb_idx;
  output wire rq_dat_rd;
  output wire dat_rd_evb;
  output wire dat_rd_scrub;
  output wire [DDAT_OP_W-1:0] data_op;
  output wire rq_buf;
  output wire buf_to_arr;
  output wire buf_to_dout;
  output wire r_err;
  output wire fwd_ok;
  output wire arr_ok;
  output wire rq_tag;
  output wire [TE_DATA_W-1:0] fin_entry;
  output wire rq_retire;
  output wire rq_rbrel;

  // Expected messages
  output wire udat_expect;
  output wire [NUM_CORES-1:0] udat_mask;
  output wire udat_evb;
  output wire udat_arr;
  output wire ack_expect;

  // Stash requests
  output wire [LINE_W-1:0] evb_line;
  output wire rq_sdat;
  output wire sdat_to_evb;
  output wire rq_stc;
  output wire [1:0] stc_resp;

  // Wait for an eviction-buffer write
  output wire evb_waiting;
  output wire way_waiting;

  // Atomic requests, merge dirty bit and refetch
  output wire at_op;
  output wire at_expect;
  output wire at_ready;
  output wire rq_aerr;
  output wire mrg_dirty;
  output wire reran;
  output wire inv_way;
  output wire [CLS_W-1:0] inv_cls;

  // Flow start of the result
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

  // Decode the flow start as the tracker table does
  kl_trk_start #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_start (
      .res_kind(res_kind),
      .res_act(res_act),
      .res_snp_mask(res_snp_mask),
      .res_vic_valid(res_vic_valid),
      .res_vic_evb(res_vic_evb),
      .res_vic_mask(res_vic_mask),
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

  kl_trk_entry #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_entry (
      .*
  );

  // Constrain the inputs and check the entry
  kl_fv_entry #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES),
      .FORMAL    (1),
      .LIMITS    (LIMITS),
      .LIM_GRANT (LIM_GRANT),
      .LIM_MEM   (LIM_MEM),
      .LIM_CORE  (LIM_CORE),
      .LIM_PIPE  (LIM_PIPE),
      .LIM_DATA  (LIM_DATA),
      .LIM_WAKE  (LIM_WAKE),
      .LIM_RETRY (LIM_RETRY),
      .REFETCH   (REFETCH),
      .ATOMICS   (ATOMICS)
  ) u_fv_entry (
      .*
  );

  kl_fv_start u_fv_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule

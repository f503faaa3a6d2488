// Tracker pools and chains with the entries constrained

module kl_fv_chain_top #(
    parameter NUM_SLICES = 1,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4
) (
    clk,
    rst_n,
    cfg_quota,
    active,
    own_valid,
    fresh,
    reent_ready,
    evb_waiting,
    way_waiting,
    block_want,
    vic_gone,
    pred_all,
    line_all,
    vic_line_all,
    set_all,
    cls_all,
    op_all,
    src_all,
    core_all,
    rid_all,
    way_all,
    replay_all,
    retiring,
    retire_valid,
    retire_idx,
    ing_alloc_valid,
    ing_alloc_pool,
    ing_alloc_cls,
    pipe_cmp_valid_p1,
    pipe_cmp_line_p1,
    pipe_cmp_trk_p1,
    pipe_res_valid_p4,
    pipe_res_trk_p4,
    pipe_res_kind_p4,
    pipe_res_vic_valid_p4,
    pipe_res_vic_line_p4,
    pipe_res_evb_p4,
    evb_take_valid,
    evb_take_idx,
    evb_free_valid,
    evb_free_idx,
    ing_reent_take
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CLASSES*QUOTA_W-1:0] cfg_quota;
  input wire [TRK_NUM-1:0] active;
  input wire [TRK_NUM-1:0] own_valid;
  input wire [TRK_NUM-1:0] fresh;
  input wire [TRK_NUM-1:0] reent_ready;
  input wire [TRK_NUM-1:0] evb_waiting;
  input wire [TRK_NUM-1:0] way_waiting;
  input wire [TRK_NUM-1:0] block_want;
  input wire [TRK_NUM-1:0] vic_gone;
  input wire [TRK_NUM*TRK_W-1:0] pred_all;
  input wire [TRK_NUM*LINE_W-1:0] line_all;
  input wire [TRK_NUM*LINE_W-1:0] vic_line_all;
  input wire [TRK_NUM*SET_W-1:0] set_all;
  input wire [TRK_NUM*CLS_W-1:0] cls_all;
  input wire [TRK_NUM*OP_W-1:0] op_all;
  input wire [TRK_NUM*SRC_W-1:0] src_all;
  input wire [TRK_NUM*CORE_W-1:0] core_all;
  input wire [TRK_NUM*MSG_RID_W-1:0] rid_all;
  input wire [TRK_NUM*WAY_W-1:0] way_all;
  input wire [TRK_NUM-1:0] replay_all;
  input wire [TRK_NUM-1:0] retiring;
  input wire retire_valid;
  input wire [TRK_W-1:0] retire_idx;
  input wire ing_alloc_valid;
  input wire [POOL_W-1:0] ing_alloc_pool;
  input wire [CLS_W-1:0] ing_alloc_cls;
  input wire pipe_cmp_valid_p1;
  input wire [LINE_W-1:0] pipe_cmp_line_p1;
  input wire [TRK_W-1:0] pipe_cmp_trk_p1;
  input wire pipe_res_valid_p4;
  input wire [TRK_W-1:0] pipe_res_trk_p4;
  input wire [RES_W-1:0] pipe_res_kind_p4;
  input wire pipe_res_vic_valid_p4;
  input wire [LINE_W-1:0] pipe_res_vic_line_p4;
  input wire [EVB_W-1:0] pipe_res_evb_p4;
  input wire evb_take_valid;
  input wire [EVB_W-1:0] evb_take_idx;
  input wire evb_free_valid;
  input wire [EVB_W-1:0] evb_free_idx;
  input wire ing_reent_take;

  wire [TRK_NUM-1:0] alloc_bit;
  wire [TRK_NUM-1:0] offer_bit;
  wire [2:0] trk_free_valid;
  wire [3*TRK_W-1:0] trk_free_idx;
  wire [NUM_CLASSES-1:0] trk_cls_open;
  wire trk_cmp_hit_p2;
  wire [TRK_W-1:0] trk_cmp_pred_p2;
  wire res_now;
  wire res_vic_chain;
  wire [TRK_NUM-1:0] rechain;
  wire [TRK_W-1:0] rechain_trk;
  wire [TRK_NUM-1:0] pred_vic_gone;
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
  wire [TRK_NUM-1:0] reent_take;
  wire trk_set_block_valid;
  wire [SET_W-1:0] trk_set_block_set;
  wire [TRK_W-1:0] trk_set_block_trk;

  kl_trk_chain #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_chain (
      .*
  );

  kl_fv_pool #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fv_pool (
      .*
  );

  kl_fv_pool_env #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fv_env (
      .*
  );

  kl_fv_start u_fv_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule

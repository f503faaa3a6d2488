// Tracker chains with abstract entries

module kl_fv_order_top #(
    parameter NUM_SLICES = 1,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4,
    parameter LIVE       = 3,
    parameter CHECKS     = 3,
    parameter PROGRESS   = 0,
    parameter RUN_BOUND  = 4,
    parameter TAKE_BOUND = 8,
    parameter WAKE_BOUND = 64,
    parameter SETS       = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [47:0] cfg_quota_pick,
    input logic pick_alloc,
    input logic pick_reent,
    input logic [1:0] pick_line,
    input logic pick_sw,
    input logic [3:0] pick_cls,
    input logic [2:0] pick_kind,
    input logic pick_vic,
    input logic pick_vic_tag,
    input logic [LIVE-1:0] pick_wake,
    input logic [LIVE-1:0] pick_done,
    input logic [LIVE-1:0] pick_block,
    input logic [LIVE-1:0] pick_gone,
    input logic pick_evb,
    input logic pick_grant,
    input logic [1:0] pick_grant_trk,
    input logic evb_take_valid,
    input logic evb_take_one,
    input logic evb_free_valid,
    input logic evb_free_one
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  logic [NUM_CLASSES*QUOTA_W-1:0] cfg_quota;
  logic [EVB_W-1:0] evb_take_idx;
  logic [EVB_W-1:0] evb_free_idx;

  // Two eviction-buffer entries are enough for the waits on them
  assign evb_take_idx = EVB_W'(evb_take_one);
  assign evb_free_idx = EVB_W'(evb_free_one);
  logic [TRK_NUM-1:0] active;
  logic [TRK_NUM-1:0] own_valid;
  logic [TRK_NUM-1:0] fresh;
  logic [TRK_NUM-1:0] reent_ready;
  logic [TRK_NUM-1:0] evb_waiting;
  logic [TRK_NUM-1:0] way_waiting;
  logic [TRK_NUM-1:0] block_want;
  logic [TRK_NUM-1:0] vic_gone;
  logic [TRK_NUM*TRK_W-1:0] pred_all;
  logic [TRK_NUM*LINE_W-1:0] line_all;
  logic [TRK_NUM*LINE_W-1:0] vic_line_all;
  logic [TRK_NUM*SET_W-1:0] set_all;
  logic [TRK_NUM*CLS_W-1:0] cls_all;
  logic [TRK_NUM*OP_W-1:0] op_all;
  logic [TRK_NUM-1:0] retiring;
  logic retire_valid;
  logic [TRK_W-1:0] retire_idx;
  logic ing_alloc_valid;
  logic [POOL_W-1:0] ing_alloc_pool;
  logic [CLS_W-1:0] ing_alloc_cls;
  logic [TRK_NUM-1:0] alloc_bit;
  logic [TRK_NUM-1:0] offer_bit;
  logic [2:0] trk_free_valid;
  logic [3*TRK_W-1:0] trk_free_idx;
  logic [NUM_CLASSES-1:0] trk_cls_open;
  logic pipe_cmp_valid_p1;
  logic [LINE_W-1:0] pipe_cmp_line_p1;
  logic [TRK_W-1:0] pipe_cmp_trk_p1;
  logic trk_cmp_hit_p2;
  logic [TRK_W-1:0] trk_cmp_pred_p2;
  logic pipe_res_valid_p4;
  logic [TRK_W-1:0] pipe_res_trk_p4;
  logic [RES_W-1:0] pipe_res_kind_p4;
  logic pipe_res_vic_valid_p4;
  logic [LINE_W-1:0] pipe_res_vic_line_p4;
  logic [EVB_W-1:0] pipe_res_evb_p4;
  logic res_now;
  logic res_vic_chain;
  logic [TRK_NUM-1:0] rechain;
  logic [TRK_W-1:0] rechain_trk;
  logic [TRK_NUM-1:0] pred_vic_gone;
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
  logic [TRK_NUM-1:0] reent_take;
  logic trk_set_block_valid;
  logic [SET_W-1:0] trk_set_block_set;
  logic [TRK_W-1:0] trk_set_block_trk;

  // Quotas up to 7, enough for the modelled trackers
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_quota
    assign cfg_quota[c*QUOTA_W+:QUOTA_W] = QUOTA_W'(cfg_quota_pick[c*3+:3]);
  end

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
      .src_all('0),
      .core_all('0),
      .rid_all('0),
      .way_all('0),
      .replay_all('0),
      .retiring(retiring),
      .retire_valid(retire_valid),
      .retire_idx(retire_idx),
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
      .evb_take_idx(evb_take_idx),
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

  kl_fv_chain_env #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES),
      .LIVE      (LIVE),
      .PROGRESS  (PROGRESS),
      .RUN_BOUND (RUN_BOUND),
      .TAKE_BOUND(TAKE_BOUND),
      .SETS      (SETS)
  ) u_env (
      .*
  );

  kl_fv_chain #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES),
      .LIVE      (LIVE),
      .CHECKS    (CHECKS)
  ) u_fv_chain (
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

  kl_fv_wake #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES),
      .LIVE      (LIVE),
      .TAKE_BOUND(TAKE_BOUND),
      .WAKE_BOUND(WAKE_BOUND)
  ) u_fv_wake (
      .*
  );

  kl_fv_start u_fv_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule

// Ingress and pipeline unit testbench

`timescale 1ns / 1ps

module tb_kl_pipe;

  parameter NUM_SLICES = 4;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 8;
  parameter NUM_CORES = 4;
  parameter SLICE_ID = 1;

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  localparam STAGES = 5;
  localparam BANK_DEPTH = 8;
  localparam INIT_CYCLES = 20;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.302 clk = ~clk;
  end

  // Configuration
  logic [2:0] cfg_slice_id;
  logic [NUM_CLASSES*NUM_WAYS-1:0] cfg_way_mask;

  // Ingress ports
  logic [NUM_CORES-1:0] fab_req_valid;
  logic [NUM_CORES*REQ_W-1:0] fab_req_flit;
  logic [NUM_CORES-1:0] ing_req_ready;
  logic aux_req_valid;
  logic [SRC_W-1:0] aux_req_src;
  logic [OP_W-1:0] aux_req_op;
  logic [LINE_W-1:0] aux_req_line;
  logic [CLS_W-1:0] aux_req_cls;
  logic [WAY_W-1:0] aux_req_way;
  logic aux_req_probe;
  logic aux_req_urgent;
  logic ing_aux_ready;
  logic mnt_range_valid;
  logic [LINE_W-1:0] mnt_range_first;
  logic [LINE_W-1:0] mnt_range_last;
  logic [1:0] pipe_mnt_act_p4;
  logic [WAY_W-1:0] pipe_mnt_res_way_p4;
  logic ing_probe_p1;
  logic pipe_mnt_valid_p4;
  logic pipe_mnt_retry_p4;
  logic [SRC_W-1:0] pipe_mnt_src_p4;
  logic [LINE_W-1:0] pipe_mnt_line_p4;
  logic [WAY_W-1:0] pipe_mnt_way_p4;
  logic tag_init_done;
  logic [TAG_BANKS-1:0] tag_bank_ok;
  logic [STAGES-1:0] pipe_stage_valid;
  logic [STAGES*SET_W-1:0] pipe_stage_set;
  logic [2:0] trk_free_valid;
  logic [3*TRK_W-1:0] trk_free_idx;
  logic [NUM_CLASSES-1:0] trk_cls_open;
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
  logic dat_bubble_req;
  logic dout_rb_avail;
  logic ing_rb_reserve;
  logic ing_adm_valid_p0;
  logic [SET_W-1:0] ing_adm_set_p0;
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
  logic ing_valid_p1;
  logic [TRK_W-1:0] ing_trk_p1;
  logic [OP_W-1:0] ing_op_p1;
  logic [SRC_W-1:0] ing_src_p1;
  logic [LINE_W-1:0] ing_line_p1;
  logic [CLS_W-1:0] ing_cls_p1;
  logic [CORE_W-1:0] ing_core_p1;
  logic [MSG_RID_W-1:0] ing_rid_p1;
  logic [WAY_W-1:0] ing_way_p1;
  logic ing_reent_p1;
  logic ing_replay_p1;
  logic ing_err_valid;
  logic [ERR_TYPE_W-1:0] ing_err_type;
  logic [SET_W-1:0] ing_err_set;
  logic [WAY_W-1:0] ing_err_way;
  logic [LINE_W-1:0] ing_err_line;
  logic [ERR_SYN_W-1:0] ing_err_syn;

  // Pipeline ports
  logic pipe_tag_rd_valid_p1;
  logic [SET_W-1:0] pipe_tag_rd_set_p1;
  logic [NUM_WAYS*TE_W-1:0] tag_rd_entry_p2;
  logic [RS_SET_W-1:0] tag_rd_rs_p2;
  logic pipe_cmp_valid_p1;
  logic [LINE_W-1:0] pipe_cmp_line_p1;
  logic [TRK_W-1:0] pipe_cmp_trk_p1;
  logic trk_cmp_hit_p2;
  logic [TRK_W-1:0] trk_cmp_pred_p2;
  logic evb_cmp_hit_p2;
  logic [EVB_W-1:0] evb_cmp_idx_p2;
  logic [TRK_NUM-1:0] trk_own_valid;
  logic [TRK_NUM*SET_W-1:0] trk_own_set;
  logic [TRK_NUM*WAY_W-1:0] trk_own_way;
  logic pipe_rp_valid_p3;
  logic [SET_W-1:0] pipe_rp_set_p3;
  logic [RS_SET_W-1:0] pipe_rp_rs_p3;
  logic [NUM_WAYS-1:0] pipe_rp_valid_ways_p3;
  logic [NUM_WAYS-1:0] pipe_rp_cand_p3;
  logic pipe_rp_hit_p3;
  logic [WAY_W-1:0] pipe_rp_hit_way_p3;
  logic [CLS_W-1:0] pipe_rp_cls_p3;
  logic pipe_rp_demand_p3;
  logic repl_victim_valid_p4;
  logic [WAY_W-1:0] repl_victim_way_p4;
  logic pipe_rp_commit_p4;
  logic pipe_dat_rd_valid_p4;
  logic [SET_W-1:0] pipe_dat_rd_set_p4;
  logic [WAY_W-1:0] pipe_dat_rd_way_p4;
  logic [DTAG_W-1:0] pipe_dat_rd_tag_p4;
  logic pipe_tag_wr_valid_p4;
  logic [SET_W-1:0] pipe_tag_wr_set_p4;
  logic [WAY_W-1:0] pipe_tag_wr_way_p4;
  logic [TE_DATA_W-1:0] pipe_tag_wr_entry_p4;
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
  logic pipe_rb_release_p4;
  logic pipe_occ_inc_valid_p4;
  logic [CLS_W-1:0] pipe_occ_inc_cls_p4;
  logic pipe_occ_dec_valid_p4;
  logic [CLS_W-1:0] pipe_occ_dec_cls_p4;
  logic pipe_ev_lookup;
  logic pipe_ev_hit;
  logic pipe_ev_miss;
  logic pipe_ev_fill;
  logic pipe_ev_evict;
  logic [NUM_CLASSES-1:0] pipe_ev_cls_hit;
  logic [NUM_CLASSES-1:0] pipe_ev_cls_miss;
  logic pipe_err_valid;
  logic [ERR_TYPE_W-1:0] pipe_err_type;
  logic [SET_W-1:0] pipe_err_set;
  logic [WAY_W-1:0] pipe_err_way;
  logic [LINE_W-1:0] pipe_err_line;
  logic [ERR_SYN_W-1:0] pipe_err_syn;

  // Occupancy
  logic trk_occ_dec_valid;
  logic [CLS_W-1:0] trk_occ_dec_cls;
  logic [NUM_CLASSES*OCC_W-1:0] qos_occ_count;

  // Tag read data from the model, encoded here
  logic [NUM_WAYS*TE_DATA_W-1:0] tb_tag_data_p2;
  logic [NUM_WAYS*TE_W-1:0] tb_tag_flip_p2;

  genvar gw;
  generate
    for (gw = 0; gw < NUM_WAYS; gw = gw + 1) begin : g_enc
      wire [TE_ECC_W-1:0] check;
      kl_lib_secded_enc #(
          .DATA_W (TE_DATA_W),
          .CHECK_W(TE_ECC_W)
      ) u_enc (
          .data (tb_tag_data_p2[gw*TE_DATA_W+:TE_DATA_W]),
          .check(check)
      );
      assign tag_rd_entry_p2[gw*TE_W+:TE_W] = {check, tb_tag_data_p2[gw*TE_DATA_W+:TE_DATA_W]} ^
          tb_tag_flip_p2[gw*TE_W+:TE_W];
    end
  endgenerate

  // Units under test
  kl_ingress #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .fab_req_valid(fab_req_valid),
      .fab_req_flit(fab_req_flit),
      .ing_req_ready(ing_req_ready),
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
      .rst_n(rst_n),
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
      .rst_n(rst_n),
      .pipe_occ_inc_valid_p4(pipe_occ_inc_valid_p4),
      .pipe_occ_inc_cls_p4(pipe_occ_inc_cls_p4),
      .pipe_occ_dec_valid_p4(pipe_occ_dec_valid_p4),
      .pipe_occ_dec_cls_p4(pipe_occ_dec_cls_p4),
      .trk_occ_dec_valid(trk_occ_dec_valid),
      .trk_occ_dec_cls(trk_occ_dec_cls),
      .qos_occ_count(qos_occ_count)
  );

  `include "kl_pipe_tb_types.svh"
  `include "kl_pipe_tb_models.svh"
  `include "kl_pipe_tb_env.svh"

pipe_env env;

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("[tb_kl_pipe] test %s, %0d slices, %0d sets, %0d ways, %0d cores", test, NUM_SLICES,
             NUM_SETS, NUM_WAYS, NUM_CORES);
    env = new(seed);

    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5;
    env.run_test(test);
    if (env.errors == 0 && env.checks > 0) begin
      $display("[tb_kl_pipe] %0d checks, %0d lookups, %0d errors", env.checks, env.lookups,
               env.errors);
      $display("TEST PASSED");
    end else begin
      $display("[tb_kl_pipe] %0d checks, %0d lookups, %0d errors", env.checks, env.lookups,
               env.errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

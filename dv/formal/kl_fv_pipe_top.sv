// Lookup result stage with its hit decision

module kl_fv_pipe_top #(
    parameter NUM_SLICES = 1,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4
) (
    clk,
    rst_n,
    res_slice,
    valid_p3,
    trk_p3,
    set_p3,
    tag_p3,
    cls_p3,
    core_p3,
    rid_p3,
    replay_p3,
    src_p3,
    probe_p3,
    line_p3,
    way_p3,
    demand_p3,
    dev_rd_p3,
    chain_p3,
    pred_p3,
    evb_p3,
    evb_idx_p3,
    hit_p3,
    hit_way_p3,
    hit_entry_p3,
    entry_p3,
    vic_ok_p3,
    way_line_p3,
    single_any_p3,
    single_way_p3,
    single_syn_p3,
    double_any_p3,
    double_way_p3,
    double_syn_p3,
    double_raw_p3,
    vic_double_p3,
    repl_victim_valid_p4,
    repl_victim_way_p4,
    op_p3,
    sw_p3,
    busy_ways_p3,
    double_p3,
    mnt_range_valid,
    mnt_range_first,
    mnt_range_last
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [SLICE_W-1:0] res_slice;
  input wire valid_p3;
  input wire [TRK_W-1:0] trk_p3;
  input wire [SET_W-1:0] set_p3;
  input wire [TAG_W-1:0] tag_p3;
  input wire [CLS_W-1:0] cls_p3;
  input wire [CORE_W-1:0] core_p3;
  input wire [MSG_RID_W-1:0] rid_p3;
  input wire replay_p3;
  input wire [SRC_W-1:0] src_p3;
  input wire probe_p3;
  input wire [LINE_W-1:0] line_p3;
  input wire [WAY_W-1:0] way_p3;
  input wire demand_p3;
  input wire dev_rd_p3;
  input wire chain_p3;
  input wire [TRK_W-1:0] pred_p3;
  input wire evb_p3;
  input wire [EVB_W-1:0] evb_idx_p3;
  input wire hit_p3;
  input wire [WAY_W-1:0] hit_way_p3;
  input wire [TE_DATA_W-1:0] hit_entry_p3;
  input wire [NUM_WAYS*TE_DATA_W-1:0] entry_p3;
  input wire [NUM_WAYS-1:0] vic_ok_p3;
  input wire [NUM_WAYS*LINE_W-1:0] way_line_p3;
  input wire single_any_p3;
  input wire [WAY_W-1:0] single_way_p3;
  input wire [TE_ECC_W-1:0] single_syn_p3;
  input wire double_any_p3;
  input wire [WAY_W-1:0] double_way_p3;
  input wire [TE_ECC_W-1:0] double_syn_p3;
  input wire [TE_DATA_W-1:0] double_raw_p3;
  input wire vic_double_p3;
  wire m_lookup_p3;
  wire m_found_p3;
  wire m_busy_p3;
  wire [ACT_W-1:0] m_act_p3;
  wire m_drop_p3;
  wire [WAY_W-1:0] m_way_p3;
  wire [TE_DATA_W-1:0] m_entry_p3;
  wire [NUM_CORES-1:0] m_mask_p3;
  wire m_evb_p3;
  wire [LINE_W-1:0] m_line_p3;
  wire m_in_range_p3;
  input wire repl_victim_valid_p4;
  input wire [WAY_W-1:0] repl_victim_way_p4;
  input wire [OP_W-1:0] op_p3;
  input wire sw_p3;
  input wire [NUM_WAYS-1:0] busy_ways_p3;
  input wire [NUM_WAYS-1:0] double_p3;
  input wire mnt_range_valid;
  input wire [LINE_W-1:0] mnt_range_first;
  input wire [LINE_W-1:0] mnt_range_last;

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
  wire [1:0] pipe_mnt_act_p4;
  wire [WAY_W-1:0] pipe_mnt_res_way_p4;
  wire stage_valid_p4;
  wire [SET_W-1:0] stage_set_p4;
  wire stage_valid_p5;
  wire [SET_W-1:0] stage_set_p5;

  wire [RES_W-1:0] hp_kind_p3;
  wire [ACT_W-1:0] hp_act_p3;
  wire [DDAT_OP_W-1:0] hp_data_op_p3;
  wire [NUM_CORES-1:0] hp_snp_p3;
  wire hp_wr_p3;
  wire [TE_DATA_W-1:0] hp_wr_entry_p3;
  wire hp_alloc_p3;

  // Decide the hit action from the same request and entry
  kl_pipe_hit #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_hit (
      .hp_op_p3      (op_p3),
      .hp_src_p3     (src_p3),
      .hp_core_p3    (core_p3),
      .hp_demand_p3  (demand_p3),
      .hp_dev_rd_p3  (dev_rd_p3),
      .hp_hit_p3     (hit_p3),
      .hp_entry_p3   (hit_entry_p3),
      .hp_kind_p3    (hp_kind_p3),
      .hp_act_p3     (hp_act_p3),
      .hp_data_op_p3 (hp_data_op_p3),
      .hp_snp_p3     (hp_snp_p3),
      .hp_wr_p3      (hp_wr_p3),
      .hp_wr_entry_p3(hp_wr_entry_p3),
      .hp_alloc_p3   (hp_alloc_p3)
  );

  // Decide a maintenance operation from the same lookup
  kl_pipe_mnt #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_mnt (
      .m_op_p3        (op_p3),
      .m_src_p3       (src_p3),
      .m_sw_p3        (sw_p3),
      .m_req_way_p3   (way_p3),
      .m_busy_ways_p3 (busy_ways_p3),
      .m_ways_p3      (entry_p3),
      .m_double_p3    (double_p3),
      .m_hit_p3       (hit_p3),
      .m_hit_way_p3   (hit_way_p3),
      .m_hit_entry_p3 (hit_entry_p3),
      .m_set_p3       (set_p3),
      .m_slice        (res_slice),
      .mnt_range_valid(mnt_range_valid),
      .mnt_range_first(mnt_range_first),
      .mnt_range_last (mnt_range_last),
      .m_lookup_p3    (m_lookup_p3),
      .m_found_p3     (m_found_p3),
      .m_busy_p3      (m_busy_p3),
      .m_act_p3       (m_act_p3),
      .m_drop_p3      (m_drop_p3),
      .m_way_p3       (m_way_p3),
      .m_entry_p3     (m_entry_p3),
      .m_mask_p3      (m_mask_p3),
      .m_evb_p3       (m_evb_p3),
      .m_line_p3      (m_line_p3),
      .m_in_range_p3  (m_in_range_p3)
  );

  // Land a fill on the double-bit way exactly when the victim is that way,
  // as the victim choice does
  reg vic_double_p4;
  reg [WAY_W-1:0] double_way_p4;

  always @(posedge clk) begin
    vic_double_p4 <= vic_double_p3;
    double_way_p4 <= double_way_p3;
  end

  m_vic_double :
  assume property (@(posedge clk) vic_double_p4 == (repl_victim_way_p4 == double_way_p4));

  kl_pipe_res #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_res (
      .*
  );

endmodule

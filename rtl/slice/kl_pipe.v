// Slice lookup pipeline

module kl_pipe #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_slice_id,
    cfg_way_mask,
    ing_valid_p1,
    ing_trk_p1,
    ing_op_p1,
    ing_src_p1,
    ing_line_p1,
    ing_cls_p1,
    ing_core_p1,
    ing_rid_p1,
    ing_way_p1,
    ing_reent_p1,
    ing_replay_p1,
    ing_probe_p1,
    mnt_range_valid,
    mnt_range_first,
    mnt_range_last,
    pipe_stage_valid,
    pipe_stage_set,
    pipe_tag_rd_valid_p1,
    pipe_tag_rd_set_p1,
    tag_rd_entry_p2,
    tag_rd_rs_p2,
    pipe_cmp_valid_p1,
    pipe_cmp_line_p1,
    pipe_cmp_trk_p1,
    trk_cmp_hit_p2,
    trk_cmp_pred_p2,
    evb_cmp_hit_p2,
    evb_cmp_idx_p2,
    trk_own_valid,
    trk_own_set,
    trk_own_way,
    pipe_rp_valid_p3,
    pipe_rp_set_p3,
    pipe_rp_rs_p3,
    pipe_rp_valid_ways_p3,
    pipe_rp_cand_p3,
    pipe_rp_hit_p3,
    pipe_rp_hit_way_p3,
    pipe_rp_cls_p3,
    pipe_rp_demand_p3,
    repl_victim_valid_p4,
    repl_victim_way_p4,
    pipe_rp_commit_p4,
    pipe_dat_rd_valid_p4,
    pipe_dat_rd_set_p4,
    pipe_dat_rd_way_p4,
    pipe_dat_rd_tag_p4,
    pipe_tag_wr_valid_p4,
    pipe_tag_wr_set_p4,
    pipe_tag_wr_way_p4,
    pipe_tag_wr_entry_p4,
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
    pipe_rb_release_p4,
    pipe_occ_inc_valid_p4,
    pipe_occ_inc_cls_p4,
    pipe_occ_dec_valid_p4,
    pipe_occ_dec_cls_p4,
    pipe_ev_lookup,
    pipe_ev_hit,
    pipe_ev_miss,
    pipe_ev_fill,
    pipe_ev_evict,
    pipe_ev_cls_hit,
    pipe_ev_cls_miss,
    pipe_err_valid,
    pipe_err_type,
    pipe_err_set,
    pipe_err_way,
    pipe_err_line,
    pipe_err_syn,
    pipe_mnt_valid_p4,
    pipe_mnt_retry_p4,
    pipe_mnt_src_p4,
    pipe_mnt_line_p4,
    pipe_mnt_way_p4,
    pipe_mnt_act_p4,
    pipe_mnt_res_way_p4
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  localparam STAGES = 5;

  input wire clk;
  input wire rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // Builds with fewer than eight slices use only the low bits
  input wire [2:0] cfg_slice_id;
  // verilator lint_on UNUSEDSIGNAL
  input wire [NUM_CLASSES*NUM_WAYS-1:0] cfg_way_mask;

  // Lookup from ingress
  input wire ing_valid_p1;
  input wire [TRK_W-1:0] ing_trk_p1;
  input wire [OP_W-1:0] ing_op_p1;
  input wire [SRC_W-1:0] ing_src_p1;
  input wire [LINE_W-1:0] ing_line_p1;
  input wire [CLS_W-1:0] ing_cls_p1;
  input wire [CORE_W-1:0] ing_core_p1;
  input wire [MSG_RID_W-1:0] ing_rid_p1;
  input wire [WAY_W-1:0] ing_way_p1;
  input wire ing_reent_p1;
  input wire ing_replay_p1;
  input wire ing_probe_p1;

  // Line range of a maintenance walk over every set and way
  input wire mnt_range_valid;
  input wire [LINE_W-1:0] mnt_range_first;
  input wire [LINE_W-1:0] mnt_range_last;

  // Sets held in P1 to P5
  output wire [STAGES-1:0] pipe_stage_valid;
  output wire [STAGES*SET_W-1:0] pipe_stage_set;

  // Tag array read
  output wire pipe_tag_rd_valid_p1;
  output wire [SET_W-1:0] pipe_tag_rd_set_p1;
  input wire [NUM_WAYS*TE_W-1:0] tag_rd_entry_p2;
  input wire [RS_SET_W-1:0] tag_rd_rs_p2;

  // Tracker and eviction-buffer compare
  output wire pipe_cmp_valid_p1;
  output wire [LINE_W-1:0] pipe_cmp_line_p1;
  output wire [TRK_W-1:0] pipe_cmp_trk_p1;
  input wire trk_cmp_hit_p2;
  input wire [TRK_W-1:0] trk_cmp_pred_p2;
  input wire evb_cmp_hit_p2;
  input wire [EVB_W-1:0] evb_cmp_idx_p2;
  input wire [TRK_NUM-1:0] trk_own_valid;
  input wire [TRK_NUM*SET_W-1:0] trk_own_set;
  input wire [TRK_NUM*WAY_W-1:0] trk_own_way;

  // Replacement engine
  output wire pipe_rp_valid_p3;
  output wire [SET_W-1:0] pipe_rp_set_p3;
  output wire [RS_SET_W-1:0] pipe_rp_rs_p3;
  output wire [NUM_WAYS-1:0] pipe_rp_valid_ways_p3;
  output wire [NUM_WAYS-1:0] pipe_rp_cand_p3;
  output wire pipe_rp_hit_p3;
  output wire [WAY_W-1:0] pipe_rp_hit_way_p3;
  output wire [CLS_W-1:0] pipe_rp_cls_p3;
  output wire pipe_rp_demand_p3;
  input wire repl_victim_valid_p4;
  input wire [WAY_W-1:0] repl_victim_way_p4;
  output wire pipe_rp_commit_p4;

  // Data array hit read
  output wire pipe_dat_rd_valid_p4;
  output wire [SET_W-1:0] pipe_dat_rd_set_p4;
  output wire [WAY_W-1:0] pipe_dat_rd_way_p4;
  output wire [DTAG_W-1:0] pipe_dat_rd_tag_p4;

  // Tag write
  output wire pipe_tag_wr_valid_p4;
  output wire [SET_W-1:0] pipe_tag_wr_set_p4;
  output wire [WAY_W-1:0] pipe_tag_wr_way_p4;
  output wire [TE_DATA_W-1:0] pipe_tag_wr_entry_p4;

  // Lookup result to the trackers
  output wire pipe_res_valid_p4;
  output wire [TRK_W-1:0] pipe_res_trk_p4;
  output wire [RES_W-1:0] pipe_res_kind_p4;
  output wire [ACT_W-1:0] pipe_res_act_p4;
  output wire [WAY_W-1:0] pipe_res_way_p4;
  output wire [TE_DATA_W-1:0] pipe_res_entry_p4;
  output wire [DDAT_OP_W-1:0] pipe_res_data_op_p4;
  output wire [NUM_CORES-1:0] pipe_res_snp_mask_p4;
  output wire pipe_res_vic_valid_p4;
  output wire [LINE_W-1:0] pipe_res_vic_line_p4;
  output wire pipe_res_vic_dirty_p4;
  output wire pipe_res_vic_evb_p4;
  output wire [NUM_CORES-1:0] pipe_res_vic_mask_p4;
  output wire [CLS_W-1:0] pipe_res_vic_cls_p4;
  output wire [TRK_W-1:0] pipe_res_pred_p4;
  output wire [EVB_W-1:0] pipe_res_evb_p4;
  output wire pipe_rb_release_p4;

  // Occupancy, counters and errors
  output wire pipe_occ_inc_valid_p4;
  output wire [CLS_W-1:0] pipe_occ_inc_cls_p4;
  output wire pipe_occ_dec_valid_p4;
  output wire [CLS_W-1:0] pipe_occ_dec_cls_p4;
  output wire pipe_ev_lookup;
  output wire pipe_ev_hit;
  output wire pipe_ev_miss;
  output wire pipe_ev_fill;
  output wire pipe_ev_evict;
  output wire [NUM_CLASSES-1:0] pipe_ev_cls_hit;
  output wire [NUM_CLASSES-1:0] pipe_ev_cls_miss;
  output wire pipe_err_valid;
  output wire [ERR_TYPE_W-1:0] pipe_err_type;
  output wire [SET_W-1:0] pipe_err_set;
  output wire [WAY_W-1:0] pipe_err_way;
  output wire [LINE_W-1:0] pipe_err_line;
  output wire [ERR_SYN_W-1:0] pipe_err_syn;

  // Probe results back to the maintenance and scrub walkers
  output wire pipe_mnt_valid_p4;
  output wire pipe_mnt_retry_p4;
  output wire [SRC_W-1:0] pipe_mnt_src_p4;
  output wire [LINE_W-1:0] pipe_mnt_line_p4;
  output wire [WAY_W-1:0] pipe_mnt_way_p4;
  output wire [1:0] pipe_mnt_act_p4;
  output wire [WAY_W-1:0] pipe_mnt_res_way_p4;

  // Find the lowest set way
  function [WAY_W-1:0] lowest_way;
    input [NUM_WAYS-1:0] vec;
    integer w;
    begin
      lowest_way = {WAY_W{1'b0}};
      for (w = NUM_WAYS - 1; w >= 0; w = w - 1) begin
        if (vec[w]) begin
          lowest_way = w[WAY_W-1:0];
        end
      end
    end
  endfunction

  // Keep a copy of the slice number, which is static after reset, so that no
  // line rebuild starts at the configuration input
  reg [SLICE_W-1:0] slice_q;

  always @(posedge clk) begin
    slice_q <= cfg_slice_id[SLICE_W-1:0];
  end

  // P1: issue the tag read and the compares
  wire [SET_W-1:0] set_p1 = ing_line_p1[SLICE_BITS+:SET_W];

  assign pipe_tag_rd_valid_p1 = ing_valid_p1;
  assign pipe_tag_rd_set_p1   = set_p1;
  // Set and way operations have no line to compare until P3
  wire sw_p1 = (ing_op_p1 == OP_SW_CLEAN) || (ing_op_p1 == OP_SW_INV) ||
      (ing_op_p1 == OP_SW_CLEAN_INV) || (ing_op_p1 == OP_SCRUB);

  assign pipe_cmp_valid_p1 = ing_valid_p1 & ~sw_p1;
  assign pipe_cmp_line_p1  = ing_line_p1;
  assign pipe_cmp_trk_p1   = ing_trk_p1;

  // Take as busy every way of the set that a tracker owns now
  reg [NUM_WAYS-1:0] busy_p1;
  integer t;
  always @* begin
    busy_p1 = {NUM_WAYS{1'b0}};
    for (t = 0; t < TRK_NUM; t = t + 1) begin
      if (trk_own_valid[t] && (trk_own_set[t*SET_W+:SET_W] == set_p1)) begin
        busy_p1[trk_own_way[t*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  reg p2_valid;
  reg [TRK_W-1:0] p2_trk;
  reg [OP_W-1:0] p2_op;
  reg [SRC_W-1:0] p2_src;
  reg [SET_W-1:0] p2_set;
  reg [TAG_W-1:0] p2_tag;
  reg [CLS_W-1:0] p2_cls;
  reg [CORE_W-1:0] p2_core;
  reg [MSG_RID_W-1:0] p2_rid;
  reg p2_reent;
  reg p2_replay;
  reg [NUM_WAYS-1:0] p2_busy;
  reg p2_sw;
  reg p2_probe;
  reg [WAY_W-1:0] p2_way;
  reg [LINE_W-1:0] p2_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= ing_valid_p1;
    end
  end

  always @(posedge clk) begin
    p2_trk <= ing_trk_p1;
    p2_op <= ing_op_p1;
    p2_src <= ing_src_p1;
    p2_set <= set_p1;
    p2_tag <= ing_line_p1[SLICE_BITS+SET_W+:TAG_W];
    p2_cls <= ing_cls_p1;
    p2_core <= ing_core_p1;
    p2_rid <= ing_rid_p1;
    p2_reent <= ing_reent_p1;
    p2_replay <= ing_replay_p1;
    p2_busy <= busy_p1;
    p2_sw <= sw_p1;
    p2_probe <= ing_probe_p1;
    p2_way <= ing_way_p1;
    p2_line <= ing_line_p1;
  end

  // P2: register the tag read and the compare results
  wire [NUM_WAYS-1:0] class_mask_p2 = cfg_way_mask[p2_cls*NUM_WAYS+:NUM_WAYS];

  // Correct a replay's entries here, so that the P3 compare and the hit
  // read-out see plain register bits and no decoder. Other lookups use the
  // raw bits, which equal the corrected ones whenever their result stands,
  // because any single error turns the lookup into a replay.
  wire [NUM_WAYS*TE_DATA_W-1:0] raw_p2;
  wire [NUM_WAYS*TE_DATA_W-1:0] fixed_p2;

  genvar w;
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_fix
      wire [TE_ECC_W-1:0] unused_check_fixed;
      wire unused_single;
      wire unused_double;
      wire [TE_ECC_W-1:0] unused_syndrome;

      assign raw_p2[w*TE_DATA_W+:TE_DATA_W] = tag_rd_entry_p2[w*TE_W+:TE_DATA_W];

      kl_lib_secded_dec #(
          .DATA_W (TE_DATA_W),
          .CHECK_W(TE_ECC_W)
      ) u_fix (
          .data(tag_rd_entry_p2[w*TE_W+:TE_DATA_W]),
          .check(tag_rd_entry_p2[w*TE_W+TE_DATA_W+:TE_ECC_W]),
          .data_fixed(fixed_p2[w*TE_DATA_W+:TE_DATA_W]),
          .check_fixed(unused_check_fixed),
          .err_single(unused_single),
          .err_double(unused_double),
          .syndrome(unused_syndrome)
      );
    end
  endgenerate

  reg p3_valid;
  reg [TRK_W-1:0] p3_trk;
  reg [OP_W-1:0] p3_op;
  reg [SRC_W-1:0] p3_src;
  reg [SET_W-1:0] p3_set;
  reg [TAG_W-1:0] p3_tag;
  reg [CLS_W-1:0] p3_cls;
  reg [CORE_W-1:0] p3_core;
  reg [MSG_RID_W-1:0] p3_rid;
  reg p3_replay;
  reg [NUM_WAYS-1:0] p3_cand;
  reg [NUM_WAYS*TE_W-1:0] p3_code;
  reg [NUM_WAYS*TE_DATA_W-1:0] p3_cmp;
  reg [RS_SET_W-1:0] p3_rs;
  reg p3_chain;
  reg [TRK_W-1:0] p3_pred;
  reg p3_evb;
  reg [EVB_W-1:0] p3_evb_idx;
  reg [NUM_WAYS-1:0] p3_busy;
  reg p3_sw;
  reg p3_probe;
  reg [WAY_W-1:0] p3_way;
  reg [LINE_W-1:0] p3_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always @(posedge clk) begin
    p3_trk <= p2_trk;
    p3_op <= p2_op;
    p3_src <= p2_src;
    p3_set <= p2_set;
    p3_tag <= p2_tag;
    p3_cls <= p2_cls;
    p3_core <= p2_core;
    p3_rid <= p2_rid;
    p3_replay <= p2_replay;
    p3_cand <= class_mask_p2 & ~p2_busy;
    p3_code <= tag_rd_entry_p2;
    p3_cmp <= p2_replay ? fixed_p2 : raw_p2;
    p3_rs <= tag_rd_rs_p2;
    p3_chain <= trk_cmp_hit_p2 & ~p2_reent & ~p2_sw;
    p3_pred <= trk_cmp_pred_p2;
    p3_evb <= evb_cmp_hit_p2 & ~p2_sw;
    p3_evb_idx <= evb_cmp_idx_p2;
    p3_busy <= p2_busy;
    p3_sw <= p2_sw;
    p3_probe <= p2_probe;
    p3_way <= p2_way;
    p3_line <= p2_line;
  end

  // P3: compare tags and check syndromes per way
  wire [SET_W-1:0] set_p3 = p3_set;
  wire [TAG_W-1:0] tag_p3 = p3_tag;
  wire [NUM_WAYS*TE_DATA_W-1:0] entry_p3;
  wire [NUM_WAYS-1:0] match_p3;
  wire [NUM_WAYS-1:0] used_p3;
  wire [NUM_WAYS-1:0] single_p3;
  wire [NUM_WAYS-1:0] double_p3;
  wire [NUM_WAYS*TE_ECC_W-1:0] syndrome_p3;
  wire [NUM_WAYS-1:0] vic_ok_p3;

  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_way
      kl_pipe_way #(
          .NUM_SLICES(NUM_SLICES),
          .NUM_SETS  (NUM_SETS),
          .NUM_WAYS  (NUM_WAYS),
          .NUM_CORES (NUM_CORES)
      ) u_way (
          .way_code_p3(p3_code[w*TE_W+:TE_W]),
          .way_tag_p3(tag_p3),
          .way_cmp_state_p3(p3_cmp[w*TE_DATA_W+TE_STATE_LSB+:ST_W]),
          .way_cmp_tag_p3(p3_cmp[w*TE_DATA_W+TE_TAG_LSB+:TAG_W]),
          .way_entry_p3(entry_p3[w*TE_DATA_W+:TE_DATA_W]),
          .way_match_p3(match_p3[w]),
          .way_used_p3(used_p3[w]),
          .way_single_p3(single_p3[w]),
          .way_double_p3(double_p3[w]),
          .way_syndrome_p3(syndrome_p3[w*TE_ECC_W+:TE_ECC_W])
      );

      assign vic_ok_p3[w] = (entry_p3[w*TE_DATA_W+TE_STATE_LSB+:ST_W] == ST_VALID) & ~double_p3[w];
    end
  endgenerate

  // Rebuild the line of every way, so that the victim line at P4 is a select
  // among registers
  wire [NUM_WAYS*LINE_W-1:0] way_line_p3;

  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_line
      kl_pipe_line #(
          .NUM_SLICES(NUM_SLICES),
          .NUM_SETS  (NUM_SETS),
          .NUM_WAYS  (NUM_WAYS),
          .NUM_CORES (NUM_CORES)
      ) u_line (
          .line_tag  (entry_p3[w*TE_DATA_W+TE_TAG_LSB+:TAG_W]),
          .line_set  (set_p3),
          .line_slice(slice_q),
          .line_addr (way_line_p3[w*LINE_W+:LINE_W])
      );
    end
  endgenerate

  // Isolate the first matching way through a prefix OR, because the match
  // follows the syndrome check and a two's-complement form is a carry chain
  wire hit_p3;
  wire [WAY_W-1:0] hit_way_p3;
  wire [NUM_WAYS-1:0] hit_first_p3;
  reg [TE_DATA_W-1:0] hit_entry_p3;
  integer r;

  kl_lib_ffs #(
      .N(NUM_WAYS)
  ) u_hit_ffs (
      .req(match_p3),
      .found(hit_p3),
      .idx(hit_way_p3),
      .onehot(hit_first_p3)
  );

  // Read the hit entry through the one-hot first match
  always @* begin
    hit_entry_p3 = {TE_DATA_W{1'b0}};
    for (r = 0; r < NUM_WAYS; r = r + 1) begin
      hit_entry_p3 = hit_entry_p3 | ({TE_DATA_W{hit_first_p3[r]}} & p3_cmp[r*TE_DATA_W+:TE_DATA_W]);
    end
  end
  wire single_any_p3 = |single_p3;
  wire [WAY_W-1:0] single_way_p3 = lowest_way(single_p3);
  wire double_any_p3 = |double_p3;
  wire [WAY_W-1:0] double_way_p3 = lowest_way(double_p3);
  wire [TE_DATA_W-1:0] double_raw_p3 = p3_code[double_way_p3*TE_W+:TE_DATA_W];

  // The victim choice takes the lowest invalid candidate first and a valid
  // way otherwise, and a double-bit way is never valid. Whether a fill lands
  // on the double-bit way is therefore known at P3, which keeps the victim
  // choice off the result kind.
  wire [NUM_WAYS-1:0] free_cand_p3 = p3_cand & ~used_p3;
  wire vic_double_p3 = (|free_cand_p3) & (lowest_way(free_cand_p3) == double_way_p3);

  wire op_read_p3 = (p3_op == OP_RD_SHARED) || (p3_op == OP_RD_UNIQUE) || (p3_op == OP_UPGRADE);
  wire demand_p3 = (p3_src == SRC_CORE) & (op_read_p3 | (p3_op == OP_ATOMIC));
  wire stash_p3 = (p3_src == SRC_STASH);
  wire dev_rd_p3 = stash_p3 & (p3_op == OP_DEV_RD);

  // Present the lookup to victim choice
  assign pipe_rp_valid_p3 = p3_valid;
  assign pipe_rp_set_p3 = set_p3;
  assign pipe_rp_rs_p3 = p3_rs;
  assign pipe_rp_valid_ways_p3 = used_p3;
  assign pipe_rp_cand_p3 = p3_cand;
  assign pipe_rp_hit_p3 = hit_p3;
  assign pipe_rp_hit_way_p3 = hit_way_p3;
  assign pipe_rp_cls_p3 = p3_cls;
  assign pipe_rp_demand_p3 = demand_p3;

  // Decide the action of a hit, or mark a read miss for victim choice
  wire [RES_W-1:0] hp_kind_p3;
  wire [ACT_W-1:0] hp_act_p3;
  wire [DDAT_OP_W-1:0] hp_data_op_p3;
  wire [NUM_CORES-1:0] hp_snp_p3;
  wire hp_wr_p3;
  wire [TE_DATA_W-1:0] hp_wr_entry_p3;
  wire hp_alloc_p3;

  kl_pipe_hit #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_hit (
      .hp_op_p3      (p3_op),
      .hp_src_p3     (p3_src),
      .hp_core_p3    (p3_core),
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

  // Decide a maintenance line operation on the hit way, or on the named way
  // of a set and way operation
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

  kl_pipe_mnt #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_mnt (
      .m_op_p3        (p3_op),
      .m_src_p3       (p3_src),
      .m_sw_p3        (p3_sw),
      .m_req_way_p3   (p3_way),
      .m_busy_ways_p3 (p3_busy),
      .m_ways_p3      (p3_cmp),
      .m_double_p3    (double_p3),
      .m_hit_p3       (hit_p3),
      .m_hit_way_p3   (hit_way_p3),
      .m_hit_entry_p3 (hit_entry_p3),
      .m_set_p3       (set_p3),
      .m_slice        (slice_q),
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

  // P4 and P5: result, writes, counters and errors
  wire stage_valid_p4;
  wire [SET_W-1:0] stage_set_p4;
  wire stage_valid_p5;
  wire [SET_W-1:0] stage_set_p5;

  kl_pipe_res #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_res (
      .clk                  (clk),
      .rst_n                (rst_n),
      .res_slice            (slice_q),
      .valid_p3             (p3_valid),
      .trk_p3               (p3_trk),
      .set_p3               (set_p3),
      .tag_p3               (tag_p3),
      .cls_p3               (p3_cls),
      .core_p3              (p3_core),
      .rid_p3               (p3_rid),
      .replay_p3            (p3_replay),
      .src_p3               (p3_src),
      .probe_p3             (p3_probe),
      .line_p3              (p3_line),
      .way_p3               (p3_way),
      .demand_p3            (demand_p3),
      .dev_rd_p3            (dev_rd_p3),
      .chain_p3             (p3_chain),
      .pred_p3              (p3_pred),
      .evb_p3               (p3_evb),
      .evb_idx_p3           (p3_evb_idx),
      .hit_p3               (hit_p3),
      .hit_way_p3           (hit_way_p3),
      .hit_entry_p3         (hit_entry_p3),
      .entry_p3             (entry_p3),
      .vic_ok_p3            (vic_ok_p3),
      .way_line_p3          (way_line_p3),
      .single_any_p3        (single_any_p3),
      .single_way_p3        (single_way_p3),
      .single_syn_p3        (syndrome_p3[single_way_p3*TE_ECC_W+:TE_ECC_W]),
      .double_any_p3        (double_any_p3),
      .double_way_p3        (double_way_p3),
      .double_syn_p3        (syndrome_p3[double_way_p3*TE_ECC_W+:TE_ECC_W]),
      .double_raw_p3        (double_raw_p3),
      .vic_double_p3        (vic_double_p3),
      .hp_kind_p3           (hp_kind_p3),
      .hp_act_p3            (hp_act_p3),
      .hp_data_op_p3        (hp_data_op_p3),
      .hp_snp_p3            (hp_snp_p3),
      .hp_wr_p3             (hp_wr_p3),
      .hp_wr_entry_p3       (hp_wr_entry_p3),
      .hp_alloc_p3          (hp_alloc_p3),
      .m_lookup_p3          (m_lookup_p3),
      .m_found_p3           (m_found_p3),
      .m_busy_p3            (m_busy_p3),
      .m_act_p3             (m_act_p3),
      .m_drop_p3            (m_drop_p3),
      .m_way_p3             (m_way_p3),
      .m_entry_p3           (m_entry_p3),
      .m_mask_p3            (m_mask_p3),
      .m_evb_p3             (m_evb_p3),
      .m_line_p3            (m_line_p3),
      .m_in_range_p3        (m_in_range_p3),
      .repl_victim_valid_p4 (repl_victim_valid_p4),
      .repl_victim_way_p4   (repl_victim_way_p4),
      .pipe_rp_commit_p4    (pipe_rp_commit_p4),
      .pipe_dat_rd_valid_p4 (pipe_dat_rd_valid_p4),
      .pipe_dat_rd_set_p4   (pipe_dat_rd_set_p4),
      .pipe_dat_rd_way_p4   (pipe_dat_rd_way_p4),
      .pipe_dat_rd_tag_p4   (pipe_dat_rd_tag_p4),
      .pipe_tag_wr_valid_p4 (pipe_tag_wr_valid_p4),
      .pipe_tag_wr_set_p4   (pipe_tag_wr_set_p4),
      .pipe_tag_wr_way_p4   (pipe_tag_wr_way_p4),
      .pipe_tag_wr_entry_p4 (pipe_tag_wr_entry_p4),
      .pipe_res_valid_p4    (pipe_res_valid_p4),
      .pipe_res_trk_p4      (pipe_res_trk_p4),
      .pipe_res_kind_p4     (pipe_res_kind_p4),
      .pipe_res_act_p4      (pipe_res_act_p4),
      .pipe_res_way_p4      (pipe_res_way_p4),
      .pipe_res_entry_p4    (pipe_res_entry_p4),
      .pipe_res_data_op_p4  (pipe_res_data_op_p4),
      .pipe_res_snp_mask_p4 (pipe_res_snp_mask_p4),
      .pipe_res_vic_valid_p4(pipe_res_vic_valid_p4),
      .pipe_res_vic_line_p4 (pipe_res_vic_line_p4),
      .pipe_res_vic_dirty_p4(pipe_res_vic_dirty_p4),
      .pipe_res_vic_evb_p4  (pipe_res_vic_evb_p4),
      .pipe_res_vic_mask_p4 (pipe_res_vic_mask_p4),
      .pipe_res_vic_cls_p4  (pipe_res_vic_cls_p4),
      .pipe_res_pred_p4     (pipe_res_pred_p4),
      .pipe_res_evb_p4      (pipe_res_evb_p4),
      .pipe_rb_release_p4   (pipe_rb_release_p4),
      .pipe_occ_inc_valid_p4(pipe_occ_inc_valid_p4),
      .pipe_occ_inc_cls_p4  (pipe_occ_inc_cls_p4),
      .pipe_occ_dec_valid_p4(pipe_occ_dec_valid_p4),
      .pipe_occ_dec_cls_p4  (pipe_occ_dec_cls_p4),
      .pipe_ev_lookup       (pipe_ev_lookup),
      .pipe_ev_hit          (pipe_ev_hit),
      .pipe_ev_miss         (pipe_ev_miss),
      .pipe_ev_fill         (pipe_ev_fill),
      .pipe_ev_evict        (pipe_ev_evict),
      .pipe_ev_cls_hit      (pipe_ev_cls_hit),
      .pipe_ev_cls_miss     (pipe_ev_cls_miss),
      .pipe_err_valid       (pipe_err_valid),
      .pipe_err_type        (pipe_err_type),
      .pipe_err_set         (pipe_err_set),
      .pipe_err_way         (pipe_err_way),
      .pipe_err_line        (pipe_err_line),
      .pipe_err_syn         (pipe_err_syn),
      .pipe_mnt_valid_p4    (pipe_mnt_valid_p4),
      .pipe_mnt_retry_p4    (pipe_mnt_retry_p4),
      .pipe_mnt_src_p4      (pipe_mnt_src_p4),
      .pipe_mnt_line_p4     (pipe_mnt_line_p4),
      .pipe_mnt_way_p4      (pipe_mnt_way_p4),
      .pipe_mnt_act_p4      (pipe_mnt_act_p4),
      .pipe_mnt_res_way_p4  (pipe_mnt_res_way_p4),
      .stage_valid_p4       (stage_valid_p4),
      .stage_set_p4         (stage_set_p4),
      .stage_valid_p5       (stage_valid_p5),
      .stage_set_p5         (stage_set_p5)
  );

  assign pipe_stage_valid = {stage_valid_p5, stage_valid_p4, p3_valid, p2_valid, ing_valid_p1};
  assign pipe_stage_set   = {stage_set_p5, stage_set_p4, set_p3, p2_set, set_p1};

endmodule

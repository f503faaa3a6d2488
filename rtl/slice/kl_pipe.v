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
  output reg [RES_W-1:0] pipe_res_kind_p4;
  output reg [ACT_W-1:0] pipe_res_act_p4;
  output reg [WAY_W-1:0] pipe_res_way_p4;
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
  output reg pipe_ev_lookup;
  output reg pipe_ev_hit;
  output reg pipe_ev_miss;
  output reg pipe_ev_fill;
  output reg pipe_ev_evict;
  output reg [NUM_CLASSES-1:0] pipe_ev_cls_hit;
  output reg [NUM_CLASSES-1:0] pipe_ev_cls_miss;
  output reg pipe_err_valid;
  output reg [ERR_TYPE_W-1:0] pipe_err_type;
  output reg [SET_W-1:0] pipe_err_set;
  output reg [WAY_W-1:0] pipe_err_way;
  output reg [LINE_W-1:0] pipe_err_line;
  output reg [ERR_SYN_W-1:0] pipe_err_syn;

  // Probe results back to the maintenance and scrub walkers
  output wire pipe_mnt_valid_p4;
  output wire pipe_mnt_retry_p4;
  output wire [SRC_W-1:0] pipe_mnt_src_p4;
  output wire [LINE_W-1:0] pipe_mnt_line_p4;
  output wire [WAY_W-1:0] pipe_mnt_way_p4;
  output wire [1:0] pipe_mnt_act_p4;
  output wire [WAY_W-1:0] pipe_mnt_res_way_p4;

  // Rebuild a full line address from its tag, set and slice number
  function [LINE_W-1:0] rebuild_line;
    input [TAG_W-1:0] tag;
    input [SET_W-1:0] set;
    input [SLICE_W-1:0] slice_id;
    reg [LINE_W-SLICE_BITS-1:0] upper;
    reg [SLICE_W-1:0] fold;
    integer i;
    begin
      upper = {tag, set};
      fold  = slice_id;
      for (i = 0; i < LINE_W - SLICE_BITS; i = i + 1) begin
        fold[i%SLICE_W] = fold[i%SLICE_W] ^ upper[i];
      end
      rebuild_line = {LINE_W{1'b0}};
      for (i = 0; i < LINE_W - SLICE_BITS; i = i + 1) begin
        rebuild_line[i+SLICE_BITS] = upper[i];
      end
      for (i = 0; i < SLICE_BITS; i = i + 1) begin
        rebuild_line[i] = fold[i];
      end
    end
  endfunction

  // Pack a tag entry
  function [TE_DATA_W-1:0] make_entry;
    input [TAG_W-1:0] tag;
    input [ST_W-1:0] state;
    input dirty;
    input excl;
    input [CLS_W-1:0] cls;
    input [NUM_CORES-1:0] cv;
    begin
      make_entry = {TE_DATA_W{1'b0}};
      make_entry[TE_TAG_LSB+:TAG_W] = tag;
      make_entry[TE_STATE_LSB+:ST_W] = state;
      make_entry[TE_DIRTY_BIT] = dirty;
      make_entry[TE_EXCL_BIT] = excl;
      make_entry[TE_CLS_LSB+:CLS_W] = cls;
      make_entry[TE_CV_LSB+:NUM_CORES] = cv;
    end
  endfunction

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
      assign way_line_p3[w*LINE_W+:LINE_W] = rebuild_line(
          entry_p3[w*TE_DATA_W+TE_TAG_LSB+:TAG_W], set_p3, slice_q
      );
    end
  endgenerate

  wire hit_p3 = |match_p3;
  wire [WAY_W-1:0] hit_way_p3 = lowest_way(match_p3);
  wire [NUM_WAYS-1:0] hit_first_p3 = match_p3 & (~match_p3 + 1'b1);
  reg [TE_DATA_W-1:0] hit_entry_p3;
  integer r;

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

  wire op_read_p3 = (p3_op == OP_RD_SHARED) || (p3_op == OP_RD_UNIQUE) || (p3_op == OP_UPGRADE);
  wire demand_p3 = (p3_src == SRC_CORE) & op_read_p3;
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

  // Read out the directory of the hit way
  wire [NUM_CORES-1:0] req_mask_p3 = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << p3_core;
  wire [NUM_CORES-1:0] hit_cv_p3 = hit_entry_p3[TE_CV_LSB+:NUM_CORES];
  wire [NUM_CORES-1:0] others_p3 = hit_cv_p3 & ~req_mask_p3;
  wire has_others_p3 = |others_p3;
  wire req_in_cv_p3 = |(hit_cv_p3 & req_mask_p3);
  wire hit_excl_p3 = hit_entry_p3[TE_EXCL_BIT];

  // Decide the action of a hit, or mark a read miss for victim choice
  reg [RES_W-1:0] hp_kind_p3;
  reg [ACT_W-1:0] hp_act_p3;
  reg [DDAT_OP_W-1:0] hp_data_op_p3;
  reg [NUM_CORES-1:0] hp_snp_p3;
  reg hp_wr_p3;
  reg [NUM_CORES-1:0] hp_wr_cv_p3;
  reg hp_wr_excl_p3;
  reg hp_alloc_p3;

  always @* begin
    hp_kind_p3 = hit_p3 ? RES_HIT : RES_NOALLOC_MISS;
    hp_act_p3 = ACT_NONE;
    hp_data_op_p3 = DDAT_DATA_E;
    hp_snp_p3 = {NUM_CORES{1'b0}};
    hp_wr_p3 = 1'b0;
    hp_wr_cv_p3 = hit_cv_p3;
    hp_wr_excl_p3 = hit_excl_p3;
    hp_alloc_p3 = 1'b0;
    if (demand_p3 && !hit_p3) begin
      hp_kind_p3  = RES_MISS;
      hp_act_p3   = ACT_FILL;
      hp_alloc_p3 = 1'b1;
    end else if (demand_p3 && (p3_op == OP_RD_SHARED)) begin
      if (hit_excl_p3 && has_others_p3) begin
        hp_act_p3 = ACT_SNP_SHARED;
        hp_data_op_p3 = DDAT_DATA_S;
        hp_snp_p3 = others_p3;
      end else begin
        hp_act_p3 = ACT_DATA;
        hp_data_op_p3 = has_others_p3 ? DDAT_DATA_S : DDAT_DATA_E;
        hp_wr_p3 = 1'b1;
        hp_wr_cv_p3 = hit_cv_p3 | req_mask_p3;
        hp_wr_excl_p3 = ~has_others_p3;
      end
    end else if (demand_p3) begin
      if (has_others_p3) begin
        hp_act_p3 = ACT_SNP_INV;
        hp_snp_p3 = others_p3;
      end else begin
        hp_act_p3 = ((p3_op == OP_UPGRADE) && req_in_cv_p3) ? ACT_COMP : ACT_DATA;
        hp_wr_p3 = 1'b1;
        hp_wr_cv_p3 = req_mask_p3;
        hp_wr_excl_p3 = 1'b1;
      end
    end else if ((p3_src == SRC_CORE) && (p3_op == OP_WRITEBACK)) begin
      hp_act_p3 = (hit_p3 && hit_excl_p3 && req_in_cv_p3 && !has_others_p3) ? ACT_WB_GO : ACT_WB_STALE;
    end else if ((p3_src == SRC_CORE) && (p3_op == OP_EVICT)) begin
      hp_act_p3 = ACT_EVICT;
      hp_wr_p3 = hit_p3;
      hp_wr_cv_p3 = others_p3;
      hp_wr_excl_p3 = hit_excl_p3 & ~req_in_cv_p3;
    end else if (dev_rd_p3) begin
      // Device read: snoop an E or M holder, never allocate
      hp_act_p3 = ACT_DEV_RD;
      hp_snp_p3 = (hit_p3 && hit_excl_p3) ? hit_cv_p3 : {NUM_CORES{1'b0}};
    end else if (stash_p3 && hit_p3) begin
      // Device write into a resident line: invalidate every core copy
      hp_act_p3 = ACT_STASH_HIT;
      hp_snp_p3 = hit_cv_p3;
    end else if (stash_p3 && (p3_op == OP_STASH_WR)) begin
      hp_kind_p3  = RES_MISS;
      hp_act_p3   = ACT_STASH_FILL;
      hp_alloc_p3 = 1'b1;
    end else if (stash_p3) begin
      hp_act_p3 = ACT_DEV_MEM;
    end
  end

  // Decide a maintenance line operation on the hit way, or on the named way
  // of a set and way operation
  wire mnt_p3 = (p3_src == SRC_MNT);
  wire scrub_p3 = (p3_src == SRC_SCRUB);
  wire [TE_DATA_W-1:0] sw_entry_p3 = p3_cmp[p3_way*TE_DATA_W+:TE_DATA_W];
  wire sw_used_p3 = (sw_entry_p3[TE_STATE_LSB+:ST_W] == ST_VALID) & ~double_p3[p3_way];
  wire [TE_DATA_W-1:0] m_entry_p3 = p3_sw ? sw_entry_p3 : hit_entry_p3;
  wire [WAY_W-1:0] m_way_p3 = p3_sw ? p3_way : hit_way_p3;
  wire m_found_p3 = p3_sw ? sw_used_p3 : hit_p3;
  wire m_busy_p3 = p3_sw ? p3_busy[p3_way] : (hit_p3 & p3_busy[hit_way_p3]);
  wire [NUM_CORES-1:0] m_cv_p3 = m_entry_p3[TE_CV_LSB+:NUM_CORES];
  wire m_dirty_p3 = m_entry_p3[TE_DIRTY_BIT];
  wire m_holder_excl_p3 = m_entry_p3[TE_EXCL_BIT] & (|m_cv_p3);
  wire m_clean_p3 = (p3_op == OP_MNT_CLEAN) || (p3_op == OP_SW_CLEAN);

  // A walk over every set and way acts only on lines inside its range. The
  // range is held for the whole walk, so it is compared here, a cycle ahead.
  wire [LINE_W-1:0] sw_line_p3 = rebuild_line(sw_entry_p3[TE_TAG_LSB+:TAG_W], set_p3, slice_q);
  wire m_in_range_p3 = ~(mnt_p3 & p3_sw & mnt_range_valid) |
      ((sw_line_p3 >= mnt_range_first) & (sw_line_p3 <= mnt_range_last));

  // Offer the maintenance line in every way, because a maintenance lookup
  // hands it on whatever victim choice picks
  wire [LINE_W-1:0] m_line_p3 = rebuild_line(m_entry_p3[TE_TAG_LSB+:TAG_W], set_p3, slice_q);
  wire [NUM_WAYS*LINE_W-1:0] vic_line_p3 = (mnt_p3 | scrub_p3) ? {NUM_WAYS{m_line_p3}} : way_line_p3;
  wire m_inv_p3 = (p3_op == OP_MNT_INV) || (p3_op == OP_SW_INV);

  reg [ACT_W-1:0] m_act_p3;
  reg [NUM_CORES-1:0] m_mask_p3;
  reg m_evb_p3;
  always @* begin
    if (scrub_p3) begin
      m_act_p3  = ACT_SCRUB;
      m_mask_p3 = {NUM_CORES{1'b0}};
      m_evb_p3  = 1'b0;
    end else if (m_clean_p3) begin
      m_act_p3  = (m_holder_excl_p3 | m_dirty_p3) ? ACT_MNT_CLEAN : ACT_NONE;
      m_mask_p3 = m_holder_excl_p3 ? m_cv_p3 : {NUM_CORES{1'b0}};
      m_evb_p3  = 1'b0;
    end else if (m_inv_p3) begin
      m_act_p3  = (|m_cv_p3) ? ACT_MNT_INV : ACT_NONE;
      m_mask_p3 = m_cv_p3;
      m_evb_p3  = 1'b0;
    end else begin
      m_act_p3  = ((|m_cv_p3) | m_dirty_p3) ? ACT_MNT_FLUSH : ACT_NONE;
      m_mask_p3 = m_cv_p3;
      m_evb_p3  = m_dirty_p3 | m_holder_excl_p3;
    end
  end

  reg p4_valid;
  reg [TRK_W-1:0] p4_trk;
  reg [SET_W-1:0] p4_set;
  reg [TAG_W-1:0] p4_tag;
  reg [CLS_W-1:0] p4_cls;
  reg [CORE_W-1:0] p4_core;
  reg [MSG_RID_W-1:0] p4_rid;
  reg p4_replay;
  reg p4_demand;
  reg p4_rb;
  reg p4_hit;
  reg [WAY_W-1:0] p4_hit_way;
  reg [TE_DATA_W-1:0] p4_hit_entry;
  reg [NUM_WAYS*TE_DATA_W-1:0] p4_entry;
  reg [NUM_WAYS-1:0] p4_vic_ok;
  reg p4_chain;
  reg [TRK_W-1:0] p4_pred;
  reg p4_evb;
  reg [EVB_W-1:0] p4_evb_idx;
  reg p4_single;
  reg [WAY_W-1:0] p4_single_way;
  reg [TE_ECC_W-1:0] p4_single_syn;
  reg p4_double;
  reg [WAY_W-1:0] p4_double_way;
  reg [TE_ECC_W-1:0] p4_double_syn;
  reg [TE_DATA_W-1:0] p4_double_raw;
  reg [RES_W-1:0] p4_hp_kind;
  reg [ACT_W-1:0] p4_hp_act;
  reg [DDAT_OP_W-1:0] p4_hp_data_op;
  reg [NUM_CORES-1:0] p4_hp_snp;
  reg p4_hp_wr;
  reg [TE_DATA_W-1:0] p4_hp_wr_entry;
  reg p4_alloc;
  reg p4_data_rd;
  reg p4_mnt;
  reg p4_probe;
  reg [SRC_W-1:0] p4_src;
  reg p4_m_in_range;
  reg [LINE_W-1:0] p4_req_line;
  reg [WAY_W-1:0] p4_req_way;
  reg p4_m_found;
  reg p4_m_busy;
  reg [ACT_W-1:0] p4_m_act;
  reg p4_m_drop;
  reg [WAY_W-1:0] p4_m_way;
  reg [TE_DATA_W-1:0] p4_m_entry;
  reg [NUM_CORES-1:0] p4_m_mask;
  reg p4_m_evb;
  reg [NUM_WAYS*LINE_W-1:0] p4_vic_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid <= 1'b0;
    end else begin
      p4_valid <= p3_valid;
    end
  end

  always @(posedge clk) begin
    p4_trk <= p3_trk;
    p4_set <= p3_set;
    p4_tag <= p3_tag;
    p4_cls <= p3_cls;
    p4_core <= p3_core;
    p4_rid <= p3_rid;
    p4_replay <= p3_replay;
    p4_demand <= demand_p3;
    p4_rb <= demand_p3 | dev_rd_p3;
    p4_hit <= hit_p3;
    p4_hit_way <= hit_way_p3;
    p4_hit_entry <= hit_p3 ? hit_entry_p3 : {TE_DATA_W{1'b0}};
    p4_entry <= entry_p3;
    p4_vic_ok <= vic_ok_p3;
    p4_chain <= p3_chain;
    p4_pred <= p3_pred;
    p4_evb <= p3_evb;
    p4_evb_idx <= p3_evb_idx;
    p4_single <= single_any_p3;
    p4_single_way <= single_way_p3;
    p4_single_syn <= syndrome_p3[single_way_p3*TE_ECC_W+:TE_ECC_W];
    p4_double <= double_any_p3;
    p4_double_way <= double_way_p3;
    p4_double_syn <= syndrome_p3[double_way_p3*TE_ECC_W+:TE_ECC_W];
    p4_double_raw <= double_raw_p3;
    p4_hp_kind <= hp_kind_p3;
    p4_hp_act <= hp_act_p3;
    p4_hp_data_op <= hp_data_op_p3;
    p4_hp_snp <= hp_snp_p3;
    p4_hp_wr <= hp_wr_p3;
    p4_hp_wr_entry <= make_entry(
        hit_entry_p3[TE_TAG_LSB+:TAG_W],
        hit_entry_p3[TE_STATE_LSB+:ST_W],
        hit_entry_p3[TE_DIRTY_BIT],
        hp_wr_excl_p3,
        hit_entry_p3[TE_CLS_LSB+:CLS_W],
        hp_wr_cv_p3
    );
    p4_alloc <= hp_alloc_p3;
    p4_data_rd <= (hp_act_p3 == ACT_DATA);
    p4_mnt <= mnt_p3 | scrub_p3;
    p4_probe <= p3_probe;
    p4_src <= p3_src;
    p4_m_in_range <= m_in_range_p3;
    p4_req_line <= p3_line;
    p4_req_way <= p3_way;
    p4_m_found <= m_found_p3;
    p4_m_busy <= m_busy_p3;
    p4_m_act <= m_act_p3;
    p4_m_drop <= ~m_clean_p3 & ~scrub_p3;
    p4_m_way <= m_way_p3;
    p4_m_entry <= m_entry_p3;
    p4_m_mask <= m_mask_p3;
    p4_m_evb <= m_evb_p3;
    p4_vic_line <= vic_line_p3;
  end

  // P4: read out the victim
  wire [SET_W-1:0] set_p4 = p4_set;
  wire [TAG_W-1:0] tag_p4 = p4_tag;
  wire [TE_DATA_W-1:0] vic_entry_p4 = p4_entry[repl_victim_way_p4*TE_DATA_W+:TE_DATA_W];
  wire vic_ok_p4 = p4_vic_ok[repl_victim_way_p4];
  wire [NUM_CORES-1:0] vic_cv_p4 = vic_entry_p4[TE_CV_LSB+:NUM_CORES];
  wire [TE_DATA_W-1:0] single_entry_p4 = p4_entry[p4_single_way*TE_DATA_W+:TE_DATA_W];
  wire [TE_DATA_W-1:0] fill_entry_p4 = make_entry(
      tag_p4, ST_PENDING, 1'b0, 1'b0, p4_cls, {NUM_CORES{1'b0}}
  );

  // Decide the result, in order: chain, eviction buffer, replay, hit or miss
  reg [DDAT_OP_W-1:0] res_data_op_p4;
  reg [NUM_CORES-1:0] res_snp_p4;
  reg wr_p4;
  reg [WAY_W-1:0] wr_way_p4;
  reg [TE_DATA_W-1:0] wr_entry_p4;
  reg own_wr_p4;
  reg [WAY_W-1:0] own_way_p4;
  reg fill_p4;
  reg commit_p4;
  reg err_p4;
  reg [ERR_TYPE_W-1:0] err_type_p4;
  reg double_drop_p4;
  reg mnt_work_p4;

  // A maintenance operation that takes a line invalidates it
  wire m_dec_p4 = p4_mnt & p4_m_found & ~p4_m_busy & p4_m_in_range & p4_m_drop &
      ((p4_m_act == ACT_NONE) | ~p4_probe);

  always @* begin
    pipe_res_kind_p4 = p4_hp_kind;
    pipe_res_act_p4 = p4_hp_act;
    pipe_res_way_p4 = p4_hit_way;
    res_data_op_p4 = p4_hp_data_op;
    res_snp_p4 = p4_hp_snp;
    own_wr_p4 = p4_hp_wr;
    own_way_p4 = p4_hit_way;
    fill_p4 = 1'b0;
    commit_p4 = p4_demand & p4_hit;
    wr_p4 = 1'b0;
    wr_way_p4 = p4_hit_way;
    wr_entry_p4 = p4_hp_wr_entry;
    err_p4 = 1'b0;
    err_type_p4 = ERR_NONE;
    double_drop_p4 = 1'b0;

    // Read miss takes the victim, or waits for a way
    if (p4_alloc) begin
      if (repl_victim_valid_p4) begin
        pipe_res_way_p4 = repl_victim_way_p4;
        own_wr_p4 = 1'b1;
        own_way_p4 = repl_victim_way_p4;
        fill_p4 = 1'b1;
        commit_p4 = 1'b1;
      end else begin
        pipe_res_kind_p4 = RES_NO_WAY;
        pipe_res_act_p4 = ACT_WAIT;
        commit_p4 = 1'b0;
      end
    end
    wr_p4 = own_wr_p4;
    wr_way_p4 = own_way_p4;
    wr_entry_p4 = fill_p4 ? fill_entry_p4 : p4_hp_wr_entry;

    // Maintenance: wait for the way's owner, hand the line to the tracker,
    // or invalidate a line that needs no snoop and no write right here
    mnt_work_p4 = 1'b0;
    if (p4_mnt) begin
      pipe_res_kind_p4 = RES_NOALLOC_MISS;
      pipe_res_act_p4  = ACT_NONE;
      pipe_res_way_p4  = p4_m_way;
      // An owned way is waited for whatever it holds, because a pending fill
      // or a line in flight there must be covered once its tracker is done
      if (p4_m_busy) begin
        pipe_res_kind_p4 = RES_NO_WAY;
        pipe_res_act_p4  = ACT_WAIT;
      end else if (!p4_m_found || !p4_m_in_range) begin
        pipe_res_kind_p4 = RES_NOALLOC_MISS;
      end else if (p4_m_act != ACT_NONE) begin
        pipe_res_kind_p4 = RES_MNT;
        pipe_res_act_p4 = p4_m_act;
        mnt_work_p4 = 1'b1;
      end else if (p4_m_drop) begin
        pipe_res_kind_p4 = RES_MNT;
        own_wr_p4 = 1'b1;
        own_way_p4 = p4_m_way;
        wr_p4 = 1'b1;
        wr_way_p4 = p4_m_way;
        wr_entry_p4 = {TE_DATA_W{1'b0}};
      end
    end

    if (p4_chain || p4_evb) begin
      pipe_res_kind_p4 = p4_chain ? RES_CHAIN : RES_EVB_WAIT;
      pipe_res_act_p4 = ACT_NONE;
      fill_p4 = 1'b0;
      commit_p4 = 1'b0;
      wr_p4 = 1'b0;
    end else if (p4_single && !p4_replay) begin
      // Write the corrected entry back and look up again
      pipe_res_kind_p4 = RES_REPLAY;
      pipe_res_act_p4 = ACT_NONE;
      pipe_res_way_p4 = p4_single_way;
      fill_p4 = 1'b0;
      commit_p4 = 1'b0;
      wr_p4 = 1'b1;
      wr_way_p4 = p4_single_way;
      wr_entry_p4 = single_entry_p4;
      err_p4 = 1'b1;
      err_type_p4 = ERR_TAG_CE;
    end else if (p4_double) begin
      err_p4 = 1'b1;
      err_type_p4 = ERR_TAG_UE;
      if (!own_wr_p4 && !m_dec_p4) begin
        wr_p4 = 1'b1;
        wr_way_p4 = p4_double_way;
        wr_entry_p4 = {TE_DATA_W{1'b0}};
        double_drop_p4 = 1'b1;
      end else if (own_way_p4 == p4_double_way) begin
        double_drop_p4 = 1'b1;
      end else if (!p4_replay) begin
        // One tag write per lookup: invalidate the bad way now and replay
        pipe_res_kind_p4 = RES_REPLAY;
        pipe_res_act_p4 = ACT_NONE;
        pipe_res_way_p4 = p4_double_way;
        fill_p4 = 1'b0;
        commit_p4 = 1'b0;
        wr_way_p4 = p4_double_way;
        wr_entry_p4 = {TE_DATA_W{1'b0}};
        double_drop_p4 = 1'b1;
      end
    end else if (p4_single) begin
      err_p4 = 1'b1;
      err_type_p4 = ERR_TAG_HARD;
    end
  end

  wire act_keeps_rb_p4 = (pipe_res_act_p4 == ACT_DATA) || (pipe_res_act_p4 == ACT_SNP_SHARED) ||
      (pipe_res_act_p4 == ACT_SNP_INV);
  wire dev_rd_keeps_rb_p4 = (pipe_res_act_p4 == ACT_DEV_RD) && p4_hit;
  wire double_used_p4 = (p4_double_raw[TE_STATE_LSB+:ST_W] != ST_INVALID);

  // A probe has no tracker; its result goes back to its walker
  wire mnt_stand_p4 = pipe_res_kind_p4 == RES_MNT;
  wire mnt_vic_p4 = p4_mnt & mnt_work_p4 & mnt_stand_p4;

  wire m_dec_stand_p4 = m_dec_p4 & mnt_stand_p4;

  assign pipe_res_valid_p4 = p4_valid & ~p4_probe;
  assign pipe_mnt_valid_p4 = p4_valid & p4_probe;
  assign pipe_mnt_retry_p4 = (pipe_res_kind_p4 != RES_NOALLOC_MISS) &
      ~(mnt_stand_p4 & (pipe_res_act_p4 == ACT_NONE));
  assign pipe_mnt_src_p4 = p4_src;
  assign pipe_mnt_line_p4 = p4_req_line;
  assign pipe_mnt_way_p4 = p4_req_way;

  // Tell the observation points what a probe did: 0 nothing, 1 tag written
  // invalid, 2 left for a tracker
  assign pipe_mnt_act_p4 = pipe_mnt_retry_p4 ? 2'd2 : (m_dec_stand_p4 ? 2'd1 : 2'd0);
  assign pipe_mnt_res_way_p4 = p4_m_way;
  assign pipe_res_trk_p4 = p4_trk;
  assign pipe_res_entry_p4 = p4_mnt ? p4_m_entry : p4_hit_entry;
  assign pipe_res_data_op_p4 = res_data_op_p4;
  assign pipe_res_snp_mask_p4 = p4_mnt ? p4_m_mask : res_snp_p4;

  // A maintenance line is handed over as the tracker's victim line, so the
  // chains treat it like a line being evicted
  assign pipe_res_vic_valid_p4 = (fill_p4 & vic_ok_p4) | mnt_vic_p4;
  assign pipe_res_vic_line_p4 = p4_vic_line[repl_victim_way_p4*LINE_W+:LINE_W];
  assign pipe_res_vic_dirty_p4 = p4_mnt ? p4_m_entry[TE_DIRTY_BIT] :
      (vic_ok_p4 & vic_entry_p4[TE_DIRTY_BIT]);
  assign pipe_res_vic_evb_p4 = p4_mnt ? p4_m_evb : (vic_ok_p4 & (vic_entry_p4[TE_DIRTY_BIT] |
      (vic_entry_p4[TE_EXCL_BIT] & (|vic_cv_p4))));
  assign pipe_res_vic_mask_p4 = p4_mnt ? p4_m_mask : (vic_ok_p4 ? vic_cv_p4 : {NUM_CORES{1'b0}});
  assign pipe_res_vic_cls_p4 = p4_mnt ? p4_m_entry[TE_CLS_LSB+:CLS_W] :
      vic_entry_p4[TE_CLS_LSB+:CLS_W];
  assign pipe_res_pred_p4 = p4_pred;
  assign pipe_res_evb_p4 = p4_evb_idx;
  assign pipe_rb_release_p4 = p4_valid & p4_rb & ~act_keeps_rb_p4 & ~dev_rd_keeps_rb_p4;

  assign pipe_rp_commit_p4 = p4_valid & commit_p4;

  assign pipe_tag_wr_valid_p4 = p4_valid & wr_p4;
  assign pipe_tag_wr_set_p4 = set_p4;
  assign pipe_tag_wr_way_p4 = wr_way_p4;
  assign pipe_tag_wr_entry_p4 = wr_entry_p4;

  // Tag the hit data read for the requesting core
  reg [DTAG_W-1:0] dat_tag_p4;
  always @* begin
    dat_tag_p4 = {DTAG_W{1'b0}};
    dat_tag_p4[DT_KIND_LSB+:DK_W] = DK_CORE;
    dat_tag_p4[DT_TRK_LSB+:TRK_W] = p4_trk;
    dat_tag_p4[DT_DEST_LSB+:DOUT_DEST_W] = {{(DOUT_DEST_W - CORE_W) {1'b0}}, p4_core};
    dat_tag_p4[DT_OP_BIT] = res_data_op_p4;
    dat_tag_p4[DT_RID_LSB+:MSG_RID_W] = p4_rid;
    dat_tag_p4[DT_HIT_BIT] = 1'b1;
  end

  // Form the hit read from registered P4 state alone. A data read is never an
  // allocation, so only the chain, wait and replay cases can cancel it, and
  // the victim choice stays off the path into the data queue.
  assign pipe_dat_rd_valid_p4 = p4_valid & p4_data_rd & ~p4_chain & ~p4_evb &
      ~(p4_single & ~p4_replay) &
      ~(p4_double & p4_hp_wr & (p4_hit_way != p4_double_way) & ~p4_replay);
  assign pipe_dat_rd_set_p4 = set_p4;
  assign pipe_dat_rd_way_p4 = p4_hit_way;
  assign pipe_dat_rd_tag_p4 = dat_tag_p4;

  // Count allocations, replaced lines and dropped entries
  assign pipe_occ_inc_valid_p4 = p4_valid & fill_p4;
  assign pipe_occ_inc_cls_p4 = p4_cls;

  assign pipe_occ_dec_valid_p4 = p4_valid & ((fill_p4 & vic_ok_p4) | (double_drop_p4 & double_used_p4) |
      m_dec_stand_p4);
  assign pipe_occ_dec_cls_p4 = (fill_p4 & vic_ok_p4) ? vic_entry_p4[TE_CLS_LSB+:CLS_W] :
      (m_dec_stand_p4 ? p4_m_entry[TE_CLS_LSB+:CLS_W] : p4_double_raw[TE_CLS_LSB+:CLS_W]);

  // Record the bad way for the error log
  wire err_double_p4 = (err_type_p4 == ERR_TAG_UE);
  wire [WAY_W-1:0] err_way_p4 = err_double_p4 ? p4_double_way : p4_single_way;
  wire [TAG_W-1:0] err_tag_p4 = err_double_p4 ? p4_double_raw[TE_TAG_LSB+:TAG_W] :
      single_entry_p4[TE_TAG_LSB+:TAG_W];
  wire err_dirty_p4 = (p4_double_raw[TE_STATE_LSB+:ST_W] == ST_VALID) & p4_double_raw[TE_DIRTY_BIT];
  wire [ERR_SYN_W-1:0] err_syn_p4 = err_double_p4 ?
      {err_dirty_p4, p4_double_syn} : {1'b0, p4_single_syn};

  // P5: register counters, the error event and the interlock entry
  reg p5_valid;
  reg [SET_W-1:0] p5_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid <= 1'b0;
      pipe_ev_lookup <= 1'b0;
      pipe_ev_hit <= 1'b0;
      pipe_ev_miss <= 1'b0;
      pipe_ev_fill <= 1'b0;
      pipe_ev_evict <= 1'b0;
      pipe_ev_cls_hit <= {NUM_CLASSES{1'b0}};
      pipe_ev_cls_miss <= {NUM_CLASSES{1'b0}};
      pipe_err_valid <= 1'b0;
    end else begin
      p5_valid <= p4_valid;
      pipe_ev_lookup <= p4_valid & (pipe_res_kind_p4 != RES_REPLAY);
      pipe_ev_hit <= p4_valid & p4_demand & (pipe_res_kind_p4 == RES_HIT);
      pipe_ev_miss <= p4_valid & p4_demand & fill_p4;
      pipe_ev_fill <= p4_valid & fill_p4;
      pipe_ev_evict <= p4_valid & fill_p4 & vic_ok_p4;
      pipe_ev_cls_hit <= (p4_valid & p4_demand & (pipe_res_kind_p4 == RES_HIT)) ?
          ({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << p4_cls) : {NUM_CLASSES{1'b0}};
      pipe_ev_cls_miss <= (p4_valid & p4_demand & fill_p4) ?
          ({{(NUM_CLASSES - 1) {1'b0}}, 1'b1} << p4_cls) : {NUM_CLASSES{1'b0}};
      pipe_err_valid <= p4_valid & err_p4;
    end
  end

  always @(posedge clk) begin
    p5_set <= set_p4;
    pipe_err_type <= err_type_p4;
    pipe_err_set <= set_p4;
    pipe_err_way <= err_way_p4;
    pipe_err_line <= rebuild_line(err_tag_p4, set_p4, slice_q);
    pipe_err_syn <= err_syn_p4;
  end

  assign pipe_stage_valid = {p5_valid, p4_valid, p3_valid, p2_valid, ing_valid_p1};
  assign pipe_stage_set   = {p5_set, set_p4, set_p3, p2_set, set_p1};

endmodule

// Lookup result at P4 and events at P5

module kl_pipe_res #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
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
    hp_kind_p3,
    hp_act_p3,
    hp_data_op_p3,
    hp_snp_p3,
    hp_wr_p3,
    hp_wr_entry_p3,
    hp_alloc_p3,
    m_lookup_p3,
    m_found_p3,
    m_busy_p3,
    m_act_p3,
    m_drop_p3,
    m_way_p3,
    m_entry_p3,
    m_mask_p3,
    m_evb_p3,
    m_line_p3,
    m_in_range_p3,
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
    pipe_mnt_res_way_p4,
    stage_valid_p4,
    stage_set_p4,
    stage_valid_p5,
    stage_set_p5
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [SLICE_W-1:0] res_slice;

  // Lookup at P3, with its hit and maintenance decisions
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
  input wire [RES_W-1:0] hp_kind_p3;
  input wire [ACT_W-1:0] hp_act_p3;
  input wire [DDAT_OP_W-1:0] hp_data_op_p3;
  input wire [NUM_CORES-1:0] hp_snp_p3;
  input wire hp_wr_p3;
  input wire [TE_DATA_W-1:0] hp_wr_entry_p3;
  input wire hp_alloc_p3;
  input wire m_lookup_p3;
  input wire m_found_p3;
  input wire m_busy_p3;
  input wire [ACT_W-1:0] m_act_p3;
  input wire m_drop_p3;
  input wire [WAY_W-1:0] m_way_p3;
  input wire [TE_DATA_W-1:0] m_entry_p3;
  input wire [NUM_CORES-1:0] m_mask_p3;
  input wire m_evb_p3;
  input wire [LINE_W-1:0] m_line_p3;
  input wire m_in_range_p3;

  // Victim choice
  input wire repl_victim_valid_p4;
  input wire [WAY_W-1:0] repl_victim_way_p4;

  // Replacement commit, data read and tag write
  output wire pipe_rp_commit_p4;
  output wire pipe_dat_rd_valid_p4;
  output wire [SET_W-1:0] pipe_dat_rd_set_p4;
  output wire [WAY_W-1:0] pipe_dat_rd_way_p4;
  output wire [DTAG_W-1:0] pipe_dat_rd_tag_p4;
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

  // Probe results
  output wire pipe_mnt_valid_p4;
  output wire pipe_mnt_retry_p4;
  output wire [SRC_W-1:0] pipe_mnt_src_p4;
  output wire [LINE_W-1:0] pipe_mnt_line_p4;
  output wire [WAY_W-1:0] pipe_mnt_way_p4;
  output wire [1:0] pipe_mnt_act_p4;
  output wire [WAY_W-1:0] pipe_mnt_res_way_p4;

  // Sets held in P4 and P5
  output wire stage_valid_p4;
  output wire [SET_W-1:0] stage_set_p4;
  output wire stage_valid_p5;
  output wire [SET_W-1:0] stage_set_p5;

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
  reg p4_vic_double;
  reg [RES_W-1:0] p4_hp_kind;
  reg [ACT_W-1:0] p4_hp_act;
  reg [DDAT_OP_W-1:0] p4_hp_data_op;
  reg [NUM_CORES-1:0] p4_hp_snp;
  reg p4_hp_wr;
  reg [TE_DATA_W-1:0] p4_hp_wr_entry;
  reg p4_alloc;
  reg p4_data_rd;
  reg p4_mnt;
  reg p4_mnt_res;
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
      p4_valid <= valid_p3;
    end
  end

  always @(posedge clk) begin
    p4_trk <= trk_p3;
    p4_set <= set_p3;
    p4_tag <= tag_p3;
    p4_cls <= cls_p3;
    p4_core <= core_p3;
    p4_rid <= rid_p3;
    p4_replay <= replay_p3;
    p4_demand <= demand_p3;
    p4_rb <= demand_p3 | dev_rd_p3;
    p4_hit <= hit_p3;
    p4_hit_way <= hit_way_p3;
    p4_hit_entry <= hit_p3 ? hit_entry_p3 : {TE_DATA_W{1'b0}};
    p4_entry <= entry_p3;
    p4_vic_ok <= vic_ok_p3;
    p4_chain <= chain_p3;
    p4_pred <= pred_p3;
    p4_evb <= evb_p3;
    p4_evb_idx <= evb_idx_p3;
    p4_single <= single_any_p3;
    p4_single_way <= single_way_p3;
    p4_single_syn <= single_syn_p3;
    p4_double <= double_any_p3;
    p4_double_way <= double_way_p3;
    p4_double_syn <= double_syn_p3;
    p4_double_raw <= double_raw_p3;
    p4_vic_double <= vic_double_p3;
    p4_hp_kind <= hp_kind_p3;
    p4_hp_act <= hp_act_p3;
    p4_hp_data_op <= hp_data_op_p3;
    p4_hp_snp <= hp_snp_p3;
    p4_hp_wr <= hp_wr_p3;
    p4_hp_wr_entry <= hp_wr_entry_p3;
    p4_alloc <= hp_alloc_p3;
    p4_data_rd <= (hp_act_p3 == ACT_DATA);
    p4_mnt <= m_lookup_p3;
    p4_probe <= probe_p3;
    p4_src <= src_p3;
    p4_m_in_range <= m_in_range_p3;
    p4_req_line <= line_p3;
    p4_req_way <= way_p3;
    p4_m_found <= m_found_p3;
    p4_m_busy <= m_busy_p3;
    p4_m_act <= m_act_p3;
    p4_m_drop <= m_drop_p3;
    p4_m_way <= m_way_p3;
    p4_m_entry <= m_entry_p3;
    p4_m_mask <= m_mask_p3;
    p4_m_evb <= m_evb_p3;
    p4_vic_line <= m_lookup_p3 ? {NUM_WAYS{m_line_p3}} : way_line_p3;
  end

  // Keep a copy of the maintenance flag for the result decision, because
  // the flag also selects every wide result field and is too heavily loaded
  // to reach the tracker lookup states in time
  (* keep *)
  always @(posedge clk) begin
    p4_mnt_res <= m_lookup_p3;
  end

  // P4: read out the victim
  wire [SET_W-1:0] set_p4 = p4_set;
  wire [TAG_W-1:0] tag_p4 = p4_tag;
  wire [TE_DATA_W-1:0] vic_entry_p4 = p4_entry[repl_victim_way_p4*TE_DATA_W+:TE_DATA_W];
  wire vic_ok_p4 = p4_vic_ok[repl_victim_way_p4];
  wire [NUM_CORES-1:0] vic_cv_p4 = vic_entry_p4[TE_CV_LSB+:NUM_CORES];

  // Form each way's need of an eviction-buffer entry beside the victim
  // choice, so that the late victim way only selects a finished flag
  wire [NUM_WAYS-1:0] way_evb_p4;

  genvar w;
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_way_evb
      wire [TE_DATA_W-1:0] way_entry = p4_entry[w*TE_DATA_W+:TE_DATA_W];
      assign way_evb_p4[w] = p4_vic_ok[w] & (way_entry[TE_DIRTY_BIT] |
          (way_entry[TE_EXCL_BIT] & (|way_entry[TE_CV_LSB+:NUM_CORES])));
    end
  endgenerate

  wire vic_evb_p4 = way_evb_p4[repl_victim_way_p4];
  wire [TE_DATA_W-1:0] single_entry_p4 = p4_entry[p4_single_way*TE_DATA_W+:TE_DATA_W];
  reg [TE_DATA_W-1:0] fill_entry_p4;

  // Enter a fill as pending, with no holder
  always @* begin
    fill_entry_p4 = {TE_DATA_W{1'b0}};
    fill_entry_p4[TE_TAG_LSB+:TAG_W] = tag_p4;
    fill_entry_p4[TE_STATE_LSB+:ST_W] = ST_PENDING;
    fill_entry_p4[TE_CLS_LSB+:CLS_W] = p4_cls;
  end

  // Decide the result, in order: chain, eviction buffer, replay, hit or miss
  reg [DDAT_OP_W-1:0] res_data_op_p4;
  reg [NUM_CORES-1:0] res_snp_p4;
  reg wr_p4;
  reg [WAY_W-1:0] wr_way_p4;
  reg [TE_DATA_W-1:0] wr_entry_p4;
  reg own_wr_p4;
  reg [WAY_W-1:0] own_way_p4;
  reg own_double_p4;
  reg fill_p4;
  reg commit_p4;
  reg err_p4;
  reg [ERR_TYPE_W-1:0] err_type_p4;
  reg double_drop_p4;
  reg mnt_work_p4;

  // A maintenance operation that takes a line invalidates it
  wire m_dec_p4 = p4_mnt_res & p4_m_found & ~p4_m_busy & p4_m_in_range & p4_m_drop &
      ((p4_m_act == ACT_NONE) | ~p4_probe);

  always @* begin
    pipe_res_kind_p4 = p4_hp_kind;
    pipe_res_act_p4 = p4_hp_act;
    pipe_res_way_p4 = p4_hit_way;
    res_data_op_p4 = p4_hp_data_op;
    res_snp_p4 = p4_hp_snp;
    own_wr_p4 = p4_hp_wr;
    own_way_p4 = p4_hit_way;
    own_double_p4 = p4_hit_way == p4_double_way;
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
        own_double_p4 = p4_vic_double;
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
    if (p4_mnt_res) begin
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
        own_double_p4 = p4_m_way == p4_double_way;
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
      end else if (own_double_p4) begin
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
  wire mnt_vic_p4 = p4_mnt_res & mnt_work_p4 & mnt_stand_p4;

  wire m_dec_stand_p4 = m_dec_p4 & mnt_stand_p4;

  assign pipe_res_valid_p4 = p4_valid & ~p4_probe;
  assign pipe_mnt_valid_p4 = p4_valid & p4_probe;
  // Form a probe's retry from registered state alone. It equals a result
  // other than a miss or a plain tag write, but stays off the victim choice,
  // which a maintenance lookup never uses.
  wire m_plain_wr_p4 = p4_m_found & ~p4_m_busy & p4_m_in_range & (p4_m_act == ACT_NONE) & p4_m_drop;
  wire m_replay_p4 = ~p4_replay & (p4_single |
      (p4_double & m_plain_wr_p4 & (p4_m_way != p4_double_way)));

  assign pipe_mnt_retry_p4 = p4_chain | p4_evb | m_replay_p4 | p4_m_busy |
      (p4_m_found & p4_m_in_range & (p4_m_act != ACT_NONE));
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
  // chains treat it like a line being evicted. Its lookup holds that line in
  // every way, so the select by the victim way needs no second level.
  assign pipe_res_vic_valid_p4 = (fill_p4 & vic_ok_p4) | mnt_vic_p4;
  assign pipe_res_vic_line_p4 = p4_vic_line[repl_victim_way_p4*LINE_W+:LINE_W];
  assign pipe_res_vic_dirty_p4 = p4_mnt ? p4_m_entry[TE_DIRTY_BIT] :
      (vic_ok_p4 & vic_entry_p4[TE_DIRTY_BIT]);
  assign pipe_res_vic_evb_p4 = p4_mnt ? p4_m_evb : vic_evb_p4;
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
    dat_tag_p4[DT_OP_BIT] = res_data_op_p4[0];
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

  wire [LINE_W-1:0] err_line_p4;

  kl_pipe_line #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_err_line (
      .line_tag  (err_tag_p4),
      .line_set  (set_p4),
      .line_slice(res_slice),
      .line_addr (err_line_p4)
  );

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
    pipe_err_line <= err_line_p4;
    pipe_err_syn <= err_syn_p4;
  end

  assign stage_valid_p4 = p4_valid;
  assign stage_set_p4   = set_p4;
  assign stage_valid_p5 = p5_valid;
  assign stage_set_p5   = p5_set;

endmodule

// Transaction tracker entry

module kl_trk_entry #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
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
    res_snp_mask,
    res_vic_valid,
    res_vic_line,
    res_vic_dirty,
    res_vic_evb,
    res_vic_mask,
    res_pred,
    res_evb,
    rechain,
    rechain_pred,
    retire_valid,
    retire_idx,
    retire_own,
    retire_set,
    evb_free_valid,
    evb_free_idx,
    retiring,
    gnt_drsp,
    gnt_snp,
    gnt_ar,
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
    buf_wr_err,
    evb_wr_en,
    buf_release,
    dout_acc,
    wr_done_en,
    d4_evb_en,
    d4_bad_en,
    d4_core_en,
    mrg_done_en,
    sdat_evb_en,
    gnt_sdat,
    gnt_stc,
    evb_free_err,
    d4_scrub_en,
    d4_scrub_fix,
    dat_rd_scrub,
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
    reent_ready,
    block_want,
    rq_drsp,
    drsp_op,
    rq_snp,
    snp_op,
    snp_line,
    snp_mask,
    snp_backinv,
    rq_ar,
    rq_ealloc,
    rq_commit,
    commit_drop,
    evb_idx,
    rq_dat_rd,
    dat_rd_evb,
    data_op,
    rq_buf,
    buf_to_arr,
    buf_to_dout,
    r_err,
    rq_tag,
    fin_entry,
    rq_retire,
    rq_rbrel,
    udat_expect,
    udat_mask,
    udat_evb,
    ack_expect,
    evb_line,
    rq_sdat,
    sdat_to_evb,
    rq_stc,
    stc_resp
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  // Allocation and re-entry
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
  input wire [NUM_CORES-1:0] res_snp_mask;
  input wire res_vic_valid;
  input wire [LINE_W-1:0] res_vic_line;
  input wire res_vic_dirty;
  input wire res_vic_evb;
  input wire [NUM_CORES-1:0] res_vic_mask;
  input wire [TRK_W-1:0] res_pred;
  input wire [EVB_W-1:0] res_evb;
  input wire rechain;
  input wire [TRK_W-1:0] rechain_pred;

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
  input wire gnt_ar;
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
  input wire buf_wr_err;
  input wire evb_wr_en;
  input wire buf_release;
  input wire dout_acc;
  input wire wr_done_en;
  input wire d4_evb_en;
  input wire d4_bad_en;
  input wire d4_scrub_en;
  input wire d4_scrub_fix;

  // Stash line operations
  input wire d4_core_en;
  input wire mrg_done_en;
  input wire sdat_evb_en;
  input wire gnt_sdat;
  input wire gnt_stc;
  input wire evb_free_err;

  // State
  output wire active;
  output wire own_valid;
  output wire [SET_W-1:0] set;
  output reg [WAY_W-1:0] own_way;
  output reg [LINE_W-1:0] line;
  output reg [LINE_W-1:0] vic_line;
  output reg [OP_W-1:0] op;
  output reg [SRC_W-1:0] src;
  output reg [CLS_W-1:0] cls;
  output reg [CORE_W-1:0] core;
  output reg [MSG_RID_W-1:0] rid;
  output reg [WAY_W-1:0] req_way;
  output reg fresh;
  output reg replay;
  output wire reent_ready;
  output wire block_want;

  // Requests
  output wire rq_drsp;
  output reg [DRSP_OP_W-1:0] drsp_op;
  output wire rq_snp;
  output wire [SNP_OP_W-1:0] snp_op;
  output wire [LINE_W-1:0] snp_line;
  output reg [NUM_CORES-1:0] snp_mask;
  output reg snp_backinv;
  output wire rq_ar;
  output wire rq_ealloc;
  output wire rq_commit;
  output reg commit_drop;
  output reg [EVB_W-1:0] evb_idx;
  output wire rq_dat_rd;
  output wire dat_rd_evb;
  output wire dat_rd_scrub;
  output wire [DDAT_OP_W-1:0] data_op;
  output wire rq_buf;
  output reg buf_to_arr;
  output reg buf_to_dout;
  output reg r_err;
  output wire rq_tag;
  output wire [TE_DATA_W-1:0] fin_entry;
  output wire rq_retire;
  output wire rq_rbrel;

  // Expected messages
  output wire udat_expect;
  output reg [NUM_CORES-1:0] udat_mask;
  output reg udat_evb;
  output wire ack_expect;

  // Stash requests
  output wire [LINE_W-1:0] evb_line;
  output wire rq_sdat;
  output reg sdat_to_evb;
  output wire rq_stc;
  output reg [1:0] stc_resp;

  localparam TS_W = 3;
  localparam [TS_W-1:0] TS_IDLE = 3'd0;
  localparam [TS_W-1:0] TS_LOOKUP = 3'd1;
  localparam [TS_W-1:0] TS_WAIT = 3'd2;
  localparam [TS_W-1:0] TS_REENT = 3'd3;
  localparam [TS_W-1:0] TS_RUN = 3'd4;
  localparam [TS_W-1:0] TS_DONE = 3'd5;

  localparam WK_W = 2;
  localparam [WK_W-1:0] WK_CHAIN = 2'd0;
  localparam [WK_W-1:0] WK_EVB = 2'd1;
  localparam [WK_W-1:0] WK_WAY = 2'd2;

  localparam HS_W = 2;
  localparam [HS_W-1:0] HS_SNOOP = 2'd0;
  localparam [HS_W-1:0] HS_WRITE = 2'd1;
  localparam [HS_W-1:0] HS_ANSWER = 2'd2;
  localparam [HS_W-1:0] HS_ACK = 2'd3;

  // Steps of a stash line operation
  localparam SS_W = 4;
  localparam [SS_W-1:0] SS_WAIT = 4'd0;
  localparam [SS_W-1:0] SS_CORE = 4'd1;
  localparam [SS_W-1:0] SS_MERGE = 4'd2;
  localparam [SS_W-1:0] SS_EVB = 4'd3;
  localparam [SS_W-1:0] SS_ANSWER = 4'd4;
  localparam [SS_W-1:0] SS_END = 4'd5;
  localparam [SS_W-1:0] SS_FAIL = 4'd6;
  localparam [SS_W-1:0] SS_EALLOC = 4'd7;
  localparam [SS_W-1:0] SS_BRESP = 4'd8;
  localparam MS_W = 2;
  localparam [MS_W-1:0] MS_SNOOP = 2'd0;
  localparam [MS_W-1:0] MS_WRITE = 2'd1;
  localparam [MS_W-1:0] MS_EVICT = 2'd2;
  localparam [MS_W-1:0] MS_READ = 2'd3;

  localparam NW_W = 3;
  localparam [NW_W-1:0] NW_BLOCK = 3'd4;

  reg [TS_W-1:0] state;
  reg [WK_W-1:0] wait_kind;
  reg [DDAT_OP_W-1:0] res_op;
  reg [TRK_W-1:0] pred;
  reg [EVB_W-1:0] wait_evb;
  reg [NW_W-1:0] nw_count;

  reg [ACT_W-1:0] act;
  reg own;
  reg [TE_DATA_W-1:0] entry;
  reg vic_dirty;
  reg vic_evb;

  reg f_drsp;
  reg f_snp;
  reg snp_wait;
  reg snp_data;
  reg [NUM_CORES-1:0] snp_keep;
  reg f_ar;
  reg r_got;
  reg f_ealloc;
  reg evb_have;
  reg vic_pend;
  reg f_vrd;
  reg vrd_wait;
  reg f_commit;
  reg udat_open;
  reg udat_got;
  reg f_buf;
  reg buf_busy;
  reg buf_issued;
  reg arr_done;
  reg f_crd;
  reg ack_open;
  reg ack_got;
  reg f_rbrel;
  reg f_tag;
  reg tag_done;
  reg data_bad;
  reg f_srd;
  reg srd_wait;
  reg scrub_fix;
  reg [HS_W-1:0] hs_step;
  reg full;
  reg f_sdat;
  reg f_stc;
  reg crd_wait;
  reg st_fail;
  reg [SS_W-1:0] ss_step;
  reg [MS_W-1:0] ms_step;
  reg ms_done;

  // Field views
  wire [NUM_CORES-1:0] core_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << core;
  wire [NUM_CORES-1:0] entry_cv = entry[TE_CV_LSB+:NUM_CORES];
  wire [TAG_W-1:0] line_tag = line[SLICE_BITS+SET_W+:TAG_W];

  assign set = line[SLICE_BITS+:SET_W];
  assign active = state != TS_IDLE;
  assign own_valid = active & own;
  assign reent_ready = state == TS_REENT;
  assign block_want = (nw_count >= NW_BLOCK) & (state != TS_RUN) & (state != TS_DONE) & active;

  // Progress terms
  wire snp_quiet = ~f_snp & ~snp_wait;
  wire snp_complete = snp_quiet & (~snp_data | udat_got);
  wire vic_quiet = ~f_ealloc & ~vic_pend & ~f_vrd & ~vrd_wait & ~f_commit;
  wire vic_clear = ~vic_pend & ~f_vrd;
  wire buf_quiet = ~f_buf & ~buf_busy;
  wire is_fill = act == ACT_FILL;
  wire is_snoop = (act == ACT_SNP_SHARED) | (act == ACT_SNP_INV);
  wire upgrade_comp = (act == ACT_SNP_INV) & (op == OP_UPGRADE) & entry_cv[core];
  wire stash = src == SRC_STASH;
  wire dev_rd_hit = (act == ACT_DEV_RD) & own;
  wire stash_wr = (act == ACT_STASH_HIT) | (act == ACT_STASH_FILL);
  wire vic_done = ~vic_pend & ~f_vrd & ~vrd_wait;
  wire is_mnt = (act == ACT_MNT_CLEAN) | (act == ACT_MNT_INV) | (act == ACT_MNT_FLUSH);
  wire snp_evict = snp_backinv | (act == ACT_MNT_FLUSH);

  // A shared read whose holder kept nothing gets the line exclusive
  wire kept_other = |(snp_keep & ~core_bit);
  assign data_op = ((act == ACT_SNP_SHARED) & ~kept_other) ? DDAT_DATA_E : res_op;

  reg flow_done;
  always @* begin
    case (act)
      ACT_DATA: flow_done = ack_got;
      ACT_COMP: flow_done = ~f_drsp & ack_got;
      ACT_SNP_SHARED, ACT_SNP_INV:
      flow_done = (hs_step == HS_ACK) & ~f_drsp & ~f_crd & ~f_rbrel & ack_got;
      ACT_FILL:
      flow_done = buf_issued & buf_quiet & (r_err | arr_done) & ack_got & vic_quiet & snp_quiet;
      ACT_WB_GO: flow_done = buf_issued & buf_quiet & arr_done;
      ACT_WB_STALE: flow_done = ~f_drsp;
      ACT_DEV_RD:
      flow_done = own ? ((hs_step == HS_ACK) & ~f_crd & ack_got) :
          (buf_issued & buf_quiet & ack_got);
      ACT_DEV_MEM: flow_done = (ss_step == SS_END) & ~f_stc & ~f_commit;
      ACT_STASH_HIT, ACT_STASH_FILL:
      flow_done = (ss_step == SS_END) & ~f_stc & buf_quiet & vic_quiet & snp_quiet;
      ACT_MNT_CLEAN: flow_done = ms_done & vic_quiet & buf_quiet;
      ACT_MNT_INV: flow_done = snp_complete;
      ACT_MNT_FLUSH: flow_done = vic_quiet & snp_complete;
      ACT_SCRUB: flow_done = ~f_srd & ~srd_wait & (~scrub_fix | arr_done);
      default: flow_done = 1'b1;
    endcase
  end

  wire needs_fin = is_fill | is_snoop | is_mnt | (act == ACT_WB_GO) |
      ((act == ACT_DATA) & data_bad) | stash_wr | dev_rd_hit;
  wire run = state == TS_RUN;

  // Requests
  assign rq_drsp = run & f_drsp;
  assign rq_snp = run & f_snp & (~snp_evict | ~vic_evb | evb_have);
  assign snp_op = (snp_backinv | (act == ACT_SNP_INV) | (act == ACT_STASH_HIT) |
      (act == ACT_MNT_INV) | (act == ACT_MNT_FLUSH)) ? SNP_INV : SNP_SHARED;
  assign snp_line = snp_backinv ? vic_line : line;
  assign rq_ar = run & f_ar;
  assign rq_ealloc = run & f_ealloc;
  assign rq_commit = run & f_commit;
  assign rq_dat_rd = run & (f_vrd | f_crd | f_srd);
  assign dat_rd_evb = f_vrd;
  assign dat_rd_scrub = f_srd & ~f_vrd;
  assign rq_buf = run & f_buf;
  assign rq_tag = run & f_tag;
  assign rq_retire = state == TS_DONE;
  assign rq_rbrel = run & f_rbrel;
  assign udat_expect = active & udat_open & ~udat_got;
  assign ack_expect = active & ack_open & ~ack_got;
  assign evb_line = ((act == ACT_DEV_MEM) | st_fail) ? line : vic_line;
  assign rq_sdat = run & f_sdat;
  assign rq_stc = run & f_stc;

  // Finish write
  reg [TE_DATA_W-1:0] fin;
  always @* begin
    fin = entry;
    case (act)
      ACT_FILL: begin
        fin = {TE_DATA_W{1'b0}};
        fin[TE_TAG_LSB+:TAG_W] = line_tag;
        fin[TE_STATE_LSB+:ST_W] = r_err ? ST_INVALID : ST_VALID;
        fin[TE_EXCL_BIT] = ~r_err;
        fin[TE_CLS_LSB+:CLS_W] = cls;
        fin[TE_CV_LSB+:NUM_CORES] = r_err ? {NUM_CORES{1'b0}} : core_bit;
      end
      ACT_SNP_SHARED: begin
        fin[TE_DIRTY_BIT] = entry[TE_DIRTY_BIT] | snp_data;
        fin[TE_EXCL_BIT] = ~kept_other;
        fin[TE_CV_LSB+:NUM_CORES] = snp_keep | core_bit;
      end
      ACT_SNP_INV: begin
        fin[TE_DIRTY_BIT] = entry[TE_DIRTY_BIT] | snp_data;
        fin[TE_EXCL_BIT] = 1'b1;
        fin[TE_CV_LSB+:NUM_CORES] = core_bit;
      end
      ACT_MNT_CLEAN: begin
        fin[TE_DIRTY_BIT] = 1'b0;
        if (|snp_mask) begin
          fin[TE_EXCL_BIT] = 1'b0;
          fin[TE_CV_LSB+:NUM_CORES] = snp_keep;
        end
      end
      ACT_MNT_INV, ACT_MNT_FLUSH: fin = {TE_DATA_W{1'b0}};
      ACT_WB_GO: begin
        fin[TE_DIRTY_BIT] = 1'b1;
        fin[TE_EXCL_BIT] = 1'b0;
        fin[TE_CV_LSB+:NUM_CORES] = entry_cv & ~core_bit;
      end
      ACT_DEV_RD: begin
        fin[TE_DIRTY_BIT] = entry[TE_DIRTY_BIT] | snp_data;
        if (|snp_mask) begin
          fin[TE_EXCL_BIT] = 1'b0;
          fin[TE_CV_LSB+:NUM_CORES] = snp_keep;
        end
      end
      ACT_STASH_HIT: begin
        fin[TE_DIRTY_BIT] = 1'b1;
        fin[TE_EXCL_BIT] = 1'b0;
        fin[TE_CV_LSB+:NUM_CORES] = {NUM_CORES{1'b0}};
      end
      ACT_STASH_FILL: begin
        fin = {TE_DATA_W{1'b0}};
        fin[TE_TAG_LSB+:TAG_W] = line_tag;
        fin[TE_STATE_LSB+:ST_W] = st_fail ? ST_INVALID : ST_VALID;
        fin[TE_DIRTY_BIT] = ~st_fail;
        fin[TE_CLS_LSB+:CLS_W] = cls;
      end
      default: fin = entry;
    endcase

    // Leave out a requester whose data had an uncorrectable word. A device
    // read has no requester in the vector.
    if (data_bad & ~stash) fin[TE_CV_LSB+:NUM_CORES] = fin[TE_CV_LSB+:NUM_CORES] & ~core_bit;
  end
  assign fin_entry = fin;

  // Wake-up of a waiting tracker
  reg wake;
  always @* begin
    case (wait_kind)
      WK_CHAIN: wake = retire_valid & (retire_idx == pred);
      WK_EVB:   wake = evb_free_valid & (evb_free_idx == wait_evb);
      default:  wake = retire_valid & retire_own & (retire_set == set);
    endcase
  end

  // Request record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op <= {OP_W{1'b0}};
      src <= {SRC_W{1'b0}};
      line <= {LINE_W{1'b0}};
      cls <= {CLS_W{1'b0}};
      core <= {CORE_W{1'b0}};
      rid <= {MSG_RID_W{1'b0}};
      req_way <= {WAY_W{1'b0}};
      full <= 1'b0;
    end else if (alloc_en) begin
      full <= alloc_full;
      op <= alloc_op;
      src <= alloc_src;
      line <= alloc_line;
      cls <= alloc_cls;
      core <= alloc_core;
      rid <= alloc_rid;
      req_way <= alloc_way;
    end else if (res_en && (res_kind == RES_MNT)) begin
      // A set and way operation learns its line here
      line <= res_vic_line;
    end
  end

  // Result record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act <= ACT_NONE;
      own_way <= {WAY_W{1'b0}};
      entry <= {TE_DATA_W{1'b0}};
      res_op <= {DDAT_OP_W{1'b0}};
      vic_line <= {LINE_W{1'b0}};
      vic_dirty <= 1'b0;
      vic_evb <= 1'b0;
      pred <= {TRK_W{1'b0}};
      wait_evb <= {EVB_W{1'b0}};
    end else if (res_en) begin
      act <= res_act;
      own_way <= res_way;
      entry <= res_entry;
      res_op <= res_data_op;
      vic_line <= res_vic_line;
      vic_dirty <= res_vic_dirty;
      vic_evb <= res_vic_valid & res_vic_evb;
      pred <= res_pred;
      wait_evb <= res_evb;
    end else if (rechain) begin
      pred <= rechain_pred;
    end
  end

  // Lookup and wait states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TS_IDLE;
      wait_kind <= WK_CHAIN;
      nw_count <= {NW_W{1'b0}};
      fresh <= 1'b0;
      replay <= 1'b0;
      own <= 1'b0;
    end else if (retiring) begin
      state <= TS_IDLE;
      own <= 1'b0;
      replay <= 1'b0;
    end else if (alloc_en) begin
      state <= TS_LOOKUP;
      nw_count <= {NW_W{1'b0}};
      fresh <= 1'b1;
      replay <= 1'b0;
      own <= 1'b0;
    end else if (reent_take) begin
      state  <= TS_LOOKUP;
      fresh  <= 1'b0;
      replay <= 1'b0;
    end else if (res_en) begin
      case (res_kind)
        RES_CHAIN: begin
          state <= res_now ? TS_REENT : TS_WAIT;
          wait_kind <= WK_CHAIN;
        end
        RES_EVB_WAIT: begin
          state <= res_now ? TS_REENT : TS_WAIT;
          wait_kind <= WK_EVB;
        end
        RES_NO_WAY: begin
          state <= res_now ? TS_REENT : TS_WAIT;
          wait_kind <= WK_WAY;
          if (nw_count < NW_BLOCK) nw_count <= nw_count + 1'b1;
        end
        RES_REPLAY: begin
          state  <= TS_REENT;
          replay <= 1'b1;
        end
        default: begin
          state <= TS_RUN;
          nw_count <= {NW_W{1'b0}};
          own <= (res_kind == RES_HIT) | (res_kind == RES_MISS) | (res_kind == RES_MNT);
        end
      endcase
    end else if (rechain) begin
      state <= TS_WAIT;
      wait_kind <= WK_CHAIN;
    end else if ((state == TS_WAIT) & wake) begin
      state <= TS_REENT;
    end else if (run & flow_done & (~needs_fin | tag_done)) begin
      state <= TS_DONE;
    end
  end

  // Flow progress
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_drsp <= 1'b0;
      drsp_op <= DRSP_COMP;
      f_snp <= 1'b0;
      snp_mask <= {NUM_CORES{1'b0}};
      snp_backinv <= 1'b0;
      snp_wait <= 1'b0;
      snp_data <= 1'b0;
      snp_keep <= {NUM_CORES{1'b0}};
      f_ar <= 1'b0;
      r_got <= 1'b0;
      r_err <= 1'b0;
      f_ealloc <= 1'b0;
      evb_have <= 1'b0;
      evb_idx <= {EVB_W{1'b0}};
      vic_pend <= 1'b0;
      f_vrd <= 1'b0;
      vrd_wait <= 1'b0;
      f_commit <= 1'b0;
      commit_drop <= 1'b0;
      udat_open <= 1'b0;
      udat_got <= 1'b0;
      udat_mask <= {NUM_CORES{1'b0}};
      udat_evb <= 1'b0;
      f_buf <= 1'b0;
      buf_busy <= 1'b0;
      buf_issued <= 1'b0;
      buf_to_arr <= 1'b0;
      buf_to_dout <= 1'b0;
      arr_done <= 1'b0;
      f_crd <= 1'b0;
      ack_open <= 1'b0;
      ack_got <= 1'b0;
      f_rbrel <= 1'b0;
      f_tag <= 1'b0;
      tag_done <= 1'b0;
      data_bad <= 1'b0;
      f_srd <= 1'b0;
      srd_wait <= 1'b0;
      scrub_fix <= 1'b0;
      hs_step <= HS_SNOOP;
      f_sdat <= 1'b0;
      sdat_to_evb <= 1'b0;
      f_stc <= 1'b0;
      stc_resp <= STC_OKAY;
      crd_wait <= 1'b0;
      st_fail <= 1'b0;
      ss_step <= SS_WAIT;
      ms_step <= MS_SNOOP;
      ms_done <= 1'b0;
    end else if (alloc_en | retiring) begin
      f_drsp <= 1'b0;
      f_snp <= 1'b0;
      snp_backinv <= 1'b0;
      snp_wait <= 1'b0;
      snp_data <= 1'b0;
      f_ar <= 1'b0;
      r_got <= 1'b0;
      r_err <= 1'b0;
      f_ealloc <= 1'b0;
      evb_have <= 1'b0;
      vic_pend <= 1'b0;
      f_vrd <= 1'b0;
      vrd_wait <= 1'b0;
      f_commit <= 1'b0;
      udat_open <= 1'b0;
      udat_got <= 1'b0;
      udat_evb <= 1'b0;
      f_buf <= 1'b0;
      buf_busy <= 1'b0;
      buf_issued <= 1'b0;
      arr_done <= 1'b0;
      f_crd <= 1'b0;
      ack_open <= 1'b0;
      ack_got <= 1'b0;
      f_rbrel <= 1'b0;
      f_tag <= 1'b0;
      tag_done <= 1'b0;
      data_bad <= 1'b0;
      f_srd <= 1'b0;
      srd_wait <= 1'b0;
      scrub_fix <= 1'b0;
      hs_step <= HS_SNOOP;
      f_sdat <= 1'b0;
      f_stc <= 1'b0;
      stc_resp <= STC_OKAY;
      crd_wait <= 1'b0;
      st_fail <= 1'b0;
      ss_step <= SS_WAIT;
      ms_step <= MS_SNOOP;
      ms_done <= 1'b0;
    end else if (res_en) begin
      // Start the flow chosen at P4
      hs_step <= HS_SNOOP;
      ss_step <= SS_WAIT;
      ms_step <= MS_SNOOP;
      ms_done <= 1'b0;
      case (res_act)
        ACT_DATA:  ack_open <= 1'b1;
        ACT_COMP: begin
          f_drsp  <= 1'b1;
          drsp_op <= DRSP_COMP;
        end
        ACT_SNP_SHARED, ACT_SNP_INV: begin
          f_snp <= 1'b1;
          snp_mask <= res_snp_mask;
          snp_backinv <= 1'b0;
          udat_open <= 1'b1;
          udat_mask <= res_snp_mask;
          udat_evb <= 1'b0;
        end
        ACT_FILL: begin
          f_ar <= 1'b1;
          f_ealloc <= res_vic_valid & res_vic_evb;
          vic_pend <= res_vic_valid & res_vic_evb;
          f_snp <= res_vic_valid & (|res_vic_mask);
          snp_mask <= res_vic_mask;
          snp_backinv <= 1'b1;
          udat_open <= res_vic_valid & res_vic_evb & (|res_vic_mask);
          udat_mask <= res_vic_mask;
          udat_evb <= 1'b1;
        end
        ACT_SCRUB: f_srd <= 1'b1;
        ACT_MNT_CLEAN, ACT_MNT_INV: begin
          f_snp <= |res_snp_mask;
          snp_mask <= res_snp_mask;
          snp_backinv <= 1'b0;
          udat_open <= |res_snp_mask;
          udat_mask <= res_snp_mask;
          udat_evb <= 1'b0;
        end
        ACT_MNT_FLUSH: begin
          f_ealloc <= res_vic_evb;
          vic_pend <= res_vic_evb;
          f_snp <= |res_snp_mask;
          snp_mask <= res_snp_mask;
          snp_backinv <= 1'b0;
          udat_open <= |res_snp_mask;
          udat_mask <= res_snp_mask;
          udat_evb <= res_vic_evb;
        end
        ACT_WB_GO: begin
          f_drsp  <= 1'b1;
          drsp_op <= DRSP_WB_GO;
        end
        ACT_WB_STALE: begin
          f_drsp  <= 1'b1;
          drsp_op <= DRSP_WB_STALE;
        end

        // Stash line operations
        ACT_DEV_RD: begin
          f_ar <= res_kind != RES_HIT;
          f_snp <= |res_snp_mask;
          snp_mask <= res_snp_mask;
          snp_backinv <= 1'b0;
          udat_open <= |res_snp_mask;
          udat_mask <= res_snp_mask;
          udat_evb <= 1'b0;
        end
        ACT_DEV_MEM: f_ealloc <= 1'b1;
        ACT_STASH_HIT: begin
          f_snp <= |res_snp_mask;
          snp_mask <= res_snp_mask;
          snp_backinv <= 1'b0;
          udat_open <= |res_snp_mask;
          udat_mask <= res_snp_mask;
          udat_evb <= 1'b0;
          if (full & ~(|res_snp_mask)) begin
            f_sdat <= 1'b1;
            sdat_to_evb <= 1'b0;
            ss_step <= SS_MERGE;
          end
        end
        ACT_STASH_FILL: begin
          // A whole line with no victim read to wait for goes straight to the array
          if (full & ~(res_vic_valid & res_vic_evb)) begin
            f_sdat <= 1'b1;
            sdat_to_evb <= 1'b0;
            ss_step <= SS_MERGE;
          end
          f_ar <= ~full;
          f_ealloc <= res_vic_valid & res_vic_evb;
          vic_pend <= res_vic_valid & res_vic_evb;
          f_snp <= res_vic_valid & (|res_vic_mask);
          snp_mask <= res_vic_mask;
          snp_backinv <= 1'b1;
          udat_open <= res_vic_valid & res_vic_evb & (|res_vic_mask);
          udat_mask <= res_vic_mask;
          udat_evb <= 1'b1;
        end
        default: f_drsp <= 1'b0;
      endcase
    end else begin
      // Outgoing messages
      if (gnt_drsp) begin
        f_drsp <= 1'b0;
        if (drsp_op == DRSP_COMP) ack_open <= 1'b1;
        if (drsp_op == DRSP_WB_GO) begin
          udat_open <= 1'b1;
          udat_mask <= core_bit;
          udat_evb  <= 1'b0;
        end
      end
      if (gnt_snp) begin
        f_snp <= 1'b0;
        snp_wait <= 1'b1;
      end
      if (gnt_ar) f_ar <= 1'b0;
      if (gnt_ealloc) begin
        f_ealloc <= 1'b0;
        evb_have <= 1'b1;
        evb_idx  <= ealloc_idx;
      end
      if (gnt_commit) f_commit <= 1'b0;
      if (gnt_dat_rd) begin
        if (f_vrd) begin
          f_vrd <= 1'b0;
          vrd_wait <= 1'b1;
        end else if (f_srd) begin
          f_srd <= 1'b0;
          srd_wait <= 1'b1;
        end else begin
          f_crd <= 1'b0;
          ack_open <= ~stash;
          crd_wait <= stash;
        end
      end
      if (gnt_buf) begin
        f_buf <= 1'b0;
        buf_busy <= 1'b1;
      end
      if (gnt_rbrel) f_rbrel <= 1'b0;
      if (gnt_tag) begin
        f_tag <= 1'b0;
        tag_done <= 1'b1;
      end

      // Incoming completions
      if (snp_done_en) begin
        snp_wait <= 1'b0;
        // Data announced where none was expected is ignored, so the tracker never waits for it
        snp_data <= snp_done_data & (udat_open | udat_got);
        snp_keep <= snp_done_keep;
        if (~snp_done_data) udat_open <= 1'b0;
      end
      if (ack_en) ack_got <= 1'b1;
      if (buf_wr_en & buf_wr_r) begin
        r_got <= 1'b1;
        r_err <= buf_wr_err;
      end
      if ((buf_wr_en & ~buf_wr_r) | evb_wr_en) begin
        udat_got  <= 1'b1;
        udat_open <= 1'b0;
      end
      if (buf_release) buf_busy <= 1'b0;
      if (dout_acc & ~stash) ack_open <= 1'b1;
      if (dout_acc & stash) ack_got <= 1'b1;
      if (d4_core_en & crd_wait) begin
        crd_wait <= 1'b0;
        ack_got  <= 1'b1;
      end
      if (wr_done_en) arr_done <= 1'b1;
      if (d4_bad_en) data_bad <= 1'b1;
      if (d4_scrub_en & srd_wait) begin
        srd_wait  <= 1'b0;
        scrub_fix <= d4_scrub_fix;
      end
      if (d4_evb_en & vrd_wait) begin
        vrd_wait <= 1'b0;
        f_commit <= 1'b1;
        commit_drop <= 1'b0;
      end

      // Victim data goes to the reserved eviction-buffer entry
      if (run & vic_pend & evb_have & snp_complete) begin
        vic_pend <= 1'b0;
        if (snp_data) begin
          f_commit <= 1'b1;
          commit_drop <= 1'b0;
        end else if (vic_dirty) begin
          f_vrd <= 1'b1;
        end else begin
          f_commit <= 1'b1;
          commit_drop <= 1'b1;
        end
      end

      // Fill line to the array and the requester
      if (run & is_fill & r_got & vic_clear & ~buf_issued) begin
        f_buf <= 1'b1;
        buf_issued <= 1'b1;
        buf_to_arr <= ~r_err;
        buf_to_dout <= 1'b1;
      end

      // Write-back data to the array
      if (run & (act == ACT_WB_GO) & udat_got & ~buf_issued) begin
        f_buf <= 1'b1;
        buf_issued <= 1'b1;
        buf_to_arr <= 1'b1;
        buf_to_dout <= 1'b0;
      end

      // Device read miss: memory line straight to the device
      if (run & (act == ACT_DEV_RD) & ~own & r_got & ~buf_issued) begin
        f_buf <= 1'b1;
        buf_issued <= 1'b1;
        buf_to_arr <= 1'b0;
        buf_to_dout <= 1'b1;
      end

      // Stash line operations
      if (gnt_sdat) f_sdat <= 1'b0;
      if (gnt_stc) f_stc <= 1'b0;
      if (run & (act == ACT_DEV_MEM)) begin
        case (ss_step)
          SS_WAIT:
          if (evb_have) begin
            f_sdat <= 1'b1;
            sdat_to_evb <= 1'b1;
            ss_step <= SS_EVB;
          end
          SS_EVB:
          if (sdat_evb_en) begin
            f_commit <= 1'b1;
            commit_drop <= 1'b0;
            ss_step <= SS_ANSWER;
          end
          SS_ANSWER:
          if (~f_commit) begin
            f_stc <= 1'b1;
            stc_resp <= STC_OKAY;
            ss_step <= SS_END;
          end
          default: ss_step <= SS_END;
        endcase
      end
      if (run & stash_wr) begin
        case (ss_step)
          // Wait for the snoops, the victim and, for a partial miss, memory
          SS_WAIT:
          if (snp_complete & vic_done & ((act == ACT_STASH_HIT) | full | r_got)) begin
            if ((act == ACT_STASH_FILL) & ~full & r_err) begin
              st_fail <= 1'b1;
              ss_step <= SS_FAIL;
            end else if ((act == ACT_STASH_FILL) ? ~full : (snp_data & ~full)) begin
              f_buf <= 1'b1;
              buf_issued <= 1'b1;
              buf_to_arr <= 1'b1;
              buf_to_dout <= 1'b0;
              ss_step <= SS_CORE;
            end else begin
              f_sdat <= 1'b1;
              sdat_to_evb <= 1'b0;
              ss_step <= SS_MERGE;
            end
          end
          SS_CORE:
          if (buf_quiet & arr_done) begin
            f_sdat <= 1'b1;
            sdat_to_evb <= 1'b0;
            ss_step <= SS_MERGE;
          end
          SS_MERGE:
          if (mrg_done_en & snp_quiet & vic_quiet) begin
            f_stc   <= 1'b1;
            ss_step <= SS_END;
          end else if (mrg_done_en) begin
            ss_step <= SS_ANSWER;
          end
          SS_ANSWER:
          if (snp_quiet & vic_quiet) begin
            f_stc   <= 1'b1;
            ss_step <= SS_END;
          end

          // The merge read failed: send the device bytes to memory alone
          SS_FAIL:
          if (vic_quiet) begin
            f_ealloc <= 1'b1;
            evb_have <= 1'b0;
            ss_step  <= SS_EALLOC;
          end
          SS_EALLOC:
          if (evb_have) begin
            f_sdat <= 1'b1;
            sdat_to_evb <= 1'b1;
            ss_step <= SS_EVB;
          end
          SS_EVB:
          if (sdat_evb_en) begin
            f_commit <= 1'b1;
            commit_drop <= 1'b0;
            ss_step <= SS_BRESP;
          end
          SS_BRESP:
          if (~f_commit & evb_free_valid & (evb_free_idx == evb_idx)) begin
            f_stc <= 1'b1;
            stc_resp <= evb_free_err ? STC_SLVERR : STC_OKAY;
            ss_step <= SS_END;
          end
          default: ss_step <= SS_END;
        endcase
      end

      // Snooped hit: store dirty data, then answer
      if (run & (is_snoop | dev_rd_hit)) begin
        case (hs_step)
          HS_SNOOP:
          if (snp_complete) begin
            if (snp_data) begin
              f_buf <= 1'b1;
              buf_issued <= 1'b1;
              buf_to_arr <= 1'b1;
              buf_to_dout <= 1'b0;
              hs_step <= HS_WRITE;
            end else begin
              hs_step <= HS_ANSWER;
            end
          end
          HS_WRITE: if (buf_quiet & arr_done) hs_step <= HS_ANSWER;
          HS_ANSWER: begin
            if (upgrade_comp) begin
              f_drsp  <= 1'b1;
              drsp_op <= DRSP_COMP;
              f_rbrel <= 1'b1;
            end else begin
              f_crd <= 1'b1;
            end
            hs_step <= HS_ACK;
          end
          default:  hs_step <= HS_ACK;
        endcase
      end

      // Clean: store returned data in the array, then copy the line to the
      // eviction buffer when it was dirty
      if (run & (act == ACT_MNT_CLEAN) & ~ms_done) begin
        case (ms_step)
          MS_SNOOP:
          if (snp_complete) begin
            if (snp_data) begin
              f_buf <= 1'b1;
              buf_issued <= 1'b1;
              buf_to_arr <= 1'b1;
              buf_to_dout <= 1'b0;
              ms_step <= MS_WRITE;
            end else begin
              ms_step <= MS_EVICT;
            end
          end
          MS_WRITE: if (buf_quiet & arr_done) ms_step <= MS_EVICT;
          MS_EVICT: begin
            if (vic_dirty | snp_data) begin
              f_ealloc <= 1'b1;
              ms_step  <= MS_READ;
            end else begin
              ms_done <= 1'b1;
            end
          end
          default:
          if (evb_have & ~f_ealloc) begin
            f_vrd   <= 1'b1;
            ms_done <= 1'b1;
          end
        endcase
      end

      // Finish write once the flow is complete
      if (run & flow_done & needs_fin & ~tag_done & ~f_tag & ~gnt_tag) f_tag <= 1'b1;
    end
  end

endmodule

// Transaction tracker entry

module kl_trk_entry #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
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
    res_vic_chain,
    start_ack_open,
    start_drsp,
    start_drsp_op,
    start_snp,
    start_hit_snp,
    start_snp_mask,
    start_backinv,
    start_udat_open,
    start_udat_evb,
    start_mem_rd,
    start_mem_partial,
    start_mem_wr,
    start_ealloc,
    start_vic_pend,
    start_srd,
    start_merge_full,
    start_merge_vic,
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
    d4_core_en,
    mrg_done_en,
    mrg_wrote,
    mrg_refetch,
    sdat_evb_en,
    at_in_en,
    at_in_bad,
    gnt_aerr,
    ans_done_en,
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
    pred,
    vic_gone,
    reent_ready,
    evb_waiting,
    way_waiting,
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
  input wire res_vic_chain;

  // Flow start, decoded once for every tracker
  input wire start_ack_open;
  input wire start_drsp;
  input wire [DRSP_OP_W-1:0] start_drsp_op;
  input wire start_snp;
  input wire start_hit_snp;
  input wire [NUM_CORES-1:0] start_snp_mask;
  input wire start_backinv;
  input wire start_udat_open;
  input wire start_udat_evb;
  input wire start_mem_rd;
  input wire start_mem_partial;
  input wire start_mem_wr;
  input wire start_ealloc;
  input wire start_vic_pend;
  input wire start_srd;
  input wire start_merge_full;
  input wire start_merge_vic;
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

  // Stash line operations
  input wire d4_core_en;
  input wire mrg_done_en;
  input wire mrg_wrote;
  input wire mrg_refetch;
  input wire sdat_evb_en;
  input wire gnt_sdat;
  input wire gnt_stc;
  input wire evb_free_err;

  // Atomic operand and answer
  input wire at_in_en;
  input wire at_in_bad;
  input wire gnt_aerr;
  input wire ans_done_en;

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
  output reg [TRK_W-1:0] pred;
  output wire vic_gone;
  output wire reent_ready;
  output wire evb_waiting;
  output wire way_waiting;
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

  // Atomic requests, merge dirty bit and refetch
  output wire at_op;
  output wire at_expect;
  output wire at_ready;
  output wire rq_aerr;
  output wire mrg_dirty;
  output reg reran;
  output wire inv_way;
  output wire [CLS_W-1:0] inv_cls;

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

  localparam NW_W = 3;
  localparam [NW_W-1:0] NW_BLOCK = 3'd4;

  reg [TS_W-1:0] state;
  reg [TS_W-1:0] state_step;
  reg run;
  reg active_q;
  reg [WK_W-1:0] wait_kind;
  reg vic_wait;
  reg wait_new;
  reg [EVB_W-1:0] wait_evb;
  reg [NW_W-1:0] nw_count;

  reg [ACT_W-1:0] act;
  reg own;
  reg [TE_DATA_W-1:0] entry;
  reg vic_dirty;
  reg vic_evb;
  reg full;

  wire finished;
  wire restart;

  assign set = line[SLICE_BITS+:SET_W];
  assign active = active_q;
  assign own_valid = active & own;
  assign reent_ready = state == TS_REENT;
  assign evb_waiting = (state == TS_WAIT) & (wait_kind == WK_EVB);
  assign way_waiting = (state == TS_WAIT) & (wait_kind == WK_WAY);
  assign block_want = (nw_count >= NW_BLOCK) & (state != TS_RUN) & (state != TS_DONE) & active;
  assign rq_retire = state == TS_DONE;

  // Wake-up of a waiting tracker. One chained for its predecessor's victim
  // line also wakes when that victim has left its way. The predecessor's
  // release flag is registered by its pool, so it is not read in the first
  // cycle after the predecessor changes.
  reg wake;
  always @* begin
    case (wait_kind)
      WK_CHAIN:
      wake = (retire_valid & (retire_idx == pred)) | (vic_wait & ~wait_new & pred_vic_gone);
      WK_EVB: wake = evb_free_valid & (evb_free_idx == wait_evb);
      default: wake = retire_valid & retire_own & (retire_set == set);
    endcase
  end

  // Request record. The offered tracker of a pool is idle, so it takes the
  // request of every cycle and keeps the one of the cycle that allocates it.
  // The allocation strobe arrives late and then only starts the lookup state.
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
    end else if (offer) begin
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
      vic_line <= {LINE_W{1'b0}};
      vic_dirty <= 1'b0;
      vic_evb <= 1'b0;
      pred <= {TRK_W{1'b0}};
      wait_evb <= {EVB_W{1'b0}};
    end else if (res_en) begin
      act <= res_act;
      own_way <= res_way;
      entry <= res_entry;
      vic_line <= res_vic_line;
      vic_dirty <= res_vic_dirty;
      vic_evb <= res_vic_valid & res_vic_evb;
      pred <= res_pred;
      wait_evb <= res_evb;
    end else if (rechain) begin
      pred <= rechain_pred;
    end
  end

  // Next lookup state of an allocated tracker
  always @* begin
    state_step = state;
    if (retiring) begin
      state_step = TS_IDLE;
    end else if (reent_take) begin
      state_step = TS_LOOKUP;
    end else if (res_en) begin
      case (res_kind)
        RES_CHAIN, RES_EVB_WAIT, RES_NO_WAY: state_step = res_now ? TS_REENT : TS_WAIT;
        RES_REPLAY: state_step = TS_REENT;
        default: state_step = TS_RUN;
      endcase
    end else if (rechain) begin
      state_step = TS_WAIT;
    end else if ((state == TS_WAIT) & wake) begin
      state_step = TS_REENT;
    end else if (restart) begin
      state_step = TS_REENT;
    end else if (run & finished) begin
      state_step = TS_DONE;
    end
  end

  // Lookup state, with the run and active flags decoded ahead. Allocation
  // only meets an idle tracker, whose step stays idle, so its strobe, the
  // latest input, selects last and never reaches the run flag.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= TS_IDLE;
      run <= 1'b0;
      active_q <= 1'b0;
    end else begin
      state <= alloc_en ? TS_LOOKUP : state_step;
      run <= state_step == TS_RUN;
      active_q <= alloc_en | (state_step != TS_IDLE);
    end
  end

  // Wait kind, attempts and flags. An idle tracker holds the values that an
  // allocation starts from, so the allocation strobe reaches none of them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_kind <= WK_CHAIN;
      nw_count <= {NW_W{1'b0}};
      fresh <= 1'b0;
      replay <= 1'b0;
      own <= 1'b0;
    end else if (~active) begin
      nw_count <= {NW_W{1'b0}};
      fresh <= 1'b1;
      replay <= 1'b0;
      own <= 1'b0;
    end else if (retiring) begin
      own <= 1'b0;
      replay <= 1'b0;
    end else if (reent_take) begin
      fresh  <= 1'b0;
      replay <= 1'b0;
    end else if (res_en) begin
      case (res_kind)
        RES_CHAIN: wait_kind <= WK_CHAIN;
        RES_EVB_WAIT: wait_kind <= WK_EVB;
        RES_NO_WAY: begin
          wait_kind <= WK_WAY;
          if (nw_count < NW_BLOCK) nw_count <= nw_count + 1'b1;
        end
        RES_REPLAY: replay <= 1'b1;
        default: begin
          nw_count <= {NW_W{1'b0}};
          own <= (res_kind == RES_HIT) | (res_kind == RES_MISS) | (res_kind == RES_MNT);
        end
      endcase
    end else if (rechain) begin
      wait_kind <= WK_CHAIN;
    end else if (restart) begin
      own <= 1'b0;
    end
  end

  // Note a wait for the predecessor's victim line. A tracker held back from
  // re-entry for a victim waits for that victim alone, except one that waits
  // for a way. That one waits for the evicting tracker to retire, because
  // the retirement is also the wake-up in its set that it still needs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_wait <= 1'b0;
      wait_new <= 1'b0;
    end else begin
      wait_new <= res_en | rechain;
      if (res_en) vic_wait <= (res_kind == RES_CHAIN) & res_vic_chain;
      else if (rechain) vic_wait <= ~way_waiting;
    end
  end

  // Note the re-run as a miss, which happens at most once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reran <= 1'b0;
    end else if (~active) begin
      reran <= 1'b0;
    end else if (restart) begin
      reran <= 1'b1;
    end
  end

  // Flow of the action
  kl_trk_flow #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_flow (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .run(run),
      .retiring(retiring),
      .res_en(res_en),
      .res_act(res_act),
      .res_data_op(res_data_op),
      .res_vic_evb(res_vic_valid & res_vic_evb),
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
      .start_merge_vic(start_merge_vic),
      .act(act),
      .own(own),
      .entry(entry),
      .line(line),
      .vic_line(vic_line),
      .op(op),
      .src(src),
      .cls(cls),
      .core(core),
      .full(full),
      .vic_dirty(vic_dirty),
      .vic_evb(vic_evb),
      .evb_free_valid(evb_free_valid),
      .evb_free_idx(evb_free_idx),
      .evb_free_err(evb_free_err),
      .gnt_drsp(gnt_drsp),
      .gnt_snp(gnt_snp),
      .gnt_mem(gnt_mem),
      .gnt_ealloc(gnt_ealloc),
      .ealloc_idx(ealloc_idx),
      .gnt_commit(gnt_commit),
      .gnt_dat_rd(gnt_dat_rd),
      .gnt_buf(gnt_buf),
      .gnt_tag(gnt_tag),
      .gnt_rbrel(gnt_rbrel),
      .gnt_sdat(gnt_sdat),
      .gnt_stc(gnt_stc),
      .snp_done_en(snp_done_en),
      .snp_done_data(snp_done_data),
      .snp_done_keep(snp_done_keep),
      .ack_en(ack_en),
      .buf_wr_en(buf_wr_en),
      .buf_wr_r(buf_wr_r),
      .buf_wr_fwd(buf_wr_fwd),
      .buf_wr_arr(buf_wr_arr),
      .buf_wr_err(buf_wr_err),
      .evb_wr_en(evb_wr_en),
      .wq_take_en(wq_take_en),
      .buf_release(buf_release),
      .dout_acc(dout_acc),
      .wr_done_en(wr_done_en),
      .d4_evb_en(d4_evb_en),
      .d4_bad_en(d4_bad_en),
      .d4_core_en(d4_core_en),
      .d4_scrub_en(d4_scrub_en),
      .d4_scrub_fix(d4_scrub_fix),
      .mrg_done_en(mrg_done_en),
      .mrg_wrote(mrg_wrote),
      .mrg_refetch(mrg_refetch & ~reran),
      .mrg_stuck(mrg_refetch & reran),
      .sdat_evb_en(sdat_evb_en),
      .at_in_en(at_in_en),
      .at_in_bad(at_in_bad),
      .gnt_aerr(gnt_aerr),
      .ans_done_en(ans_done_en),
      .finished(finished),
      .restart(restart),
      .inv_way(inv_way),
      .rq_drsp(rq_drsp),
      .drsp_op(drsp_op),
      .rq_snp(rq_snp),
      .snp_op(snp_op),
      .snp_line(snp_line),
      .snp_mask(snp_mask),
      .snp_backinv(snp_backinv),
      .rq_mem(rq_mem),
      .mem_rd(mem_rd),
      .mem_wr(mem_wr),
      .vic_gone(vic_gone),
      .rq_ealloc(rq_ealloc),
      .rq_commit(rq_commit),
      .commit_drop(commit_drop),
      .evb_idx(evb_idx),
      .rq_dat_rd(rq_dat_rd),
      .dat_rd_evb(dat_rd_evb),
      .dat_rd_scrub(dat_rd_scrub),
      .data_op(data_op),
      .rq_buf(rq_buf),
      .buf_to_arr(buf_to_arr),
      .buf_to_dout(buf_to_dout),
      .r_err(r_err),
      .fwd_ok(fwd_ok),
      .arr_ok(arr_ok),
      .rq_tag(rq_tag),
      .fin_entry(fin_entry),
      .rq_rbrel(rq_rbrel),
      .udat_expect(udat_expect),
      .udat_mask(udat_mask),
      .udat_evb(udat_evb),
      .udat_arr(udat_arr),
      .ack_expect(ack_expect),
      .evb_line(evb_line),
      .rq_sdat(rq_sdat),
      .sdat_to_evb(sdat_to_evb),
      .rq_stc(rq_stc),
      .stc_resp(stc_resp),
      .at_op(at_op),
      .at_expect(at_expect),
      .at_ready(at_ready),
      .rq_aerr(rq_aerr),
      .mrg_dirty(mrg_dirty),
      .inv_cls(inv_cls)
  );

endmodule

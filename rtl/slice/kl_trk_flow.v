// Tracker flow progress

module kl_trk_flow #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    active,
    run,
    retiring,
    res_en,
    res_act,
    res_data_op,
    res_vic_evb,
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
    act,
    own,
    entry,
    line,
    vic_line,
    op,
    src,
    cls,
    core,
    full,
    vic_dirty,
    vic_evb,
    evb_free_valid,
    evb_free_idx,
    evb_free_err,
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
    gnt_sdat,
    gnt_stc,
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
    d4_scrub_en,
    d4_scrub_fix,
    mrg_done_en,
    mrg_wrote,
    mrg_refetch,
    mrg_stuck,
    sdat_evb_en,
    at_in_en,
    at_in_bad,
    gnt_aerr,
    ans_done_en,
    finished,
    restart,
    inv_way,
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
    vic_gone,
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
    inv_cls
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  // Tracker state
  input wire active;
  input wire run;
  input wire retiring;

  // Lookup result
  input wire res_en;
  input wire [ACT_W-1:0] res_act;
  input wire [DDAT_OP_W-1:0] res_data_op;
  input wire res_vic_evb;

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

  // Request and result record
  input wire [ACT_W-1:0] act;
  input wire own;
  input wire [TE_DATA_W-1:0] entry;
  input wire [LINE_W-1:0] line;
  input wire [LINE_W-1:0] vic_line;
  input wire [OP_W-1:0] op;
  input wire [SRC_W-1:0] src;
  input wire [CLS_W-1:0] cls;
  input wire [CORE_W-1:0] core;
  input wire full;
  input wire vic_dirty;
  input wire vic_evb;
  input wire evb_free_valid;
  input wire [EVB_W-1:0] evb_free_idx;
  input wire evb_free_err;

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
  input wire gnt_sdat;
  input wire gnt_stc;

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
  input wire d4_core_en;
  input wire d4_scrub_en;
  input wire d4_scrub_fix;
  input wire mrg_done_en;
  input wire mrg_wrote;
  input wire mrg_refetch;
  input wire mrg_stuck;
  input wire sdat_evb_en;

  // Atomic operand and answer
  input wire at_in_en;
  input wire at_in_bad;
  input wire gnt_aerr;
  input wire ans_done_en;

  // Flow complete, finish write included, or run again
  output wire finished;
  output wire restart;
  output wire inv_way;

  // Requests
  output wire rq_drsp;
  output wire [DRSP_OP_W-1:0] drsp_op;
  output wire rq_snp;
  output wire [SNP_OP_W-1:0] snp_op;
  output wire [LINE_W-1:0] snp_line;
  output reg [NUM_CORES-1:0] snp_mask;
  output reg snp_backinv;
  output wire rq_mem;
  output reg mem_rd;
  output reg mem_wr;
  output reg vic_gone;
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
  output wire fwd_ok;
  output wire arr_ok;
  output wire rq_tag;
  output wire [TE_DATA_W-1:0] fin_entry;
  output wire rq_rbrel;

  // Expected messages
  output wire udat_expect;
  output reg [NUM_CORES-1:0] udat_mask;
  output reg udat_evb;
  output wire udat_arr;
  output wire ack_expect;

  // Stash requests
  output wire [LINE_W-1:0] evb_line;
  output wire rq_sdat;
  output wire sdat_to_evb;
  output wire rq_stc;
  output wire [1:0] stc_resp;

  // Atomic requests, merge dirty bit and the class of a refetched line
  output wire at_op;
  output wire at_expect;
  output wire at_ready;
  output wire rq_aerr;
  output wire mrg_dirty;
  output wire [CLS_W-1:0] inv_cls;

  reg [DDAT_OP_W-1:0] res_op;
  reg [DRSP_OP_W-1:0] res_drsp_op;
  reg st_refetch;
  reg dropped;
  wire rq_go;
  wire at_buf_arr_go;
  wire f_amrg;
  wire at_final;
  wire at_end;
  wire at_wrote;
  wire at_refetch;
  wire buf_arr_go;
  wire commit_go;
  wire ealloc_go;
  wire comp_go;
  wire crd_go;
  wire vrd_go;
  wire hs_ack;
  wire ss_end;
  wire ms_done;
  wire f_sdat;
  wire f_stc;
  wire st_fail;
  reg f_drsp;
  reg f_snp;
  reg snp_wait;
  reg snp_data;
  reg [NUM_CORES-1:0] snp_keep;
  reg f_mem;
  reg r_got;
  reg fwd_sent;
  reg arr_sent;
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
  reg crd_wait;

  // Field views
  wire [NUM_CORES-1:0] core_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << core;
  wire [NUM_CORES-1:0] entry_cv = entry[TE_CV_LSB+:NUM_CORES];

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
  wire mem_quiet = ~f_mem;
  wire is_mnt = (act == ACT_MNT_CLEAN) | (act == ACT_MNT_INV) | (act == ACT_MNT_FLUSH);
  wire at_act = (act == ACT_AT_HIT) | (act == ACT_AT_FILL);
  wire fill_way = is_fill | (act == ACT_AT_FILL) | (act == ACT_STASH_FILL);
  wire snp_evict = snp_backinv | (act == ACT_MNT_FLUSH);

  // Steps of snooped hits, device writes and cleans
  kl_trk_step #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .run(run),
      .retiring(retiring),
      .restart(restart),
      .res_en(res_en),
      .res_vic_evb(res_vic_evb),
      .start_merge_full(start_merge_full),
      .start_merge_vic(start_merge_vic),
      .act(act),
      .own(own),
      .full(full),
      .upgrade_comp(upgrade_comp),
      .vic_dirty(vic_dirty),
      .snp_complete(snp_complete),
      .snp_quiet(snp_quiet),
      .snp_data(snp_data),
      .vic_quiet(vic_quiet),
      .vic_done(vic_done),
      .buf_quiet(buf_quiet),
      .arr_done(arr_done),
      .r_got(r_got),
      .r_err(r_err),
      .evb_have(evb_have),
      .evb_idx(evb_idx),
      .f_ealloc(f_ealloc),
      .f_commit(f_commit),
      .mem_quiet(mem_quiet),
      .evb_free_valid(evb_free_valid),
      .evb_free_idx(evb_free_idx),
      .evb_free_err(evb_free_err),
      .mrg_done_en(mrg_done_en),
      .mrg_refetch(mrg_refetch),
      .mrg_stuck(mrg_stuck),
      .sdat_evb_en(sdat_evb_en),
      .gnt_sdat(gnt_sdat),
      .gnt_stc(gnt_stc),
      .buf_arr_go(buf_arr_go),
      .commit_go(commit_go),
      .ealloc_go(ealloc_go),
      .comp_go(comp_go),
      .crd_go(crd_go),
      .vrd_go(vrd_go),
      .hs_ack(hs_ack),
      .ss_end(ss_end),
      .ms_done(ms_done),
      .f_sdat(f_sdat),
      .sdat_to_evb(sdat_to_evb),
      .f_stc(f_stc),
      .stc_resp(stc_resp),
      .st_fail(st_fail)
  );

  // Steps of an atomic
  kl_trk_at #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_at (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .run(run),
      .retiring(retiring),
      .restart(restart),
      .res_en(res_en),
      .res_act(res_act),
      .start_snp(start_hit_snp),
      .act(act),
      .op(op),
      .snp_complete(snp_complete),
      .vic_done(vic_done),
      .snp_data(snp_data),
      .r_got(r_got),
      .r_err(r_err),
      .arr_sent(arr_sent),
      .buf_quiet(buf_quiet),
      .arr_done(arr_done),
      .at_in_en(at_in_en),
      .at_in_bad(at_in_bad),
      .gnt_drsp(gnt_drsp),
      .gnt_sdat(gnt_sdat),
      .mrg_done_en(mrg_done_en),
      .mrg_wrote(mrg_wrote),
      .mrg_refetch(mrg_refetch),
      .gnt_aerr(gnt_aerr),
      .ans_done_en(ans_done_en),
      .at_op(at_op),
      .rq_go(rq_go),
      .at_expect(at_expect),
      .at_ready(at_ready),
      .f_amrg(f_amrg),
      .buf_arr_go(at_buf_arr_go),
      .rq_aerr(rq_aerr),
      .at_final(at_final),
      .at_end(at_end),
      .at_wrote(at_wrote),
      .at_refetch(at_refetch)
  );

  // The merge reads the line's dirty bit as it stands after any snoop data.
  // A fill is clean.
  assign mrg_dirty = ~fill_way & (entry[TE_DIRTY_BIT] | snp_data);
  assign inv_cls   = fill_way ? cls : entry[TE_CLS_LSB+:CLS_W];

  // Ends of a device write into the array and of an atomic, for the flow
  // and for its re-run
  wire work_quiet = buf_quiet & vic_quiet & snp_quiet;
  wire stash_end = ss_end & ~f_stc;
  wire stash_done = stash_end & work_quiet;
  wire at_done = at_end & work_quiet;

  // A merge into a clean line with an uncorrectable word writes nothing. The
  // way is then invalidated without a write-back and the request runs again.
  // The re-run waits for its finish write and its memory grant and is
  // decided from registers alone, because it clears every flow register and
  // must not follow a grant or a completion port. An atomic that refetches
  // has ended its steps, so its term takes the refetch step alone.
  wire rerun = st_refetch | at_refetch;
  wire rerun_ready = ((st_refetch & stash_wr & stash_end) | (at_refetch & at_act)) & work_quiet;
  assign restart = run & rerun_ready & tag_done & mem_quiet;

  // A re-run that again finds an uncorrectable word in the clean line runs
  // no more. The way is invalidated without a write-back all the same.
  assign inv_way = rerun | dropped | (mrg_done_en & mrg_stuck);

  // A shared read whose holder kept nothing gets the line exclusive
  wire kept_other = |(snp_keep & ~core_bit);
  assign data_op = ((act == ACT_SNP_SHARED) & ~kept_other) ? DDAT_DATA_E : res_op;

  // Count a COMP_ACK in its own cycle, so that the tracker is done one
  // cycle after the last message it is owed
  wire ack_now = ack_got | ack_en;
  wire fill_done = buf_issued & buf_quiet & (r_err | arr_done) & vic_quiet & snp_quiet;

  reg  flow_done;
  always @* begin
    case (act)
      ACT_DATA: flow_done = ack_now;
      ACT_COMP: flow_done = ~f_drsp & ack_now;
      ACT_SNP_SHARED, ACT_SNP_INV: flow_done = hs_ack & ~f_drsp & ~f_crd & ~f_rbrel & ack_now;
      ACT_FILL: flow_done = fill_done & ack_now;
      ACT_WB_GO: flow_done = buf_issued & buf_quiet & arr_done;
      ACT_WB_STALE: flow_done = ~f_drsp;
      ACT_DEV_RD:
      flow_done = own ? (hs_ack & ~f_crd & ack_now) : (buf_issued & buf_quiet & ack_now);
      ACT_DEV_MEM: flow_done = ss_end & ~f_stc & ~f_commit;
      ACT_STASH_HIT, ACT_STASH_FILL: flow_done = stash_done;
      ACT_AT_HIT, ACT_AT_FILL: flow_done = at_done;
      ACT_MNT_CLEAN: flow_done = ms_done & vic_quiet & buf_quiet;
      ACT_MNT_INV: flow_done = snp_complete;
      ACT_MNT_FLUSH: flow_done = vic_quiet & snp_complete;
      ACT_SCRUB: flow_done = ~f_srd & ~srd_wait & (~scrub_fix | arr_done);
      default: flow_done = 1'b1;
    endcase
  end

  wire needs_fin = is_fill | is_snoop | is_mnt | (act == ACT_WB_GO) |
      ((act == ACT_DATA) & data_bad) | stash_wr | dev_rd_hit | at_act;
  // An atomic counts its finish write in the cycle it is taken, so that the
  // next atomic of a hot line re-enters a cycle sooner. No flow retires
  // before its memory grant, which a whole-line stash fill with a victim
  // for the eviction buffer may still wait for at its end.
  assign finished = flow_done & (~needs_fin | tag_done | (at_act & gnt_tag)) & ~rerun & mem_quiet;

  // Issue the finish write as soon as its entry is final. It does not wait
  // for the array write or the COMP_ACK, because the tracker still holds the
  // line and its way against every lookup until it retires.
  reg fin_ready;
  always @* begin
    case (act)
      ACT_FILL: fin_ready = r_got & vic_quiet & snp_quiet;
      ACT_WB_GO: fin_ready = udat_got;
      // A dirty line that no core holds any more has its final entry
      // whatever the operation does, which takes the write off the hot line
      ACT_AT_HIT:
      fin_ready = (entry[TE_DIRTY_BIT] & snp_quiet) |
          ((at_final | (mrg_done_en & ~mrg_refetch)) & buf_quiet & snp_quiet);
      ACT_AT_FILL:
      fin_ready = (at_final | (mrg_done_en & ~mrg_refetch)) & buf_quiet & vic_quiet & snp_quiet;
      default: fin_ready = flow_done;
    endcase
  end

  // Requests
  assign rq_drsp = (run & f_drsp) | rq_go;
  assign drsp_op = at_op ? DRSP_AT_GO : res_drsp_op;
  assign rq_snp = run & f_snp & (~snp_evict | ~vic_evb | evb_have);
  assign snp_op = (snp_backinv | (act == ACT_SNP_INV) | (act == ACT_STASH_HIT) |
      (act == ACT_MNT_INV) | (act == ACT_MNT_FLUSH) | (act == ACT_AT_HIT)) ? SNP_INV : SNP_SHARED;
  assign snp_line = snp_backinv ? vic_line : line;
  assign rq_mem = run & f_mem;
  // A device write that goes to memory reserves its eviction-buffer entry
  // only after its grant, so that a held stash class keeps no entry that
  // another class's victims need
  assign rq_ealloc = run & f_ealloc & ~((act == ACT_DEV_MEM) & f_mem);
  assign rq_commit = run & f_commit;
  assign rq_dat_rd = run & (f_vrd | f_crd | f_srd);
  assign dat_rd_evb = f_vrd;
  assign dat_rd_scrub = f_srd & ~f_vrd;
  assign rq_buf = run & f_buf;
  assign rq_tag = run & f_tag;
  assign rq_rbrel = run & f_rbrel;
  assign udat_expect = active & udat_open & ~udat_got;
  assign udat_arr = act == ACT_WB_GO;

  // A memory line for the requester can go to data out as it arrives
  assign fwd_ok = run & ~r_got & (is_fill | ((act == ACT_DEV_RD) & ~own));
  assign arr_ok = run & ~r_got & (is_fill | (act == ACT_AT_FILL)) & vic_clear;
  wire line_out = dout_acc | (buf_wr_en & buf_wr_r & buf_wr_fwd);
  assign ack_expect = active & ack_open & ~ack_got;
  assign evb_line = ((act == ACT_DEV_MEM) | st_fail) ? line : vic_line;
  assign rq_sdat = run & (f_sdat | f_amrg);
  assign rq_stc = run & f_stc;

  // Finish write
  kl_trk_fin #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fin (
      .act(act),
      .entry(entry),
      .line_tag(line[SLICE_BITS+SET_W+:TAG_W]),
      .cls(cls),
      .core(core),
      .stash(stash),
      .r_err(r_err),
      .snp_data(snp_data),
      .snp_keep(snp_keep),
      .snp_mask(snp_mask),
      .st_fail(st_fail),
      .data_bad(data_bad),
      .at_wrote(at_wrote),
      .refetch(inv_way),
      .fin_entry(fin_entry)
  );

  // Data opcode chosen at P4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_op <= {DDAT_OP_W{1'b0}};
    end else if (res_en) begin
      res_op <= res_data_op;
    end
  end

  // Note a refetch of a device line merge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_refetch <= 1'b0;
    end else if (~active | retiring | restart) begin
      st_refetch <= 1'b0;
    end else if (mrg_done_en & mrg_refetch & stash_wr) begin
      st_refetch <= 1'b1;
    end
  end

  // Note a second uncorrectable word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped <= 1'b0;
    end else if (~active | retiring | restart) begin
      dropped <= 1'b0;
    end else if (mrg_done_en & mrg_stuck) begin
      dropped <= 1'b1;
    end
  end

  // Release the victim line once the victim has left its way: every
  // back-invalidation answered and its data committed to the eviction
  // buffer or its entry dropped. The flag stays set through a re-run,
  // whose lookup clears it with the new victim.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_gone <= 1'b0;
    end else if (~active | retiring | res_en) begin
      vic_gone <= 1'b0;
    end else if (run & fill_way & vic_quiet & snp_quiet) begin
      vic_gone <= 1'b1;
    end
  end

  // Flow progress
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_drsp <= 1'b0;
      res_drsp_op <= DRSP_COMP;
      f_snp <= 1'b0;
      snp_mask <= {NUM_CORES{1'b0}};
      snp_backinv <= 1'b0;
      snp_wait <= 1'b0;
      snp_data <= 1'b0;
      snp_keep <= {NUM_CORES{1'b0}};
      f_mem <= 1'b0;
      mem_rd <= 1'b0;
      mem_wr <= 1'b0;
      r_got <= 1'b0;
      fwd_sent <= 1'b0;
      arr_sent <= 1'b0;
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
      crd_wait <= 1'b0;
    end else if (~active | retiring | restart) begin
      f_drsp <= 1'b0;
      f_snp <= 1'b0;
      snp_backinv <= 1'b0;
      snp_wait <= 1'b0;
      snp_data <= 1'b0;
      f_mem <= 1'b0;
      r_got <= 1'b0;
      fwd_sent <= 1'b0;
      arr_sent <= 1'b0;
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
      crd_wait <= 1'b0;
    end else if (res_en) begin
      // Start the flow chosen at P4
      ack_open <= start_ack_open;
      f_drsp <= start_drsp;
      res_drsp_op <= start_drsp_op;
      f_snp <= start_snp;
      snp_mask <= start_snp_mask;
      snp_backinv <= start_backinv;
      udat_open <= start_udat_open;
      udat_mask <= start_snp_mask;
      udat_evb <= start_udat_evb;
      // Ask for memory once the result has named the work and the victim
      f_mem <= start_mem_rd | (start_mem_partial & ~full) | start_mem_wr;
      mem_rd <= start_mem_rd | (start_mem_partial & ~full);
      mem_wr <= start_mem_wr;
      f_ealloc <= start_ealloc;
      vic_pend <= start_vic_pend;
      f_srd <= start_srd;
    end else begin
      // Outgoing messages
      if (gnt_drsp & ~at_op) begin
        f_drsp <= 1'b0;
        if (res_drsp_op == DRSP_COMP) ack_open <= 1'b1;
        if (res_drsp_op == DRSP_WB_GO) begin
          udat_open <= 1'b1;
          udat_mask <= core_bit;
          udat_evb  <= 1'b0;
        end
      end
      if (gnt_snp) begin
        f_snp <= 1'b0;
        snp_wait <= 1'b1;
      end
      if (gnt_mem) f_mem <= 1'b0;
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
        fwd_sent <= buf_wr_fwd;
        arr_sent <= buf_wr_arr;
        r_err <= buf_wr_err;
      end
      if ((buf_wr_en & ~buf_wr_r) | evb_wr_en | wq_take_en) begin
        udat_got  <= 1'b1;
        udat_open <= 1'b0;
      end
      if (wq_take_en) buf_issued <= 1'b1;
      if (buf_release) buf_busy <= 1'b0;
      if (line_out & ~stash) ack_open <= 1'b1;
      if (line_out & stash) ack_got <= 1'b1;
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

      // Fill line from the buffer to the array and the requester, where it
      // did not go to them as it arrived
      if (run & is_fill & r_got & vic_clear & ~buf_issued) begin
        f_buf <= (~r_err & ~arr_sent) | ~fwd_sent;
        buf_issued <= 1'b1;
        buf_to_arr <= ~r_err & ~arr_sent;
        buf_to_dout <= ~fwd_sent;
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
        f_buf <= ~fwd_sent;
        buf_issued <= 1'b1;
        buf_to_arr <= 1'b0;
        buf_to_dout <= 1'b1;
      end

      // Requests raised by the step machines
      if (buf_arr_go | at_buf_arr_go) begin
        f_buf <= 1'b1;
        buf_issued <= 1'b1;
        buf_to_arr <= 1'b1;
        buf_to_dout <= 1'b0;
      end
      if (commit_go) begin
        f_commit <= 1'b1;
        commit_drop <= 1'b0;
      end
      if (ealloc_go) begin
        f_ealloc <= 1'b1;
        evb_have <= 1'b0;
      end
      if (comp_go) begin
        f_drsp <= 1'b1;
        res_drsp_op <= DRSP_COMP;
        f_rbrel <= 1'b1;
      end
      if (crd_go) f_crd <= 1'b1;
      if (vrd_go) f_vrd <= 1'b1;

      // Finish write once its entry is final
      if (run & fin_ready & needs_fin & ~tag_done & ~f_tag & ~gnt_tag) f_tag <= 1'b1;
    end
  end

endmodule

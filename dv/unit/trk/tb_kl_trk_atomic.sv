// Tracker atomic flows

module tb_kl_trk_atomic;

  import kl_trk_tb_pkg::*;

  logic clk = 0;
  always #1 clk = ~clk;

  kl_trk_tb_if #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) tif (
      .clk(clk)
  );

  logic slice_stc_valid;
  logic [STC_W-1:0] slice_stc_flit;
  logic trk_mrg_valid;
  logic [SET_W-1:0] trk_mrg_set;
  logic [WAY_W-1:0] trk_mrg_way;
  logic [TRK_W-1:0] trk_mrg_trk;
  logic trk_mrg_full;
  logic [LINE_BYTES-1:0] trk_mrg_strb;
  logic [LINE_BITS-1:0] trk_mrg_data;
  logic dat_mrg_ready;
  logic dat_mrg_done_valid;
  logic [TRK_W-1:0] dat_mrg_done_trk;
  logic trk_mrg_atomic;
  logic [AT_W-1:0] trk_mrg_at;
  logic trk_mrg_dirty;
  logic dat_mrg_done_wrote;
  logic dat_mrg_done_refetch;
  logic dat_mrg_done_at_err;
  logic [AT_OPND_W-1:0] dat_mrg_done_old;
  logic trk_at_valid;
  logic [DTAG_W-1:0] trk_at_tag;
  logic [AT_OPND_W-1:0] trk_at_old;
  logic trk_at_err;
  logic dout_at_ready;
  logic trk_atom_done;
  logic trk_atom_err;
  logic [LINE_BYTES-1:0] trk_evb_wr_strb;

  // The stash port stays idle
  kl_trk_tb_dut u_dut (
      .clk                 (clk),
      .tif                 (tif),
      .stq_adm_handle      ('0),
      .stq_adm_full        (1'b0),
      .stq_adm_strb        ('0),
      .stq_adm_data        ('0),
      .slice_stc_valid     (slice_stc_valid),
      .slice_stc_flit      (slice_stc_flit),
      .trk_mrg_valid       (trk_mrg_valid),
      .trk_mrg_set         (trk_mrg_set),
      .trk_mrg_way         (trk_mrg_way),
      .trk_mrg_trk         (trk_mrg_trk),
      .trk_mrg_full        (trk_mrg_full),
      .trk_mrg_strb        (trk_mrg_strb),
      .trk_mrg_data        (trk_mrg_data),
      .dat_mrg_ready       (dat_mrg_ready),
      .dat_mrg_done_valid  (dat_mrg_done_valid),
      .dat_mrg_done_trk    (dat_mrg_done_trk),
      .trk_mrg_atomic      (trk_mrg_atomic),
      .trk_mrg_at          (trk_mrg_at),
      .trk_mrg_dirty       (trk_mrg_dirty),
      .dat_mrg_done_wrote  (dat_mrg_done_wrote),
      .dat_mrg_done_refetch(dat_mrg_done_refetch),
      .dat_mrg_done_at_err (dat_mrg_done_at_err),
      .dat_mrg_done_old    (dat_mrg_done_old),
      .trk_at_valid        (trk_at_valid),
      .trk_at_tag          (trk_at_tag),
      .trk_at_old          (trk_at_old),
      .trk_at_err          (trk_at_err),
      .dout_at_ready       (dout_at_ready),
      .trk_atom_done       (trk_atom_done),
      .trk_atom_err        (trk_atom_err),
      .trk_evb_wr_strb     (trk_evb_wr_strb),
      .evb_free_err        (1'b0)
  );

  // Merge outcomes of the data array
  localparam int MO_WROTE = 0;
  localparam int MO_KEPT = 1;
  localparam int MO_TARGET_UE = 2;
  localparam int MO_REFETCH = 3;

  // One atomic and what it finds in the slice
  typedef struct {
    string name;
    line_t line;
    int way;
    int cls;
    int core;
    int rid;
    bit hit;
    bit dirty;
    bit [NUM_CORES-1:0] cv;
    int holder_state;
    bit vic_valid;
    line_t vic_line;
    bit vic_dirty;
    logic [AT_W-1:0] payload;
    bit bad;
    int opnd_delay;
    bit stray;
    bit mem_err;
    int outcome;
  } at_op_t;

  int errors;
  int checks;
  int cycle;

  // What the tracker did
  int trk;
  int start_cycle;
  int go_count;
  int go_cycle;
  int opnd_cycle;
  bit [NUM_CORES-1:0] snooped;
  int snoop_op[NUM_CORES];
  bit got_ar;
  int arr_writes;
  int arr_write_cycle;
  line_data_t arr_line;
  bit vic_read;
  bit evb_written;
  bit evb_committed;
  int merges;
  int merge_cycle;
  logic [AT_W-1:0] merge_at;
  bit merge_dirty;
  int answers;
  int answer_cycle;
  logic [AT_OPND_W-1:0] answer_old;
  bit answer_err;
  logic [DTAG_W-1:0] answer_tag;
  int done_pulses;
  int err_pulses;
  int tags;
  logic [TE_DATA_W-1:0] tag_entry[$];
  int err_events;
  logic [ERR_TYPE_W-1:0] err_type;
  logic [ERR_SYN_W-1:0] err_syn;
  line_t err_line;
  int occ_decs;
  bit retired;
  int retire_cycle;
  int reentries;
  int lookups;

  // Scheduled neighbour events
  int at_data_at;
  int stray_at;
  int r_at;
  int r_beat;
  int mrg_done_at;
  int wr_done_at;
  int d4_at;
  logic [DTAG_W-1:0] d4_tag;
  int evb_free_at;
  int evb_idx;
  int res_at;
  int answer_stall;
  typedef struct {
    int at;
    int core;
    logic [URSP_W-1:0] flit;
  } rsp_t;
  rsp_t rsp_q[$];
  typedef struct {
    int at;
    int core;
    line_data_t data;
  } udat_t;
  udat_t udat_q[$];
  bit udat_second;
  udat_t udat_cur;
  int state_of[NUM_CORES];
  line_data_t core_line;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic logic [TE_DATA_W-1:0] entry_of(line_t l, int st, bit dirty, bit excl, int cls,
                                                    bit [NUM_CORES-1:0] cv);
    logic [TE_DATA_W-1:0] e = '0;
    e[TE_TAG_LSB+:TAG_W] = line_tag(l);
    e[TE_STATE_LSB+:ST_W] = st;
    e[TE_DIRTY_BIT] = dirty;
    e[TE_EXCL_BIT] = excl;
    e[TE_CLS_LSB+:CLS_W] = cls;
    e[TE_CV_LSB+:NUM_CORES] = cv;
    return e;
  endfunction

  function automatic logic [AT_W-1:0] at_payload(int func, int size, int offset, logic [63:0] opnd,
                                                 logic [63:0] cmp);
    logic [AT_W-1:0] p = '0;
    p[AT_OPND_LSB+:AT_OPND_W] = opnd;
    p[AT_CMP_LSB+:AT_OPND_W] = cmp;
    p[AT_FUNC_LSB+:AT_FUNC_W] = func;
    p[AT_SIZE_LSB+:AT_SIZE_W] = size;
    p[AT_OFFSET_LSB+:AT_OFFSET_W] = offset;
    return p;
  endfunction

  task automatic reset_inputs();
    tif.quiet_inputs(1);
    dat_mrg_ready = 1;
    dat_mrg_done_valid = 0;
    dat_mrg_done_trk = '0;
    dat_mrg_done_wrote = 0;
    dat_mrg_done_refetch = 0;
    dat_mrg_done_at_err = 0;
    dat_mrg_done_old = '0;
    dout_at_ready = 0;
  endtask

  task automatic clear_record();
    go_count = 0;
    go_cycle = -1;
    opnd_cycle = -1;
    snooped = '0;
    got_ar = 0;
    arr_writes = 0;
    arr_write_cycle = -1;
    vic_read = 0;
    evb_written = 0;
    evb_committed = 0;
    merges = 0;
    merge_cycle = -1;
    answers = 0;
    answer_cycle = -1;
    done_pulses = 0;
    err_pulses = 0;
    tags = 0;
    tag_entry.delete();
    err_events = 0;
    occ_decs = 0;
    retired = 0;
    retire_cycle = -1;
    reentries = 0;
    lookups = 0;
    at_data_at = -1;
    stray_at = -1;
    r_at = -1;
    r_beat = 0;
    mrg_done_at = -1;
    wr_done_at = -1;
    d4_at = -1;
    evb_free_at = -1;
    evb_idx = -1;
    res_at = -1;
    answer_stall = 0;
    rsp_q.delete();
    udat_q.delete();
    udat_second = 0;
  endtask

  // Answer SNP_INV from the state the core holds
  function automatic void core_snoop(int c);
    rsp_t r;
    udat_t d;
    bit data = state_of[c] == CS_M;
    r.at = cycle + 2 + c;
    r.core = c;
    r.flit = '0;
    r.flit[URSP_OP_LSB] = URSP_SNP_RESP;
    r.flit[URSP_TRK_LSB+:MSG_TRK_W] = trk;
    r.flit[URSP_DATA_BIT] = data;
    rsp_q.push_back(r);
    if (data) begin
      d.at   = cycle + 4 + c;
      d.core = c;
      d.data = core_line;
      udat_q.push_back(d);
    end
    state_of[c] = CS_I;
  endfunction

  // Drive the lookup result of the atomic
  task automatic drive_result(at_op_t o, bit hit);
    tif.pipe_res_valid_p4 = 1;
    tif.pipe_res_trk_p4 = trk;
    tif.pipe_res_kind_p4 = hit ? RES_HIT : RES_MISS;
    tif.pipe_res_act_p4 = hit ? ACT_AT_HIT : ACT_AT_FILL;
    tif.pipe_res_way_p4 = o.way;
    tif.pipe_res_entry_p4 = hit ? entry_of(o.line, ST_VALID, o.dirty, 0, o.cls, o.cv) : '0;
    tif.pipe_res_data_op_p4 = DDAT_DATA_E;
    tif.pipe_res_snp_mask_p4 = hit ? o.cv : '0;
    tif.pipe_res_vic_valid_p4 = !hit && o.vic_valid;
    tif.pipe_res_vic_line_p4 = o.vic_line;
    tif.pipe_res_vic_dirty_p4 = o.vic_dirty;
    tif.pipe_res_vic_evb_p4 = !hit && o.vic_valid && o.vic_dirty;
    tif.pipe_res_vic_mask_p4 = '0;
    tif.pipe_res_vic_cls_p4 = '0;
    tif.pipe_res_pred_p4 = '0;
    tif.pipe_res_evb_p4 = '0;
    lookups++;
  endtask

  // One cycle of the neighbours: record what the units sent, then answer
  task automatic step(at_op_t o);
    @(negedge clk);
    cycle++;
    tif.pipe_res_valid_p4 = 0;
    tif.ing_reent_take = 0;
    tif.evb_alloc_idx = 6'd9;

    // AT_GO and the operand it asks for
    if (tif.slice_drsp_valid && tif.fab_drsp_ready) begin
      check(tif.slice_drsp_flit[DRSP_OP_LSB+:DRSP_OP_W] == DRSP_AT_GO, $sformatf(
            "%s: RSP down opcode %0d", o.name, tif.slice_drsp_flit[DRSP_OP_LSB+:DRSP_OP_W]));
      check(
          tif.slice_drsp_core == o.core && tif.slice_drsp_flit[DRSP_TRK_LSB+:MSG_TRK_W] == trk &&
            tif.slice_drsp_flit[DRSP_RID_LSB+:MSG_RID_W] == o.rid,
          $sformatf(
          "%s: AT_GO to core %0d for tracker %0d",
          o.name,
          tif.slice_drsp_core,
          tif.slice_drsp_flit[DRSP_TRK_LSB+:MSG_TRK_W]
          ));
      go_count++;
      go_cycle   = cycle;
      at_data_at = cycle + o.opnd_delay;
      if (o.stray) stray_at = cycle + 1;
    end

    // Snoops of the line
    if (tif.slice_snp_valid && tif.fab_snp_ready) begin
      int c = tif.slice_snp_core;
      check(tif.slice_snp_flit[SNP_LINE_LSB+:MSG_LINE_W] == o.line && !snooped[c], $sformatf(
            "%s: snoop of core %0d", o.name, c));
      snooped[c]  = 1;
      snoop_op[c] = tif.slice_snp_flit[SNP_OP_LSB];
      core_snoop(c);
    end

    // Memory, array and eviction buffer
    if (tif.trk_ar_valid && tif.axim_ar_ready) begin
      check(!got_ar && tif.trk_ar_line == o.line, $sformatf("%s: memory read", o.name));
      got_ar = 1;
      r_at   = cycle + 6;
    end
    if (tif.trk_dat_rd_valid && tif.dat_trk_rd_ready) begin
      logic [DTAG_W-1:0] tag = tif.trk_dat_rd_tag;
      check(tag[DT_KIND_LSB+:DK_W] == DK_EVB && o.vic_valid && o.vic_dirty, $sformatf(
            "%s: array read of kind %0d", o.name, tag[DT_KIND_LSB+:DK_W]));
      vic_read = 1;
      d4_tag = tag;
      d4_at = cycle + 4;
    end
    if (tif.trk_dat_wr_valid && tif.dat_trk_wr_ready) begin
      check(tif.trk_dat_wr_set == line_set(o.line) && tif.trk_dat_wr_way == o.way, $sformatf(
            "%s: array write to set %0d way %0d", o.name, tif.trk_dat_wr_set, tif.trk_dat_wr_way));
      check(!(o.vic_valid && o.vic_dirty && !vic_read), $sformatf(
            "%s: way written before its dirty victim was read", o.name));
      arr_writes++;
      arr_write_cycle = cycle;
      arr_line = tif.trk_dat_wr_data;
      wr_done_at = cycle + 3;
    end
    if (tif.trk_evb_alloc_valid && tif.evb_alloc_ready) evb_idx = tif.evb_alloc_idx;
    if (tif.trk_evb_commit_valid) begin
      evb_committed = 1;
      evb_free_at   = cycle + 8;
    end

    // The read-modify-write in the merge slot
    if (trk_mrg_valid && dat_mrg_ready) begin
      check(trk_mrg_atomic && !trk_mrg_full && trk_mrg_trk == trk && trk_mrg_set == line_set(o.line
            ) && trk_mrg_way == o.way, $sformatf(
            "%s: merge of tracker %0d into way %0d", o.name, trk_mrg_trk, trk_mrg_way));
      check(opnd_cycle >= 0 && rsp_q.size() == 0 && udat_q.size() == 0 && !udat_second, $sformatf(
            "%s: merge before the operand or the snoop answers", o.name));
      merges++;
      merge_cycle = cycle;
      merge_at = trk_mrg_at;
      merge_dirty = trk_mrg_dirty;
      mrg_done_at = cycle + 8;
    end

    if (trk_atom_done) done_pulses++;
    if (trk_atom_err) err_pulses++;

    // Finish writes, errors, occupancy, re-entries and retirement
    if (tif.trk_tag_wr_valid && tif.tag_trk_wr_ready) begin
      check(tif.trk_tag_wr_set == line_set(o.line) && tif.trk_tag_wr_way == o.way, $sformatf(
            "%s: finish write to way %0d", o.name, tif.trk_tag_wr_way));
      tags++;
      tag_entry.push_back(tif.trk_tag_wr_entry);
    end
    if (tif.trk_err_valid) begin
      err_events++;
      err_type = tif.trk_err_type;
      err_syn  = tif.trk_err_syn;
      err_line = tif.trk_err_line;
    end
    if (tif.trk_occ_dec_valid) occ_decs++;
    if (tif.trk_reent_valid && tif.trk_reent_trk == trk) begin
      tif.ing_reent_take = 1;
      reentries++;
      res_at = cycle + 4;
    end
    if (tif.trk_retire_valid && tif.trk_retire_idx == trk) begin
      check(!retired, $sformatf("%s: second retirement", o.name));
      retired = 1;
      retire_cycle = cycle;
    end

    // Answers of this cycle
    if (res_at >= 0 && res_at <= cycle) begin
      drive_result(o, 0);
      res_at = -1;
    end
    tif.fab_ursp_valid = 0;
    if (rsp_q.size() > 0 && rsp_q[0].at <= cycle) begin
      rsp_t r = rsp_q.pop_front();
      tif.fab_ursp_valid = 1;
      tif.fab_ursp_flit  = r.flit;
      tif.fab_ursp_core  = r.core;
    end
    tif.fab_udat_valid = 0;
    tif.fab_udat_flit  = '0;
    if (udat_second) begin
      tif.fab_udat_valid = 1;
      tif.fab_udat_core = udat_cur.core;
      tif.fab_udat_flit[UDAT_BEAT_BIT] = 1;
      tif.fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W] = trk;
      tif.fab_udat_flit[UDAT_DATA_LSB+:MSG_DATA_W] = udat_cur.data[BEAT_BITS+:BEAT_BITS];
      udat_second = 0;
    end else if (udat_q.size() > 0 && udat_q[0].at <= cycle) begin
      udat_cur = udat_q.pop_front();
      tif.fab_udat_valid = 1;
      tif.fab_udat_core = udat_cur.core;
      tif.fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W] = trk;
      tif.fab_udat_flit[UDAT_DATA_LSB+:MSG_DATA_W] = udat_cur.data[0+:BEAT_BITS];
      udat_second = 1;
    end else if (stray_at >= 0 && stray_at <= cycle) begin
      // AT_DATA from a core that did not send the atomic
      tif.fab_udat_valid = 1;
      tif.fab_udat_core = (o.core + 1) % NUM_CORES;
      tif.fab_udat_flit[UDAT_KIND_BIT] = UDAT_KIND_AT;
      tif.fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W] = trk;
      tif.fab_udat_flit[UDAT_DATA_LSB+:AT_W] = ~o.payload;
      stray_at = -1;
    end else if (at_data_at >= 0 && at_data_at <= cycle) begin
      tif.fab_udat_valid = 1;
      tif.fab_udat_core = o.core;
      tif.fab_udat_flit[UDAT_KIND_BIT] = UDAT_KIND_AT;
      tif.fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W] = trk;
      tif.fab_udat_flit[UDAT_DATA_LSB+:AT_W] = o.payload;
      at_data_at = -1;
      opnd_cycle = cycle;
    end
    tif.axim_r_valid = 0;
    if (r_at >= 0 && r_at <= cycle) begin
      tif.axim_r_valid = 1;
      tif.axim_r_id = trk;
      tif.axim_r_beat = r_beat;
      tif.axim_r_data = pattern(o.line, 1) >> (r_beat * BEAT_BITS);
      tif.axim_r_err = o.mem_err;
      tif.axim_r_resp = o.mem_err ? 2'b10 : 2'b00;
      if (r_beat == 1) r_at = -1;
      r_beat = 1 - r_beat;
    end
    tif.dat_wr_done_valid = 0;
    if (wr_done_at >= 0 && wr_done_at <= cycle) begin
      tif.dat_wr_done_valid = 1;
      tif.dat_wr_done_trk = trk;
      wr_done_at = -1;
    end
    tif.dat_rsp_valid_d4 = 0;
    if (d4_at >= 0 && d4_at <= cycle) begin
      tif.dat_rsp_valid_d4 = 1;
      tif.dat_rsp_tag_d4 = d4_tag;
      tif.dat_rsp_data_d4 = pattern(o.vic_line, 7);
      tif.dat_rsp_ue_d4 = 0;
      d4_at = -1;
    end
    tif.evb_free_valid = 0;
    if (evb_free_at >= 0 && evb_free_at <= cycle) begin
      tif.evb_free_valid = 1;
      tif.evb_free_idx = evb_idx;
      evb_free_at = -1;
    end
    dat_mrg_done_valid = 0;
    if (mrg_done_at >= 0 && mrg_done_at <= cycle) begin
      int outcome = (o.outcome == MO_REFETCH && reentries > 0) ? MO_WROTE : o.outcome;
      dat_mrg_done_valid = 1;
      dat_mrg_done_trk = trk;
      dat_mrg_done_wrote = outcome == MO_WROTE;
      dat_mrg_done_refetch = outcome == MO_REFETCH;
      dat_mrg_done_at_err = outcome == MO_TARGET_UE;
      dat_mrg_done_old = 64'h0123_4567_89ab_cdef ^ o.payload[63:0];
      mrg_done_at = -1;
    end

    // DATA_AT, taken at once or after a few refused cycles. Decide once the
    // answers of this cycle have settled, since a result can go straight out.
    #0.1;
    dout_at_ready = 0;
    if (trk_at_valid) begin
      if (answer_stall < o.rid % 3) begin
        answer_stall++;
      end else begin
        dout_at_ready = 1;
        answers++;
        answer_cycle = cycle;
        answer_old   = trk_at_old;
        answer_err   = trk_at_err;
        answer_tag   = trk_at_tag;
      end
    end
  endtask

  // Allocate the atomic, give its lookup result and run it to retirement
  task automatic run_at(at_op_t o);
    logic [TE_DATA_W-1:0] exp_entry;
    bit core_dirty;
    int limit;

    clear_record();
    start_cycle = cycle;
    for (int c = 0; c < NUM_CORES; c++) state_of[c] = o.cv[c] ? o.holder_state : CS_I;
    core_line = pattern(o.line, 2);

    @(negedge clk);
    cycle++;
    check(tif.trk_free_valid[POOL_GEN], $sformatf("%s: no general tracker offered", o.name));
    trk = tif.trk_free_idx[POOL_GEN*TRK_W+:TRK_W];
    tif.ing_alloc_valid = 1;
    tif.ing_alloc_trk = trk;
    tif.ing_alloc_pool = POOL_GEN;
    tif.ing_alloc_op = OP_ATOMIC;
    tif.ing_alloc_src = SRC_CORE;
    tif.ing_alloc_line = o.line;
    tif.ing_alloc_cls = o.cls;
    tif.ing_alloc_core = o.core;
    tif.ing_alloc_rid = o.rid;
    tif.ing_alloc_way = '0;
    step(o);
    tif.ing_alloc_valid = 0;
    repeat (3) step(o);
    $display("[tb] %s: tracker %0d", o.name, trk);
    drive_result(o, o.hit);
    limit = 0;
    while (!retired && limit < 3000) begin
      step(o);
      limit++;
    end
    check(retired, $sformatf("%s: tracker %0d never retired", o.name, trk));
    repeat (6) step(o);

    // AT_GO once, at once, and retirement only after the operand
    check(go_count == 1 && go_cycle - start_cycle <= 4, $sformatf(
          "%s: %0d AT_GO, the first %0d cycles after allocation",
          o.name,
          go_count,
          go_cycle - start_cycle
          ));
    check(opnd_cycle >= 0 && retire_cycle > opnd_cycle, $sformatf(
          "%s: retired at %0d, operand at %0d", o.name, retire_cycle, opnd_cycle));

    // Every holder of a hit is invalidated, the requester included
    check(snooped == (o.hit ? o.cv : '0), $sformatf(
          "%s: snooped %b, holders %b", o.name, snooped, o.hit ? o.cv : '0));
    for (int c = 0; c < NUM_CORES; c++)
      if (snooped[c])
        check(snoop_op[c] == SNP_INV, $sformatf("%s: snoop kind %0d", o.name, snoop_op[c]));
    check(got_ar == (!o.hit || o.outcome == MO_REFETCH), $sformatf(
          "%s: memory read %0b", o.name, got_ar));

    // Snoop data and fills go to the array before the read-modify-write
    core_dirty = o.hit && o.holder_state == CS_M && o.cv != 0;
    if (core_dirty || !o.hit || o.outcome == MO_REFETCH) begin
      if (!o.mem_err)
        check(arr_writes > 0 && (merges == 0 || arr_write_cycle < merge_cycle), $sformatf(
              "%s: line not in the array before the merge", o.name));
    end else begin
      check(arr_writes == 0, $sformatf("%s: array written outside the merge", o.name));
    end
    if (o.vic_valid && o.vic_dirty)
      check(evb_committed, $sformatf("%s: dirty victim not committed", o.name));

    // The merge carries the operand and the dirty bit before the operation
    if (o.bad || o.mem_err) begin
      check(merges == 0, $sformatf("%s: merge without a good operand or line", o.name));
    end else begin
      check(merges == ((o.outcome == MO_REFETCH) ? 2 : 1), $sformatf(
            "%s: %0d merges", o.name, merges));
      check(merge_at == o.payload, $sformatf("%s: merge carries another operand", o.name));
      check(merge_dirty == (o.hit && o.outcome != MO_REFETCH && (o.dirty || core_dirty)), $sformatf(
            "%s: merge dirty flag %0b", o.name, merge_dirty));
    end

    // One DATA_AT with the old value, or with the error flag and no data
    check(answers == 1, $sformatf("%s: %0d DATA_AT", o.name, answers));
    check(
        answer_tag[DT_TRK_LSB+:TRK_W] == trk && answer_tag[DT_RID_LSB+:MSG_RID_W] == o.rid &&
          answer_tag[DT_DEST_LSB+:DOUT_DEST_W] == o.core,
        $sformatf("%s: DATA_AT tag %h", o.name, answer_tag));
    if (o.bad || o.mem_err || o.outcome == MO_TARGET_UE) begin
      check(answer_err && answer_old == '0 && err_pulses == 1 && done_pulses == 0, $sformatf(
            "%s: DATA_AT err %0b old %h", o.name, answer_err, answer_old));
    end else begin
      check(
          !answer_err && answer_old == (64'h0123_4567_89ab_cdef ^ o.payload[63:0]) &&
            done_pulses == 1 && err_pulses == 0,
          $sformatf("%s: DATA_AT err %0b old %h", o.name, answer_err, answer_old));
      check(answer_cycle > merge_cycle, $sformatf("%s: DATA_AT before the merge", o.name));
    end

    // Errors logged by the tracker file
    if (o.stray || o.bad) begin
      check(err_events == 1 && err_type == ERR_PROTOCOL && err_syn[3:0] == (o.bad ? 4'd6 : 4'd4),
            $sformatf("%s: %0d errors, type %0d syndrome %h", o.name, err_events, err_type, err_syn
            ));
      if (o.bad)
        check(err_line == o.line, $sformatf("%s: bad operand logs line %h", o.name, err_line));
      else
        check(err_syn[7:4] == (o.core + 1) % NUM_CORES, $sformatf(
              "%s: stray operand logged for core %0d", o.name, err_syn[7:4]));
    end else if (o.mem_err) begin
      check(err_events == 1 && err_type == ERR_MEM_RD, $sformatf(
            "%s: memory error not logged", o.name));
    end else begin
      check(err_events == 0, $sformatf("%s: %0d errors logged", o.name, err_events));
    end

    // Finish writes: the line stays with no holder, dirty only by a write
    if (o.outcome == MO_REFETCH) begin
      check(tags == 2 && tag_entry[0] == '0 && occ_decs == 1 && reentries == 1, $sformatf(
            "%s: refetch with %0d finish writes, %0d occupancy returns, %0d re-entries",
            o.name,
            tags,
            occ_decs,
            reentries
            ));
      exp_entry = entry_of(o.line, ST_VALID, 1, 0, o.cls, '0);
    end else if (o.mem_err) begin
      exp_entry = entry_of(o.line, ST_INVALID, 0, 0, o.cls, '0);
    end else if (o.hit) begin
      exp_entry = entry_of(o.line, ST_VALID,
                           o.dirty || core_dirty || o.outcome == MO_WROTE && !o.bad, 0, o.cls, '0);
    end else begin
      exp_entry = entry_of(o.line, ST_VALID, o.outcome == MO_WROTE && !o.bad, 0, o.cls, '0);
    end
    check(tags >= 1 && tag_entry[tags-1] == exp_entry, $sformatf(
          "%s: finish entry %h, expected %h", o.name, tag_entry[tags-1], exp_entry));
  endtask

  function automatic at_op_t new_at(string name, int set, int tag, int func, int size, int offset);
    at_op_t o;
    o.name = name;
    o.line = make_line(set, tag);
    o.way = 3;
    o.cls = 2;
    o.core = 1;
    o.rid = 5 + set % 20;
    o.hit = 1;
    o.dirty = 0;
    o.cv = '0;
    o.holder_state = CS_I;
    o.vic_valid = 0;
    o.vic_line = make_line(set, tag + 40);
    o.vic_dirty = 0;
    o.payload = at_payload(func, size, offset, 64'h1111_2222_3333_4444 + set, 64'h5555 + set);
    o.bad = 0;
    o.opnd_delay = 1;
    o.stray = 0;
    o.mem_err = 0;
    o.outcome = MO_WROTE;
    return o;
  endfunction

  task automatic test_atomic();
    at_op_t o;

    o = new_at("hit no holder", 3, 1, AT_ADD, 3, 8);
    run_at(o);

    o = new_at("hit, operand after the lookup", 4, 2, AT_SET, 2, 4);
    o.opnd_delay = 30;
    o.dirty = 1;
    run_at(o);

    o = new_at("hit held S by the requester and another core", 5, 3, AT_EOR, 1, 2);
    o.cv = 4'b0011;
    o.holder_state = CS_S;
    run_at(o);

    o = new_at("hit held M by the requester", 6, 4, AT_SWAP, 0, 63);
    o.cv = 4'b0010;
    o.holder_state = CS_M;
    run_at(o);

    o = new_at("CAS that does not match a clean line", 7, 5, AT_CAS, 3, 0);
    o.outcome = MO_KEPT;
    run_at(o);

    o = new_at("miss with a clean victim", 8, 6, AT_UMAX, 2, 0);
    o.hit = 0;
    o.vic_valid = 1;
    run_at(o);

    o = new_at("miss with a dirty victim", 9, 7, AT_SMIN, 1, 6);
    o.hit = 0;
    o.vic_valid = 1;
    o.vic_dirty = 1;
    run_at(o);

    o = new_at("undefined func", 10, 8, 4'd12, 0, 0);
    o.bad = 1;
    o.cv = 4'b0100;
    o.holder_state = CS_S;
    run_at(o);

    o = new_at("misaligned offset", 11, 9, AT_ADD, 2, 6);
    o.bad = 1;
    o.hit = 0;
    run_at(o);

    o = new_at("fill error with the operand held back", 12, 10, AT_ADD, 3, 16);
    o.hit = 0;
    o.mem_err = 1;
    o.opnd_delay = 120;
    run_at(o);

    o = new_at("uncorrectable target word of a dirty line", 13, 11, AT_SMAX, 3, 24);
    o.dirty = 1;
    o.outcome = MO_TARGET_UE;
    run_at(o);

    o = new_at("stray operand from another core", 14, 12, AT_CLR, 3, 32);
    o.stray = 1;
    o.opnd_delay = 6;
    run_at(o);

    o = new_at("refetch of a clean line", 15, 13, AT_ADD, 3, 40);
    o.outcome = MO_REFETCH;
    run_at(o);
  endtask

  initial begin
    tif.rst_n = 1;
    #0.5;
    reset_inputs();
    repeat (5) @(negedge clk);
    tif.rst_n = 1;
    repeat (2) @(negedge clk);
    $display("[tb] running the atomic flows");
    test_atomic();
    $display("[tb] %0d checks", checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// Tracker directed testbench

module tb_kl_trk_directed;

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

  // Stash ports
  logic [STQ_HANDLE_W-1:0] stq_adm_handle;
  logic stq_adm_full;
  logic [LINE_BYTES-1:0] stq_adm_strb;
  logic [LINE_BITS-1:0] stq_adm_data;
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
  logic [LINE_BYTES-1:0] trk_evb_wr_strb;
  logic evb_free_err;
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

  kl_trk_tb_dut u_dut (
      .clk               (clk),
      .tif               (tif),
      .stq_adm_handle    (stq_adm_handle),
      .stq_adm_full      (stq_adm_full),
      .stq_adm_strb      (stq_adm_strb),
      .stq_adm_data      (stq_adm_data),
      .slice_stc_valid   (slice_stc_valid),
      .slice_stc_flit    (slice_stc_flit),
      .trk_mrg_valid     (trk_mrg_valid),
      .trk_mrg_set       (trk_mrg_set),
      .trk_mrg_way       (trk_mrg_way),
      .trk_mrg_trk       (trk_mrg_trk),
      .trk_mrg_full      (trk_mrg_full),
      .trk_mrg_strb      (trk_mrg_strb),
      .trk_mrg_data      (trk_mrg_data),
      .dat_mrg_ready     (dat_mrg_ready),
      .dat_mrg_done_valid(dat_mrg_done_valid),
      .dat_mrg_done_trk  (dat_mrg_done_trk),
      .trk_mrg_atomic    (trk_mrg_atomic),
      .trk_mrg_at        (trk_mrg_at),
      .trk_mrg_dirty     (trk_mrg_dirty),
      .dat_mrg_done_wrote(dat_mrg_done_wrote),
      .dat_mrg_done_refetch(dat_mrg_done_refetch),
      .dat_mrg_done_at_err(dat_mrg_done_at_err),
      .dat_mrg_done_old  (dat_mrg_done_old),
      .trk_at_valid      (trk_at_valid),
      .trk_at_tag        (trk_at_tag),
      .trk_at_old        (trk_at_old),
      .trk_at_err        (trk_at_err),
      .dout_at_ready     (dout_at_ready),
      .trk_atom_done     (trk_atom_done),
      .trk_atom_err      (trk_atom_err),
      .trk_evb_wr_strb   (trk_evb_wr_strb),
      .evb_free_err      (evb_free_err)
  );

  // One line operation of the stash port and what it finds in the slice
  typedef struct {
    string name;
    int op;
    line_t line;
    int handle;
    bit full;
    logic [LINE_BYTES-1:0] strb;
    line_data_t data;
    int cls;
    // The line in the array, if resident
    bit hit;
    int way;
    int line_cls;
    bit dirty;
    bit excl;
    bit [NUM_CORES-1:0] cv;
    int holder_state;
    // The victim of a hinted miss
    bit vic_valid;
    line_t vic_line;
    bit vic_dirty;
    bit [NUM_CORES-1:0] vic_cv;
    int vic_holder_state;
    // Memory answers
    bit mem_err;
    bit evb_err;
    // A maintenance line operation, which the tracker takes as its victim
    bit mnt;
  } op_t;

  int errors;
  int cycle;
  int checks;

  // Models of the neighbours
  line_data_t arr_line;
  line_data_t vic_arr_line;
  line_data_t mem_line;
  line_data_t vic_mem_line;
  line_data_t core_line;
  line_data_t vic_core_line;
  int state_of[NUM_CORES];
  int vic_state_of[NUM_CORES];

  // What the tracker did
  int trk;
  bit [NUM_CORES-1:0] snooped;
  bit [NUM_CORES-1:0] vic_snooped;
  int snoop_op[NUM_CORES];
  bit got_ar;
  bit r_done;
  bit arr_written;
  line_data_t arr_written_data;
  bit vic_read;
  bit got_merge;
  bit merge_done;
  bit got_stc;
  logic [1:0] stc_resp;
  int stc_cycle;
  int merge_cycle;
  bit got_tag;
  logic [TE_DATA_W-1:0] tag_entry;
  bit got_dat_rd;
  logic [DTAG_W-1:0] dat_rd_tag;
  line_data_t dat_rd_line;
  bit got_dout;
  logic [DTAG_W-1:0] dout_tag;
  line_data_t dout_data;
  bit dout_err;
  int evb_own;
  int evb_vic;
  bit evb_own_written;
  line_data_t evb_own_data;
  logic [LINE_BYTES-1:0] evb_own_strb;
  bit evb_own_committed;
  bit evb_own_drop;
  bit evb_vic_written;
  line_data_t evb_vic_data;
  bit evb_vic_committed;
  bit evb_vic_drop;
  int evb_own_commit_cycle;
  bit got_err;
  bit got_occ;
  int occ_cls;
  line_data_t evb_read_line;
  bit retired;

  // Scheduled neighbour events
  int r_at;
  int r_beat;
  int mrg_done_at;
  int wr_done_at;
  int d4_at;
  logic [DTAG_W-1:0] d4_tag;
  int evb_free_at;
  int evb_free_idx;
  bit evb_free_bad;
  typedef struct {
    int at;
    int core;
    logic [URSP_W-1:0] flit;
  } rsp_t;
  rsp_t rsp_q[$];
  typedef struct {
    int at;
    int core;
    int trk;
    line_data_t data;
  } udat_t;
  udat_t udat_q[$];
  bit udat_second;
  udat_t udat_cur;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic line_data_t merge(line_data_t base, line_data_t dev,
                                       logic [LINE_BYTES-1:0] strb);
    line_data_t out = base;
    for (int b = 0; b < LINE_BYTES; b++) if (strb[b]) out[b*8+:8] = dev[b*8+:8];
    return out;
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

  // Quiet inputs before and during reset
  task automatic reset_inputs();
    tif.quiet_inputs(1);
    stq_adm_handle = '0;
    stq_adm_full = 0;
    stq_adm_strb = '0;
    stq_adm_data = '0;
    dat_mrg_ready = 1;
    dat_mrg_done_valid = 0;
    dat_mrg_done_trk = '0;
    dat_mrg_done_wrote = 0;
    dat_mrg_done_refetch = 0;
    dat_mrg_done_at_err = 0;
    dat_mrg_done_old = '0;
    dout_at_ready = 0;
    evb_free_err = 0;
  endtask

  // Forget what the last operation did
  task automatic clear_record();
    snooped = '0;
    vic_snooped = '0;
    got_ar = 0;
    r_done = 0;
    arr_written = 0;
    vic_read = 0;
    got_merge = 0;
    merge_done = 0;
    got_stc = 0;
    got_tag = 0;
    got_dat_rd = 0;
    got_dout = 0;
    evb_own = -1;
    evb_vic = -1;
    evb_own_written = 0;
    evb_own_committed = 0;
    evb_vic_written = 0;
    evb_vic_committed = 0;
    got_err = 0;
    got_occ = 0;
    retired = 0;
    r_at = -1;
    r_beat = 0;
    mrg_done_at = -1;
    wr_done_at = -1;
    d4_at = -1;
    evb_free_at = -1;
    rsp_q.delete();
    udat_q.delete();
    udat_second = 0;
  endtask

  // Answer a snoop from the state the core holds
  function automatic void core_snoop(int c, int op, bit vic);
    rsp_t r;
    udat_t d;
    int st = vic ? vic_state_of[c] : state_of[c];
    bit data = st == CS_M;
    bit shared = (op == SNP_SHARED) && (st != CS_I);
    r.at = cycle + 2 + c;
    r.core = c;
    r.flit = '0;
    r.flit[URSP_OP_LSB] = URSP_SNP_RESP;
    r.flit[URSP_TRK_LSB+:MSG_TRK_W] = trk;
    r.flit[URSP_SHARED_BIT] = shared;
    r.flit[URSP_DATA_BIT] = data;
    rsp_q.push_back(r);
    if (data) begin
      d.at   = cycle + 4 + c;
      d.core = c;
      d.trk  = trk;
      d.data = vic ? vic_core_line : core_line;
      udat_q.push_back(d);
    end
    if (vic) vic_state_of[c] = CS_I;
    else state_of[c] = shared ? CS_S : CS_I;
  endfunction

  // One cycle of the neighbours: record the transfers, then drive the answers
  task automatic step(op_t o);
    @(negedge clk);
    cycle++;

    // Offer a fresh eviction-buffer entry for each reservation
    tif.evb_alloc_idx = (evb_own < 0 && evb_vic < 0) ? 5 : ((evb_own < 0) ? 9 : 12);

    // Snoops toward the cores
    if (tif.slice_snp_valid && tif.fab_snp_ready) begin
      int c = tif.slice_snp_core;
      line_t l = tif.slice_snp_flit[SNP_LINE_LSB+:MSG_LINE_W];
      int op = tif.slice_snp_flit[SNP_OP_LSB];
      if (o.vic_valid && l == o.vic_line) begin
        check(!vic_snooped[c], $sformatf("%s: second back-invalidation of core %0d", o.name, c));
        check(op == SNP_INV, $sformatf("%s: back-invalidation is not SNP_INV", o.name));
        vic_snooped[c] = 1;
        core_snoop(c, op, 1);
      end else begin
        check(l == o.line, $sformatf("%s: snoop for line %h", o.name, l));
        check(!snooped[c], $sformatf("%s: second snoop of core %0d", o.name, c));
        snooped[c]  = 1;
        snoop_op[c] = op;
        core_snoop(c, op, 0);
      end
    end

    // Memory reads
    if (tif.trk_ar_valid && tif.axim_ar_ready) begin
      check(!got_ar && tif.trk_ar_id == trk && tif.trk_ar_line == o.line, $sformatf(
            "%s: memory read of line %h by %0d", o.name, tif.trk_ar_line, tif.trk_ar_id));
      got_ar = 1;
      r_at   = cycle + 6;
    end

    // Array reads, writes and the merge slot
    if (tif.trk_dat_rd_valid && tif.dat_trk_rd_ready) begin
      logic [DTAG_W-1:0] tag = tif.trk_dat_rd_tag;
      check(tif.trk_dat_rd_set == line_set(o.line) && tif.trk_dat_rd_way == o.way, $sformatf(
            "%s: array read of set %0d way %0d", o.name, tif.trk_dat_rd_set, tif.trk_dat_rd_way));
      if (tag[DT_KIND_LSB+:DK_W] == DK_EVB && o.mnt) begin
        check(evb_own >= 0 && tag[DT_EVB_LSB+:EVB_W] == evb_own, $sformatf(
              "%s: line read into entry %0d", o.name, tag[DT_EVB_LSB+:EVB_W]));
        vic_read = 1;
        evb_read_line = arr_line;
        d4_tag = tag;
        d4_at = cycle + 4;
      end else if (tag[DT_KIND_LSB+:DK_W] == DK_EVB) begin
        check(tag[DT_EVB_LSB+:EVB_W] == evb_vic, $sformatf(
              "%s: victim read into entry %0d", o.name, tag[DT_EVB_LSB+:EVB_W]));
        vic_read = 1;
        d4_tag = tag;
        d4_at = cycle + 4;
      end else begin
        check(!got_dat_rd, $sformatf("%s: second array read", o.name));
        got_dat_rd = 1;
        dat_rd_tag = tag;
        dat_rd_line = arr_line;
        d4_tag = tag;
        d4_at = cycle + 4;
      end
    end
    if (tif.trk_dat_wr_valid && tif.dat_trk_wr_ready) begin
      check(tif.trk_dat_wr_trk == trk && tif.trk_dat_wr_set == line_set(o.line
            ) && tif.trk_dat_wr_way == o.way, $sformatf(
            "%s: array write to set %0d way %0d", o.name, tif.trk_dat_wr_set, tif.trk_dat_wr_way));
      check(!(o.vic_valid && o.vic_dirty && vic_snooped == 0 && !vic_read), $sformatf(
            "%s: way written before its dirty victim was read", o.name));
      arr_written = 1;
      arr_written_data = tif.trk_dat_wr_data;
      arr_line = tif.trk_dat_wr_data;
      wr_done_at = cycle + 3;
    end
    if (trk_mrg_valid && dat_mrg_ready) begin
      check(!got_merge, $sformatf("%s: second merge", o.name));
      check(trk_mrg_trk == trk && trk_mrg_set == line_set(o.line) && trk_mrg_way == o.way,
            $sformatf("%s: merge into set %0d way %0d", o.name, trk_mrg_set, trk_mrg_way));
      check(trk_mrg_full == o.full && trk_mrg_strb == o.strb && trk_mrg_data == o.data, $sformatf(
            "%s: merge carries other bytes than the device's", o.name));
      check(
          (snooped | vic_snooped) == (o.cv | (o.vic_valid ? o.vic_cv : '0)) &&
            rsp_q.size() == 0 && udat_q.size() == 0 && !udat_second,
          $sformatf("%s: merge before every snoop was answered", o.name));
      check(
          !(o.vic_valid && o.vic_dirty && !(o.vic_holder_state == CS_M && o.vic_cv != 0)
              && !vic_read),
          $sformatf("%s: merge before the victim was read", o.name));
      got_merge = 1;
      merge_cycle = cycle;
      arr_line = merge(arr_line, trk_mrg_data, trk_mrg_strb);
      mrg_done_at = cycle + 3;
    end

    // Eviction buffer
    if (tif.trk_evb_alloc_valid && tif.evb_alloc_ready) begin
      int e = tif.evb_alloc_idx;
      if (o.vic_valid && tif.trk_evb_alloc_line == o.vic_line && evb_vic < 0) evb_vic = e;
      else begin
        check(tif.trk_evb_alloc_line == o.line && evb_own < 0, $sformatf(
              "%s: eviction-buffer entry for line %h", o.name, tif.trk_evb_alloc_line));
        evb_own = e;
      end
    end
    if (tif.trk_evb_wr_valid && tif.evb_trk_wr_ready) begin
      if (tif.trk_evb_wr_idx == evb_vic && evb_vic >= 0) begin
        evb_vic_written = 1;
        evb_vic_data = tif.trk_evb_wr_data;
      end else begin
        check(tif.trk_evb_wr_idx == evb_own && evb_own >= 0, $sformatf(
              "%s: write to eviction-buffer entry %0d", o.name, tif.trk_evb_wr_idx));
        evb_own_written = 1;
        evb_own_data = tif.trk_evb_wr_data;
        evb_own_strb = trk_evb_wr_strb;
      end
    end
    if (tif.trk_evb_commit_valid) begin
      int e = tif.trk_evb_commit_idx;
      if (e == evb_vic && evb_vic >= 0) begin
        evb_vic_committed = 1;
        evb_vic_drop = tif.trk_evb_commit_drop;
      end else begin
        check(e == evb_own && evb_own >= 0, $sformatf("%s: commit of entry %0d", o.name, e));
        evb_own_committed = 1;
        evb_own_drop = tif.trk_evb_commit_drop;
        evb_own_commit_cycle = cycle;
        evb_free_idx = e;
        evb_free_bad = o.evb_err;
        evb_free_at = cycle + 8;
      end
    end

    // Finish writes, data out, completions and events
    if (tif.trk_tag_wr_valid && tif.tag_trk_wr_ready) begin
      check(!got_tag && tif.trk_tag_wr_set == line_set(o.line) && tif.trk_tag_wr_way == o.way,
            $sformatf(
            "%s: finish write to set %0d way %0d", o.name, tif.trk_tag_wr_set, tif.trk_tag_wr_way));
      got_tag   = 1;
      tag_entry = tif.trk_tag_wr_entry;
    end
    if (tif.trk_dout_valid && tif.dout_trk_ready) begin
      check(!got_dout, $sformatf("%s: second line out", o.name));
      got_dout  = 1;
      dout_tag  = tif.trk_dout_tag;
      dout_data = tif.trk_dout_data;
      dout_err  = tif.trk_dout_err;
    end
    if (tif.fwd_seen) begin
      check(!got_dout, $sformatf("%s: second line out", o.name));
      got_dout  = 1;
      dout_tag  = tif.fwd_seen_tag;
      dout_data = tif.fwd_seen_data;
      dout_err  = tif.fwd_seen_err;
    end
    if (slice_stc_valid) begin
      check(!got_stc, $sformatf("%s: second completion", o.name));
      got_stc   = 1;
      stc_cycle = cycle;
      stc_resp  = slice_stc_flit[STC_RESP_LSB+:2];
      check(slice_stc_flit[STC_HANDLE_LSB+:STQ_HANDLE_W] == o.handle, $sformatf(
            "%s: completion for handle %0d", o.name, slice_stc_flit[STC_HANDLE_LSB+:STQ_HANDLE_W]));
    end
    if (tif.trk_err_valid) begin
      check(
          tif.trk_err_type == ERR_MEM_RD && tif.trk_err_line == o.line &&
            tif.trk_err_set == line_set(
          o.line) && tif.trk_err_way == o.way, $sformatf(
          "%s: error type %0d for line %h", o.name, tif.trk_err_type, tif.trk_err_line));
      got_err = 1;
    end
    if (tif.trk_occ_dec_valid) begin
      got_occ = 1;
      occ_cls = tif.trk_occ_dec_cls;
    end
    if (tif.slice_drsp_valid) fail($sformatf("%s: RSP down for a device operation", o.name));
    if (tif.trk_rb_release) fail($sformatf("%s: return-buffer release", o.name));
    if (tif.trk_retire_valid) begin
      check(tif.trk_retire_idx == trk, $sformatf("%s: retirement of %0d", o.name, tif.trk_retire_idx
            ));
      retired = 1;
    end

    // Drive the answers of this cycle
    tif.fab_ursp_valid = 0;
    if (rsp_q.size() > 0 && rsp_q[0].at <= cycle) begin
      rsp_t r = rsp_q.pop_front();
      tif.fab_ursp_valid = 1;
      tif.fab_ursp_flit  = r.flit;
      tif.fab_ursp_core  = r.core;
    end
    tif.fab_udat_valid = 0;
    if (udat_second) begin
      tif.fab_udat_valid = 1;
      tif.fab_udat_core = udat_cur.core;
      tif.fab_udat_flit = '0;
      tif.fab_udat_flit[UDAT_BEAT_BIT] = 1;
      tif.fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W] = udat_cur.trk;
      tif.fab_udat_flit[UDAT_DATA_LSB+:MSG_DATA_W] = udat_cur.data[BEAT_BITS+:BEAT_BITS];
      udat_second = 0;
    end else if (udat_q.size() > 0 && udat_q[0].at <= cycle) begin
      udat_cur = udat_q.pop_front();
      tif.fab_udat_valid = 1;
      tif.fab_udat_core = udat_cur.core;
      tif.fab_udat_flit = '0;
      tif.fab_udat_flit[UDAT_BEAT_BIT] = 0;
      tif.fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W] = udat_cur.trk;
      tif.fab_udat_flit[UDAT_DATA_LSB+:MSG_DATA_W] = udat_cur.data[0+:BEAT_BITS];
      udat_second = 1;
    end
    tif.axim_r_valid = 0;
    if (r_at >= 0 && r_at <= cycle) begin
      tif.axim_r_valid = 1;
      tif.axim_r_id = trk;
      tif.axim_r_beat = r_beat;
      tif.axim_r_data = mem_line[r_beat*BEAT_BITS+:BEAT_BITS];
      tif.axim_r_err = o.mem_err;
      tif.axim_r_resp = o.mem_err ? 2'b10 : 2'b00;
      if (r_beat == 1) begin
        r_at   = -1;
        r_done = 1;
      end
      r_beat = 1 - r_beat;
    end
    tif.dat_wr_done_valid = 0;
    if (wr_done_at >= 0 && wr_done_at <= cycle) begin
      tif.dat_wr_done_valid = 1;
      tif.dat_wr_done_trk = trk;
      wr_done_at = -1;
    end
    dat_mrg_done_valid = 0;
    if (mrg_done_at >= 0 && mrg_done_at <= cycle) begin
      dat_mrg_done_valid = 1;
      dat_mrg_done_trk = trk;
      dat_mrg_done_wrote = 1;
      mrg_done_at = -1;
      merge_done = 1;
    end
    tif.dat_rsp_valid_d4 = 0;
    if (d4_at >= 0 && d4_at <= cycle) begin
      tif.dat_rsp_valid_d4 = 1;
      tif.dat_rsp_tag_d4 = d4_tag;
      tif.dat_rsp_data_d4 = (d4_tag[DT_KIND_LSB+:DK_W] == DK_EVB && !o.mnt) ? vic_arr_line :
          arr_line;
      d4_at = -1;
    end
    tif.evb_free_valid = 0;
    evb_free_err = 0;
    if (evb_free_at >= 0 && evb_free_at <= cycle) begin
      tif.evb_free_valid = 1;
      tif.evb_free_idx = evb_free_idx;
      evb_free_err = evb_free_bad;
      evb_free_at = -1;
    end
  endtask

  // Allocate a tracker for the operation and return its P4 result
  task automatic run_op(op_t o);
    int t;
    bit hit_read;
    logic [TE_DATA_W-1:0] entry;
    int kind;
    int act;
    bit [NUM_CORES-1:0] snp_mask;
    line_data_t exp_line;
    logic [TE_DATA_W-1:0] exp_entry;
    bit exp_tag;
    int limit;

    clear_record();
    for (int c = 0; c < NUM_CORES; c++) begin
      state_of[c] = o.cv[c] ? o.holder_state : CS_I;
      vic_state_of[c] = (o.vic_valid && o.vic_cv[c]) ? o.vic_holder_state : CS_I;
    end
    mem_line = pattern(o.line, 1);
    core_line = pattern(o.line, 2);
    arr_line = o.hit ? (o.dirty ? pattern(o.line, 3) : mem_line) : pattern(o.line, 4);
    vic_mem_line = pattern(o.vic_line, 5);
    vic_core_line = pattern(o.vic_line, 6);
    vic_arr_line = o.vic_dirty ? pattern(o.vic_line, 7) : vic_mem_line;

    // Allocate from the general pool
    @(negedge clk);
    cycle++;
    check(tif.trk_free_valid[POOL_GEN], $sformatf("%s: no general tracker offered", o.name));
    t = tif.trk_free_idx[POOL_GEN*TRK_W+:TRK_W];
    trk = t;
    tif.ing_alloc_valid = 1;
    tif.ing_alloc_trk = t;
    tif.ing_alloc_pool = POOL_GEN;
    tif.ing_alloc_op = o.op;
    tif.ing_alloc_src = SRC_STASH;
    tif.ing_alloc_line = o.line;
    tif.ing_alloc_cls = o.cls;
    tif.ing_alloc_core = '0;
    tif.ing_alloc_rid = '0;
    tif.ing_alloc_way = '0;
    stq_adm_handle = o.handle;
    stq_adm_full = o.full;
    stq_adm_strb = o.strb;
    stq_adm_data = o.data;
    @(negedge clk);
    cycle++;
    tif.ing_alloc_valid = 0;
    stq_adm_handle = '0;
    stq_adm_full = 0;
    stq_adm_strb = '0;
    stq_adm_data = '0;
    repeat (3) @(negedge clk);
    cycle += 3;

    // Lookup result at P4, as the pipeline decides it for a device operation
    entry = entry_of(o.line, ST_VALID, o.dirty, o.excl, o.line_cls, o.cv);
    snp_mask = '0;
    if (o.op == OP_DEV_RD) begin
      kind = o.hit ? RES_HIT : RES_NOALLOC_MISS;
      act = ACT_DEV_RD;
      snp_mask = (o.hit && o.excl) ? o.cv : '0;
    end else if (o.hit) begin
      kind = RES_HIT;
      act = ACT_STASH_HIT;
      snp_mask = o.cv;
    end else if (o.op == OP_STASH_WR) begin
      kind = RES_MISS;
      act  = ACT_STASH_FILL;
    end else begin
      kind = RES_NOALLOC_MISS;
      act  = ACT_DEV_MEM;
    end
    tif.pipe_res_valid_p4 = 1;
    tif.pipe_res_trk_p4 = t;
    tif.pipe_res_kind_p4 = kind;
    tif.pipe_res_act_p4 = act;
    tif.pipe_res_way_p4 = o.way;
    tif.pipe_res_entry_p4 = o.hit ? entry : '0;
    tif.pipe_res_data_op_p4 = DDAT_DATA_E;
    tif.pipe_res_snp_mask_p4 = snp_mask;
    tif.pipe_res_vic_valid_p4 = o.vic_valid;
    tif.pipe_res_vic_line_p4 = o.vic_line;
    tif.pipe_res_vic_dirty_p4 = o.vic_dirty;
    tif.pipe_res_vic_evb_p4 = o.vic_valid && (o.vic_dirty || (o.vic_holder_state != CS_S &&
                                                              o.vic_cv != 0));
    tif.pipe_res_vic_mask_p4 = o.vic_valid ? o.vic_cv : '0;
    tif.pipe_res_vic_cls_p4 = '0;
    tif.pipe_res_pred_p4 = '0;
    tif.pipe_res_evb_p4 = '0;
    $display("[tb] %s: tracker %0d, action %0d", o.name, t, act);
    step(o);
    tif.pipe_res_valid_p4 = 0;

    // Run until the tracker retires
    limit = 0;
    while (!retired && limit < 2000) begin
      step(o);
      limit++;
    end
    check(retired, $sformatf("%s: tracker %0d never retired", o.name, t));
    repeat (4) step(o);

    // Every holder of the line and of the victim was snooped, with the right kind
    if (act == ACT_DEV_RD)
      check(snooped == snp_mask, $sformatf("%s: snooped %b, holders %b", o.name, snooped, snp_mask
            ));
    else if (act == ACT_STASH_HIT)
      check(snooped == o.cv, $sformatf("%s: snooped %b, holders %b", o.name, snooped, o.cv));
    else check(snooped == 0, $sformatf("%s: snooped a line that is not resident", o.name));
    for (int c = 0; c < NUM_CORES; c++) begin
      if (snooped[c])
        check(snoop_op[c] == ((act == ACT_DEV_RD) ? SNP_SHARED : SNP_INV), $sformatf(
              "%s: snoop kind %0d to core %0d", o.name, snoop_op[c], c));
    end
    if (o.vic_valid)
      check(vic_snooped == o.vic_cv, $sformatf(
            "%s: victim holders %b, snooped %b", o.name, o.vic_cv, vic_snooped));

    // Device writes
    if (o.op != OP_DEV_RD) begin
      line_data_t base;
      bit core_dirty = o.hit && o.holder_state == CS_M && o.cv != 0;

      // Device bytes go over the core's dirty data, the array line or memory
      if (core_dirty) base = core_line;
      else if (o.hit) base = o.dirty ? pattern(o.line, 3) : mem_line;
      else base = mem_line;
      exp_line = merge(base, o.data, o.strb);
      check(got_stc, $sformatf("%s: no completion", o.name));
      check(got_ar == (act == ACT_STASH_FILL && !o.full), $sformatf(
            "%s: memory read %0b", o.name, got_ar));
      if (act == ACT_DEV_MEM) begin
        // Without the hint a miss goes to memory through its own entry
        check(evb_own_written && evb_own_committed && !evb_own_drop, $sformatf(
              "%s: device line not committed to the eviction buffer", o.name));
        check(evb_own_data == o.data && evb_own_strb == o.strb, $sformatf(
              "%s: eviction-buffer line differs from the device's", o.name));
        check(stc_resp == STC_OKAY && stc_cycle > evb_own_commit_cycle, $sformatf(
              "%s: completion %0d before the line was in the buffer", o.name, stc_resp));
        check(!got_merge && !got_tag && !arr_written, $sformatf("%s: array touched", o.name));
      end else if (act == ACT_STASH_FILL && o.mem_err) begin
        // A failed merge read sends the device bytes to memory alone
        check(got_err && got_occ && occ_cls == o.cls, $sformatf(
              "%s: failed memory read not logged (err %0b occ %0b)", o.name, got_err, got_occ));
        check(!got_merge && !arr_written, $sformatf("%s: failed line written to the array", o.name
              ));
        check(
            evb_own_written && evb_own_committed && !evb_own_drop &&
              evb_own_data == o.data && evb_own_strb == o.strb,
            $sformatf("%s: device bytes not sent to memory with their strobes", o.name));
        check(
            stc_resp == (o.evb_err ? STC_SLVERR : STC_OKAY) && stc_cycle > evb_own_commit_cycle + 8,
            $sformatf(
            "%s: completion %0d at %0d, memory answered at %0d",
            o.name,
            stc_resp,
            stc_cycle,
            evb_own_commit_cycle + 8
            ));
        exp_entry = entry_of(o.line, ST_INVALID, 0, 0, o.cls, '0);
        check(got_tag && tag_entry == exp_entry, $sformatf(
              "%s: finish entry %h, expected %h", o.name, tag_entry, exp_entry));
      end else begin
        check(got_merge && merge_done, $sformatf("%s: device line never merged", o.name));
        check(arr_line == exp_line, $sformatf("%s: line after the merge differs", o.name));
        check(stc_resp == STC_OKAY && stc_cycle > merge_cycle, $sformatf(
              "%s: completion %0d before the merge", o.name, stc_resp));
        if (act == ACT_STASH_FILL) exp_entry = entry_of(o.line, ST_VALID, 1, 0, o.cls, '0);
        else exp_entry = entry_of(o.line, ST_VALID, 1, 0, o.line_cls, '0);
        check(got_tag && tag_entry == exp_entry, $sformatf(
              "%s: finish entry %h, expected %h", o.name, tag_entry, exp_entry));
      end
      check(!got_dout && !got_dat_rd, $sformatf("%s: a write sent data out", o.name));
      if (o.vic_valid && o.vic_dirty && !(o.vic_holder_state == CS_M && o.vic_cv != 0))
        check(evb_vic_committed && !evb_vic_drop, $sformatf("%s: dirty victim not committed", o.name
              ));
      if (o.vic_valid && o.vic_holder_state == CS_M && o.vic_cv != 0)
        check(evb_vic_written && evb_vic_data == vic_core_line && evb_vic_committed, $sformatf(
              "%s: victim core data not in the eviction buffer", o.name));
    end else begin
      // Device reads never allocate and return the line to the stash destination
      logic [DTAG_W-1:0] tag;
      line_data_t exp_data;
      bit core_dirty = o.hit && o.excl && o.holder_state == CS_M && o.cv != 0;
      check(!got_stc && !got_merge && !evb_own_written, $sformatf("%s: a read wrote", o.name));
      if (o.hit) begin
        exp_data = core_dirty ? core_line : (o.dirty ? pattern(o.line, 3) : mem_line);
        check(got_dat_rd && !got_ar && !got_dout, $sformatf(
              "%s: hit read from the array %0b", o.name, got_dat_rd));
        tag = dat_rd_tag;
        check(tag[DT_KIND_LSB+:DK_W] == DK_CORE && tag[DT_HIT_BIT], $sformatf(
              "%s: array read tag %h", o.name, tag));
        check(dat_rd_line == exp_data, $sformatf("%s: array holds other data at the read", o.name));
        check(arr_written == core_dirty && (!core_dirty || arr_written_data == core_line),
              $sformatf("%s: returned dirty data not written to the array", o.name));
        // A snooped holder keeps S or I, and the line keeps its state
        exp_entry = entry_of(o.line, ST_VALID, o.dirty, o.excl, o.line_cls, o.cv);
        if (snp_mask != 0) begin
          bit [NUM_CORES-1:0] kept = '0;
          for (int c = 0; c < NUM_CORES; c++) if (state_of[c] == CS_S) kept[c] = 1;
          exp_entry = entry_of(o.line, ST_VALID, o.dirty | core_dirty, 0, o.line_cls, kept);
        end
        check(!got_tag || tag_entry == exp_entry, $sformatf(
              "%s: finish entry %h, expected %h", o.name, tag_entry, exp_entry));
        check(got_tag || snp_mask == 0, $sformatf("%s: snooped read left the directory", o.name));
      end else begin
        exp_data = mem_line;
        check(got_ar && got_dout && !got_dat_rd && !arr_written && !got_tag, $sformatf(
              "%s: miss read (ar %0b out %0b)", o.name, got_ar, got_dout));
        tag = dout_tag;
        check(dout_err == o.mem_err, $sformatf("%s: error flag %0b", o.name, dout_err));
        if (!o.mem_err) check(dout_data == exp_data, $sformatf("%s: line out differs", o.name));
      end
      check(
          tag[DT_DEST_LSB+:DOUT_DEST_W] == DEST_STASH &&
            tag[DT_RID_LSB+:MSG_RID_W] == o.handle[MSG_RID_W-1:0] &&
            tag[DT_TRK_LSB+:TRK_W] == t,
          $sformatf(
          "%s: line sent to destination %0d with RID %0d",
          o.name,
          tag[DT_DEST_LSB+:DOUT_DEST_W],
          tag[DT_RID_LSB+:MSG_RID_W]
          ));
    end
  endtask

  function automatic op_t new_op(string name, int op, int set, int tag, int handle);
    op_t o;
    o.name = name;
    o.op = op;
    o.line = make_line(set, tag);
    o.handle = handle;
    o.full = 1;
    o.strb = '1;
    o.data = pattern(o.line, 50 + handle);
    o.cls = 9;
    o.hit = 0;
    o.way = 2;
    o.line_cls = 3;
    o.dirty = 0;
    o.excl = 0;
    o.cv = '0;
    o.holder_state = CS_I;
    o.vic_valid = 0;
    o.vic_line = make_line(set, tag + 100);
    o.vic_dirty = 0;
    o.vic_cv = '0;
    o.vic_holder_state = CS_I;
    o.mem_err = 0;
    o.evb_err = 0;
    o.mnt = 0;
    return o;
  endfunction

  // A maintenance line operation on a resident line of way 2
  function automatic op_t new_mnt(string name, int op, int set, int tag, bit dirty, bit excl,
                                  bit [NUM_CORES-1:0] cv, int holder_state);
    op_t o = new_op(name, op, set, tag, 0);
    o.mnt = 1;
    o.hit = 1;
    o.dirty = dirty;
    o.excl = excl;
    o.cv = cv;
    o.holder_state = holder_state;
    return o;
  endfunction

  // Run one maintenance line operation and check it against the table of
  // maintenance effects: what is snooped, what reaches memory and what the
  // tag entry holds afterwards
  task automatic run_mnt(op_t o);
    int t;
    int act;
    bit clean;
    bit inv;
    bit holder_excl;
    bit [NUM_CORES-1:0] snp_mask;
    bit core_dirty;
    bit to_memory;
    line_data_t exp_data;
    logic [TE_DATA_W-1:0] exp_entry;
    bit [NUM_CORES-1:0] kept;
    int limit;

    clear_record();
    for (int c = 0; c < NUM_CORES; c++) begin
      state_of[c] = o.cv[c] ? o.holder_state : CS_I;
      vic_state_of[c] = CS_I;
    end
    mem_line = pattern(o.line, 1);
    core_line = pattern(o.line, 2);
    arr_line = o.dirty ? pattern(o.line, 3) : mem_line;

    // Decide the action as the lookup does
    clean = (o.op == OP_MNT_CLEAN) || (o.op == OP_SW_CLEAN);
    inv = (o.op == OP_MNT_INV) || (o.op == OP_SW_INV);
    holder_excl = o.excl && o.cv != 0;
    if (clean) begin
      act = ACT_MNT_CLEAN;
      snp_mask = holder_excl ? o.cv : '0;
    end else if (inv) begin
      act = ACT_MNT_INV;
      snp_mask = o.cv;
    end else begin
      act = ACT_MNT_FLUSH;
      snp_mask = o.cv;
    end

    // Allocate from the snoop pool
    @(negedge clk);
    cycle++;
    check(tif.trk_free_valid[POOL_SNP], $sformatf("%s: no snoop-pool tracker offered", o.name));
    t = tif.trk_free_idx[POOL_SNP*TRK_W+:TRK_W];
    trk = t;
    tif.ing_alloc_valid = 1;
    tif.ing_alloc_trk = t;
    tif.ing_alloc_pool = POOL_SNP;
    tif.ing_alloc_op = o.op;
    tif.ing_alloc_src = SRC_MNT;
    tif.ing_alloc_line = o.line;
    tif.ing_alloc_cls = '0;
    tif.ing_alloc_core = '0;
    tif.ing_alloc_rid = '0;
    tif.ing_alloc_way = o.way;
    @(negedge clk);
    cycle++;
    tif.ing_alloc_valid = 0;
    repeat (3) @(negedge clk);
    cycle += 3;

    // The line goes to the tracker as its victim
    tif.pipe_res_valid_p4 = 1;
    tif.pipe_res_trk_p4 = t;
    tif.pipe_res_kind_p4 = RES_MNT;
    tif.pipe_res_act_p4 = act;
    tif.pipe_res_way_p4 = o.way;
    tif.pipe_res_entry_p4 = entry_of(o.line, ST_VALID, o.dirty, o.excl, o.line_cls, o.cv);
    tif.pipe_res_data_op_p4 = DDAT_DATA_E;
    tif.pipe_res_snp_mask_p4 = snp_mask;
    tif.pipe_res_vic_valid_p4 = 1;
    tif.pipe_res_vic_line_p4 = o.line;
    tif.pipe_res_vic_dirty_p4 = o.dirty;
    tif.pipe_res_vic_evb_p4 = (act == ACT_MNT_FLUSH) && (o.dirty || holder_excl);
    tif.pipe_res_vic_mask_p4 = snp_mask;
    tif.pipe_res_vic_cls_p4 = o.line_cls;
    tif.pipe_res_pred_p4 = '0;
    tif.pipe_res_evb_p4 = '0;
    $display("[tb] %s: tracker %0d, action %0d", o.name, t, act);
    step(o);
    tif.pipe_res_valid_p4 = 0;

    limit = 0;
    while (!retired && limit < 2000) begin
      step(o);
      limit++;
    end
    check(retired, $sformatf("%s: tracker %0d never retired", o.name, t));
    repeat (12) step(o);

    // Holders recorded in E or M for a clean, every holder otherwise
    check(snooped == snp_mask, $sformatf("%s: snooped %b, expected %b", o.name, snooped, snp_mask));
    for (int c = 0; c < NUM_CORES; c++) begin
      if (snooped[c])
        check(snoop_op[c] == (clean ? SNP_SHARED : SNP_INV), $sformatf(
              "%s: snoop kind %0d to core %0d", o.name, snoop_op[c], c));
    end

    // Dirty data reaches memory unless the line is only invalidated
    core_dirty = holder_excl && o.holder_state == CS_M;
    to_memory  = !inv && (o.dirty || core_dirty);
    exp_data   = core_dirty ? core_line : pattern(o.line, 3);
    // The entry is filled by the tracker with data a holder returned, or
    // by the array read of the line
    if (to_memory)
      check(
          evb_own_committed && !evb_own_drop &&
            ((evb_own_written && evb_own_data == exp_data) ||
             (vic_read && evb_read_line == exp_data)),
          $sformatf(
          "%s: dirty line not written to memory (written %0b read %0b committed %0b drop %0b)",
          o.name,
          evb_own_written,
          vic_read,
          evb_own_committed,
          evb_own_drop
          ));
    else
      check(!evb_own_committed || evb_own_drop, $sformatf(
            "%s: memory written for a line that needs no write", o.name));

    // A clean leaves the line valid and clean with the holders that kept it,
    // and writes data returned by a holder into the array
    if (clean) begin
      kept = o.cv;
      if (snp_mask != 0) begin
        kept = '0;
        for (int c = 0; c < NUM_CORES; c++) if (state_of[c] == CS_S) kept[c] = 1;
      end
      exp_entry = entry_of(o.line, ST_VALID, 0, (snp_mask != 0) ? 1'b0 : o.excl, o.line_cls, kept);
      check(got_tag && tag_entry == exp_entry, $sformatf(
            "%s: finish entry %h, expected %h", o.name, tag_entry, exp_entry));
      check(arr_written == core_dirty && (!core_dirty || arr_written_data == core_line), $sformatf(
            "%s: returned dirty data not written to the array", o.name));
    end else begin
      check(got_tag && tag_entry[TE_STATE_LSB+:ST_W] == ST_INVALID, $sformatf(
            "%s: line not invalidated, finish entry %h", o.name, tag_entry));
      check(!arr_written, $sformatf("%s: invalidated line written to the array", o.name));
    end
    // The lookup lowers the occupancy of an invalidated line, not the tracker
    check(!got_ar && !got_dout && !got_stc && !got_merge && !got_err && !got_occ, $sformatf(
          "%s: memory read, line out, completion, merge, error or occupancy change", o.name));
  endtask

  function automatic logic [LINE_BYTES-1:0] partial_strb(int seed);
    logic [LINE_BYTES-1:0] s;
    for (int b = 0; b < LINE_BYTES; b++) s[b] = ((b * 7 + seed) % 3) == 0;
    return s;
  endfunction

  // Device line operations, one at a time
  task automatic test_stash();
    op_t o;

    // Hinted whole-line write that misses into an invalid way
    o = new_op("hint full miss", OP_STASH_WR, 3, 1, 11);
    run_op(o);

    // Hinted partial write that misses, with a dirty victim
    o = new_op("hint partial miss, dirty victim", OP_STASH_WR, 4, 2, 12);
    o.full = 0;
    o.strb = partial_strb(1);
    o.vic_valid = 1;
    o.vic_dirty = 1;
    run_op(o);

    // Hinted whole-line write whose victim a core holds in M
    o = new_op("hint full miss, victim held M", OP_STASH_WR, 5, 3, 13);
    o.vic_valid = 1;
    o.vic_cv = 4'b0100;
    o.vic_holder_state = CS_M;
    run_op(o);

    // Hinted partial write whose memory read fails, memory answers OKAY
    o = new_op("hint partial miss, read fails", OP_STASH_WR, 6, 4, 14);
    o.full = 0;
    o.strb = partial_strb(2);
    o.mem_err = 1;
    run_op(o);

    // The same, and memory also fails the write of the device bytes
    o = new_op("hint partial miss, read and write fail", OP_STASH_WR, 7, 5, 15);
    o.full = 0;
    o.strb = partial_strb(0);
    o.mem_err = 1;
    o.evb_err = 1;
    run_op(o);

    // Plain partial write that hits a line a core holds in M
    o = new_op("plain partial hit, holder M", OP_DEV_WR, 8, 6, 16);
    o.full = 0;
    o.strb = partial_strb(1);
    o.hit = 1;
    o.excl = 1;
    o.cv = 4'b0010;
    o.holder_state = CS_M;
    run_op(o);

    // Plain whole-line write that hits a line two cores share
    o = new_op("plain full hit, sharers", OP_DEV_WR, 9, 7, 17);
    o.hit = 1;
    o.cv = 4'b1001;
    o.holder_state = CS_S;
    run_op(o);

    // Hinted partial write that hits a dirty line no core holds
    o = new_op("hint partial hit, dirty", OP_STASH_WR, 10, 8, 18);
    o.full = 0;
    o.strb = partial_strb(2);
    o.hit = 1;
    o.dirty = 1;
    run_op(o);

    // Plain partial write that misses goes to memory with its strobes
    o = new_op("plain partial miss", OP_DEV_WR, 11, 9, 19);
    o.full = 0;
    o.strb = partial_strb(0);
    run_op(o);

    // Device read of a line a core holds in M
    o = new_op("read hit, holder M", OP_DEV_RD, 12, 10, 20);
    o.hit = 1;
    o.excl = 1;
    o.cv = 4'b1000;
    o.holder_state = CS_M;
    run_op(o);

    // Device read of a line a core holds in E
    o = new_op("read hit, holder E", OP_DEV_RD, 13, 11, 21);
    o.hit = 1;
    o.excl = 1;
    o.cv = 4'b0001;
    o.holder_state = CS_E;
    run_op(o);

    // Device read of a line cores share: no snoop
    o = new_op("read hit, sharers", OP_DEV_RD, 14, 12, 22);
    o.hit = 1;
    o.dirty = 1;
    o.cv = 4'b0110;
    o.holder_state = CS_S;
    run_op(o);

    // Device read that misses reads memory and never allocates
    o = new_op("read miss", OP_DEV_RD, 15, 13, 23);
    run_op(o);

    // Device read that misses and whose memory read fails
    o = new_op("read miss, read fails", OP_DEV_RD, 16, 14, 24);
    o.mem_err = 1;
    run_op(o);

  endtask

  // Maintenance line operations, one at a time
  task automatic test_mnt();
    run_mnt(new_mnt("clean of a dirty line", OP_MNT_CLEAN, 30, 1, 1, 0, '0, CS_I));
    run_mnt(new_mnt("clean of a line in M", OP_SW_CLEAN, 31, 2, 0, 1, 4'b0010, CS_M));
    run_mnt(new_mnt("clean of a dirty line in M", OP_MNT_CLEAN, 32, 3, 1, 1, 4'b1000, CS_M));
    run_mnt(new_mnt("clean of a line in E", OP_MNT_CLEAN, 33, 4, 0, 1, 4'b0100, CS_E));
    run_mnt(new_mnt("clean of a shared dirty line", OP_SW_CLEAN, 34, 5, 1, 0, 4'b1001, CS_S));
    run_mnt(new_mnt("invalidate of a shared dirty line", OP_MNT_INV, 35, 6, 1, 0, 4'b0101, CS_S));
    run_mnt(new_mnt("invalidate of a line in M", OP_SW_INV, 36, 7, 0, 1, 4'b1000, CS_M));
    run_mnt(new_mnt("flush of a dirty line", OP_MNT_CLEAN_INV, 37, 8, 1, 0, '0, CS_I));
    run_mnt(new_mnt("flush of a line in M", OP_SW_CLEAN_INV, 38, 9, 0, 1, 4'b0010, CS_M));
    run_mnt(new_mnt("flush of a line in E", OP_MNT_CLEAN_INV, 39, 10, 0, 1, 4'b0001, CS_E));
    run_mnt(new_mnt("flush of a shared line", OP_SW_CLEAN_INV, 40, 11, 0, 0, 4'b0110, CS_S));
    run_mnt(new_mnt("flush of a shared dirty line", OP_MNT_CLEAN_INV, 41, 12, 1, 0, 4'b0011, CS_S));
  endtask

  // Allocate a tracker and hold its lookup until the result is given
  task automatic allocate(int t, int pool, int op, int src, line_t l, int cls, int core);
    @(negedge clk);
    cycle++;
    check(tif.trk_free_valid[pool] && tif.trk_free_idx[pool*TRK_W+:TRK_W] == t, $sformatf(
          "tracker %0d not offered in pool %0d", t, pool));
    tif.ing_alloc_valid = 1;
    tif.ing_alloc_trk = t;
    tif.ing_alloc_pool = pool;
    tif.ing_alloc_op = op;
    tif.ing_alloc_src = src;
    tif.ing_alloc_line = l;
    tif.ing_alloc_cls = cls;
    tif.ing_alloc_core = core;
    tif.ing_alloc_rid = '0;
    tif.ing_alloc_way = '0;
    @(negedge clk);
    cycle++;
    tif.ing_alloc_valid = 0;
  endtask

  // Tracker compare at P1 and its answer at P2
  task automatic compare(int t, line_t l, output bit hit, output int pred);
    tif.pipe_cmp_valid_p1 = 1;
    tif.pipe_cmp_line_p1  = l;
    tif.pipe_cmp_trk_p1   = t;
    @(negedge clk);
    cycle++;
    tif.pipe_cmp_valid_p1 = 0;
    hit = tif.trk_cmp_hit_p2;
    pred = tif.trk_cmp_pred_p2;
  endtask

  // Lookup result at P4
  task automatic result(int t, int kind, int act, int way);
    tif.pipe_res_valid_p4 = 1;
    tif.pipe_res_trk_p4 = t;
    tif.pipe_res_kind_p4 = kind;
    tif.pipe_res_act_p4 = act;
    tif.pipe_res_way_p4 = way;
    tif.pipe_res_entry_p4 = '0;
    tif.pipe_res_snp_mask_p4 = '0;
    tif.pipe_res_vic_valid_p4 = 0;
    @(negedge clk);
    cycle++;
    tif.pipe_res_valid_p4 = 0;
  endtask

  // A set and way operation that waits for the owner of its way has no line
  // yet, so a request for the line it was admitted with does not chain
  // behind it, while a request for the owner's line does
  task automatic test_sw_wait();
    int miss;
    int sw;
    int first;
    int second;
    bit hit;
    int pred;
    line_t owned = make_line(20, 7);
    line_t admitted = make_line(20, 0);
    tif.axim_ar_ready = 0;

    // A read miss owns way 3 of set 20 and waits for memory
    miss = tif.trk_free_idx[POOL_GEN*TRK_W+:TRK_W];
    allocate(miss, POOL_GEN, OP_RD_SHARED, SRC_CORE, owned, 0, 1);
    compare(miss, owned, hit, pred);
    check(!hit, "the first miss chained");
    repeat (2) @(negedge clk);
    cycle += 2;
    result(miss, RES_MISS, ACT_FILL, 3);
    check(tif.trk_own_valid[miss], "the miss does not own its way");

    // A set and way invalidate of way 3 skips the compare and waits
    sw = tif.trk_free_idx[POOL_SNP*TRK_W+:TRK_W];
    allocate(sw, POOL_SNP, OP_SW_INV, SRC_MNT, admitted, 0, 0);
    repeat (3) @(negedge clk);
    cycle += 3;
    result(sw, RES_NO_WAY, ACT_WAIT, 3);

    // A read of the line the operation was admitted with finds no tracker
    first = tif.trk_free_idx[POOL_GEN*TRK_W+:TRK_W];
    allocate(first, POOL_GEN, OP_RD_SHARED, SRC_CORE, admitted, 0, 2);
    compare(first, admitted, hit, pred);
    check(!hit, $sformatf("a read of line %h chained behind tracker %0d", admitted, pred));
    repeat (2) @(negedge clk);
    cycle += 2;
    result(first, RES_NO_WAY, ACT_WAIT, 0);

    // A read of the owner's line chains behind the owner
    second = tif.trk_free_idx[POOL_GEN*TRK_W+:TRK_W];
    allocate(second, POOL_GEN, OP_RD_SHARED, SRC_CORE, owned, 0, 3);
    compare(second, owned, hit, pred);
    check(hit && pred == miss, $sformatf(
          "a read of the owned line chained %0b behind %0d", hit, pred));
    $display("[tb] set and way wait: trackers %0d, %0d, %0d and %0d", miss, sw, first, second);
  endtask

  // A maintenance probe carries the snoop pool's offer as its tracker. With
  // both snoop-driven trackers busy that offer can name a busy tracker, and
  // the probe must still find that tracker as the tail of its line.
  task automatic test_probe_offer();
    int miss;
    int offer;
    int sw[2];
    bit hit;
    int pred;
    line_t missed = make_line(22, 5);
    tif.axim_ar_ready = 0;

    // A read miss owns way 2 of set 22 and waits for memory
    miss = tif.trk_free_idx[POOL_GEN*TRK_W+:TRK_W];
    allocate(miss, POOL_GEN, OP_RD_SHARED, SRC_CORE, missed, 0, 1);
    compare(miss, missed, hit, pred);
    check(!hit, "the miss chained");
    repeat (2) @(negedge clk);
    cycle += 2;
    result(miss, RES_MISS, ACT_FILL, 2);

    // Both snoop-driven trackers wait for ways of other sets
    for (int i = 0; i < 2; i++) begin
      sw[i] = tif.trk_free_idx[POOL_SNP*TRK_W+:TRK_W];
      allocate(sw[i], POOL_SNP, OP_SW_INV, SRC_MNT, make_line(23 + i, 0), 0, 0);
      repeat (3) @(negedge clk);
      cycle += 3;
      result(sw[i], RES_NO_WAY, ACT_WAIT, 0);
    end
    check(!tif.trk_free_valid[POOL_SNP], "a snoop-driven tracker is still offered");

    // Probe the missed line with the tracker index the empty pool offers
    offer = tif.trk_free_idx[POOL_SNP*TRK_W+:TRK_W];
    compare(offer, missed, hit, pred);
    check(hit && pred == miss, $sformatf(
          "a probe carrying tracker %0d found %0b, %0d, not the miss %0d", offer, hit, pred, miss));
    $display("[tb] probe with the empty pool's offer %0d: miss %0d, operations %0d and %0d",
             offer, miss, sw[0], sw[1]);
  endtask

  initial begin
    string test;
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    tif.rst_n = 1;
    #0.5;
    reset_inputs();
    if (!$value$plusargs("test=%s", test)) test = "stash";
    repeat (5) @(negedge clk);
    tif.rst_n = 1;
    repeat (2) @(negedge clk);
    $display("[tb] running test %s", test);
    case (test)
      "stash":   test_stash();
      "sw_wait": test_sw_wait();
      "mnt":     test_mnt();
      "probe_offer": test_probe_offer();
      default:   fail($sformatf("unknown test %s", test));
    endcase
    $display("[tb] %0d checks", checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

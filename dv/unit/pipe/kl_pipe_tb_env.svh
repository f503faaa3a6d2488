// Pipeline testbench environment and tests

class pipe_env;
  tag_model tags;
  trk_model trks;
  int errors;
  int checks;
  int lookups;
  longint now;

  // Stimulus per core, and the model of the two-entry request buffers
  req_t stim[NUM_CORES][$];
  req_t bufm[NUM_CORES][$];
  int drop_prev = -1;
  line_t drop_prev_line;
  int rid_next[NUM_CORES];

  // Line operations for the aux slot, and the range of a set/way walk
  aux_t auxq[$];
  bit aux_urgent;
  bit turn_known;
  bit last_aux;
  bit p1_probe;
  int p1_way;
  bit range_v;
  line_t range_first;
  line_t range_last;
  bit walker_retries;
  int probe_retries;
  int probe_writes;
  int out_of_range;

  // Ingress model
  int rr_ptr;
  int age;
  bit replay_bubble;
  bit hist_v[STAGES];
  int hist_s[STAGES];

  // Lookups in flight, indexed by stage
  look_t rec[5];
  bit rec_v[5];
  exp_t exp5;
  bit exp5_v;
  bit rs_wr_p5;
  int rs_wr_bank_p5;
  bit rd_bank_now[TAG_BANKS];

  // Occupancy model, and its value a cycle earlier
  int occ[NUM_CLASSES];
  int occ_lag[NUM_CLASSES];

  // Values driven in the next cycle
  bit nx_bubble;
  bit nx_init;
  bit nx_occ_dec;
  int nx_occ_cls;
  logic [TRK_NUM-1:0] drv_own_valid;
  int drv_own_set[TRK_NUM];
  int drv_own_way[TRK_NUM];
  bit drv_free_v[3];
  int drv_free_i[3];
  bit drv_cls_full[NUM_CLASSES];
  bit drv_bank_ok[TAG_BANKS];
  bit drv_rb_avail;
  bit drv_bubble;
  bit drv_init;
  bit drv_block_v;
  int drv_block_set;
  bit drv_reent_v;
  int drv_reent_trk;
  bit drv_reent_replay;
  logic [NUM_WAYS*TE_DATA_W-1:0] nx_tag_data;
  logic [NUM_WAYS*TE_W-1:0] nx_tag_flip;
  logic [RS_SET_W-1:0] nx_rs;
  bit nx_cmp_hit;
  int nx_cmp_pred;
  bit nx_evb_hit;
  int nx_evb_idx;
  bit nx_vic_valid;
  int nx_vic_way;

  // Knobs
  int bubble_pct;
  int err_pct;
  int mutate_pct;
  bit busy_probe;
  int busy_probe_hits;
  int admits_window;
  bit count_admits;

  // What was seen
  int seen_kind[8];
  int seen_act[32];
  int seen_err[16];
  int admits_core[NUM_CORES];

  function new(int unsigned seed);
    void'($urandom(seed));
    tags = new();
    trks = new();
    errors = 0;
    checks = 0;
    lookups = 0;
    now = 0;
    rr_ptr = 0;
    age = 0;
    replay_bubble = 0;
    for (int s = 0; s < STAGES; s++) hist_v[s] = 0;
    for (int s = 0; s < 5; s++) rec_v[s] = 0;
    exp5_v   = 0;
    rs_wr_p5 = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      occ[c] = 0;
      occ_lag[c] = 0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      rid_next[c] = 0;
      admits_core[c] = 0;
    end
    for (int k = 0; k < 8; k++) seen_kind[k] = 0;
    for (int k = 0; k < 32; k++) seen_act[k] = 0;
    for (int k = 0; k < 16; k++) seen_err[k] = 0;
    nx_bubble = 0;
    nx_init = 0;
    nx_occ_dec = 0;
    nx_occ_cls = 0;
    bubble_pct = 0;
    err_pct = 0;
    mutate_pct = 0;
    busy_probe = 0;
    busy_probe_hits = 0;
    aux_urgent = 0;
    turn_known = 0;
    last_aux = 0;
    p1_probe = 0;
    p1_way = 0;
    range_v = 0;
    range_first = '0;
    range_last = '0;
    walker_retries = 1;
    probe_retries = 0;
    probe_writes = 0;
    out_of_range = 0;
    admits_window = 0;
    count_admits = 0;
    compute_drives();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 30) $error("[%0d] %s", now, msg);
  endfunction

  function void check_eq(string what, longint got, longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  // Queue a request for a core
  function void send(int core, int op, line_t line, int cls);
    req_t r;
    r.op = op;
    r.rid = rid_next[core];
    r.cls = cls;
    r.line = line;
    rid_next[core] = (rid_next[core] + 1) % 32;
    stim[core].push_back(r);
  endfunction

  function logic [REQ_W-1:0] encode_req(req_t r);
    logic [REQ_W-1:0] f;
    f = '0;
    f[REQ_OP_LSB+:REQ_OP_W] = r.op[REQ_OP_W-1:0];
    f[REQ_RID_LSB+:MSG_RID_W] = r.rid[MSG_RID_W-1:0];
    f[REQ_CLS_LSB+:CLS_W] = r.cls[CLS_W-1:0];
    f[REQ_LINE_LSB+:LINE_W] = r.line;
    return f;
  endfunction

  // Apply the values chosen at the last falling edge
  task drive();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (stim[c].size() > 0 && ing_req_ready[c] && rst_n) begin
        fab_req_valid[c] = 1'b1;
        fab_req_flit[c*REQ_W+:REQ_W] = encode_req(stim[c][0]);
      end else begin
        fab_req_valid[c] = 1'b0;
      end
    end
    for (int p = 0; p < 3; p++) begin
      trk_free_valid[p] = drv_free_v[p];
      trk_free_idx[p*TRK_W+:TRK_W] = drv_free_i[p][TRK_W-1:0];
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      trk_cls_open[c] = drv_free_v[POOL_GEN] && !drv_cls_full[c];
    end
    for (int b = 0; b < TAG_BANKS; b++) tag_bank_ok[b] = drv_bank_ok[b];
    for (int i = 0; i < TRK_NUM; i++) begin
      trk_own_valid[i] = drv_own_valid[i];
      trk_own_set[i*SET_W+:SET_W] = drv_own_set[i][SET_W-1:0];
      trk_own_way[i*WAY_W+:WAY_W] = drv_own_way[i][WAY_W-1:0];
    end
    aux_req_valid = auxq.size() > 0 && rst_n;
    if (auxq.size() > 0) begin
      aux_req_src = auxq[0].src[SRC_W-1:0];
      aux_req_op = auxq[0].op[OP_W-1:0];
      aux_req_line = auxq[0].line;
      aux_req_cls = auxq[0].cls[CLS_W-1:0];
      aux_req_way = auxq[0].way[WAY_W-1:0];
      aux_req_probe = auxq[0].probe;
    end
    aux_req_urgent = aux_urgent;
    mnt_range_valid = range_v;
    mnt_range_first = range_first;
    mnt_range_last = range_last;
    dout_rb_avail = drv_rb_avail;
    dat_bubble_req = drv_bubble;
    tag_init_done = drv_init;
    trk_set_block_valid = drv_block_v;
    trk_set_block_set = drv_block_set[SET_W-1:0];
    trk_set_block_trk = trks.block_trk[TRK_W-1:0];
    trk_reent_valid = drv_reent_v;
    if (drv_reent_v) begin
      trk_t r;
      r = trks.t[drv_reent_trk];
      trk_reent_trk = drv_reent_trk[TRK_W-1:0];
      trk_reent_op = r.op[OP_W-1:0];
      trk_reent_src = r.src[SRC_W-1:0];
      trk_reent_line = r.line;
      trk_reent_cls = r.cls[CLS_W-1:0];
      trk_reent_core = r.core[CORE_W-1:0];
      trk_reent_rid = r.rid[MSG_RID_W-1:0];
      trk_reent_way = r.way[WAY_W-1:0];
      trk_reent_replay = drv_reent_replay;
    end
    tb_tag_data_p2 = nx_tag_data;
    tb_tag_flip_p2 = nx_tag_flip;
    tag_rd_rs_p2 = nx_rs;
    trk_cmp_hit_p2 = nx_cmp_hit;
    trk_cmp_pred_p2 = nx_cmp_pred[TRK_W-1:0];
    evb_cmp_hit_p2 = nx_evb_hit;
    evb_cmp_idx_p2 = nx_evb_idx[EVB_W-1:0];
    repl_victim_valid_p4 = nx_vic_valid;
    repl_victim_way_p4 = nx_vic_way[WAY_W-1:0];
    trk_occ_dec_valid = nx_occ_dec;
    trk_occ_dec_cls = nx_occ_cls[CLS_W-1:0];
  endtask

  // Values for the next cycle from the model state
  function void compute_drives();
    for (int p = 0; p < 3; p++) begin
      bit v;
      int i;
      trks.free_idx(p, v, i);
      drv_free_v[p] = v;
      drv_free_i[p] = i;
    end
    for (int c = 0; c < NUM_CLASSES; c++) drv_cls_full[c] = trks.cls_full(c);
    for (int b = 0; b < TAG_BANKS; b++) drv_bank_ok[b] = tags.bank_ok(b);
    for (int i = 0; i < TRK_NUM; i++) begin
      drv_own_valid[i] = trks.t[i].own;
      drv_own_set[i]   = trks.t[i].own ? trks.t[i].own_set : ($urandom % NUM_SETS);
      drv_own_way[i]   = trks.t[i].own ? trks.t[i].own_way : ($urandom % NUM_WAYS);
    end
    drv_rb_avail = trks.rb_count < trks.rb_limit;
    drv_bubble = nx_bubble;
    drv_init = nx_init;
    drv_block_v = trks.block_v;
    drv_block_set = trks.block_set;
    drv_reent_v = trks.reent_q.size() > 0;
    if (drv_reent_v) begin
      drv_reent_trk = trks.reent_q[0];
      drv_reent_replay = trks.replay_q[0];
    end
  endfunction

  // Expected outcome of a lookup, from the action table of the slice contract
  function exp_t expect_result(look_t L);
    exp_t E;
    int ones[NUM_WAYS];
    bit any_single;
    bit any_double;
    int sw;
    int dw;
    bit hit;
    int hw;
    entry_t e;
    cv_t rbit;
    cv_t cv;
    cv_t others;
    bit excl;
    bit rin;
    bit demand;
    int vw;

    any_single = 0;
    any_double = 0;
    sw = 0;
    dw = 0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      ones[w] = $countones(L.flip[w]);
      if (ones[w] == 1) begin
        any_single = 1;
        sw = w;
      end
      if (ones[w] == 2) begin
        any_double = 1;
        dw = w;
      end
    end

    hit = 0;
    hw = 0;
    E.valid_ways = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (ones[w] != 2 && e_state(L.data[w]) != ST_INVALID) begin
        E.valid_ways[w] = 1'b1;
        if (e_tag(L.data[w]) == line_tag(L.line)) begin
          hit = 1;
          hw  = w;
        end
      end
    end
    E.hit = hit;
    E.hit_way = hw;
    E.chk_p3 = L.replay || !any_single;

    e = L.data[hw];
    rbit = cv_t'(1) << L.core;
    cv = e_cv(e);
    others = cv & ~rbit;
    excl = e[TE_EXCL_BIT];
    rin = (cv & rbit) != 0;
    demand = (L.src == SRC_CORE) && op_demand(L.op);

    E.kind = hit ? RES_HIT : RES_NOALLOC_MISS;
    E.act = ACT_NONE;
    E.chk_way = 0;
    E.way = hw;
    E.chk_entry = 0;
    E.entry = hit ? e : '0;
    E.chk_data_op = 0;
    E.data_op = DDAT_DATA_E;
    E.snp = '0;
    E.vic_valid = 0;
    E.vic_line = '0;
    E.vic_dirty = 0;
    E.vic_evb = 0;
    E.vic_mask = '0;
    E.vic_cls = 0;
    E.commit = 0;
    E.wr = 0;
    E.wr_way = 0;
    E.wr_entry = '0;
    E.rd = 0;
    E.occ_inc = 0;
    E.occ_dec = 0;
    E.occ_dec_cls = 0;
    E.err = 0;
    E.err_type = ERR_NONE;
    E.err_way = 0;
    E.err_dirty = 0;
    E.ev_hit = 0;
    E.ev_miss = 0;
    E.ev_fill = 0;
    E.ev_evict = 0;
    E.chk_snp = (L.src != SRC_CORE);
    E.chk_vic_mask = 1;
    E.probe = L.probe;
    E.retry = 0;

    if (!L.reent && L.chain && !L.sw) begin
      E.kind = RES_CHAIN;
    end else if (L.evb && !L.sw) begin
      E.kind = RES_EVB_WAIT;
    end else if (!L.replay && any_single) begin
      E.kind = RES_REPLAY;
      E.chk_way = 1;
      E.way = sw;
      E.wr = 1;
      E.wr_way = sw;
      E.wr_entry = L.data[sw];
      E.err = 1;
      E.err_type = ERR_TAG_CE;
      E.err_way = sw;
    end else begin
      E.chk_entry = 1;
      E.chk_way   = 1;
      if (L.src == SRC_STASH) begin
        stash_result(L, E, hit, hw, ones);
      end else if (L.src == SRC_MNT || L.src == SRC_SCRUB) begin
        mnt_result(L, E, hit, hw, ones);
      end else if (demand && L.op == OP_ATOMIC && hit) begin
        // Atomic hit: every holder is invalidated, the requester included
        E.commit = 1;
        E.ev_hit = 1;
        E.act = ACT_AT_HIT;
        E.snp = cv;
      end else if (demand && !hit) begin
        if (L.vic_valid) begin
          vw = L.vic_way;
          E.kind = RES_MISS;
          E.act = (L.op == OP_ATOMIC) ? ACT_AT_FILL : ACT_FILL;
          E.way = vw;
          E.chk_data_op = 1;
          E.wr = 1;
          E.wr_way = vw;
          E.wr_entry = mk_entry(line_tag(L.line), ST_PENDING, 0, 0, L.cls, '0);
          E.commit = 1;
          E.occ_inc = 1;
          E.ev_fill = 1;
          E.ev_miss = 1;
          E.vic_valid = (e_state(L.data[vw]) == ST_VALID) && (ones[vw] != 2);
          if (E.vic_valid) begin
            E.vic_line = L.lines[vw];
            E.vic_dirty = L.data[vw][TE_DIRTY_BIT];
            E.vic_mask = e_cv(L.data[vw]);
            E.vic_evb = E.vic_dirty || (L.data[vw][TE_EXCL_BIT] && E.vic_mask != 0);
            E.vic_cls = e_cls(L.data[vw]);
            E.occ_dec = 1;
            E.occ_dec_cls = E.vic_cls;
            E.ev_evict = 1;
          end
        end else begin
          E.kind = RES_NO_WAY;
          E.act = ACT_WAIT;
          E.chk_way = 0;
        end
      end else if (demand && L.op == OP_RD_SHARED) begin
        E.commit = 1;
        E.ev_hit = 1;
        E.chk_data_op = 1;
        if (excl && others != 0) begin
          E.act = ACT_SNP_SHARED;
          E.snp = others;
          E.data_op = DDAT_DATA_S;
        end else begin
          E.act = ACT_DATA;
          E.data_op = (others != 0) ? DDAT_DATA_S : DDAT_DATA_E;
          E.rd = 1;
          E.wr = 1;
          E.wr_way = hw;
          E.wr_entry =
              mk_entry(e_tag(e), e_state(e), e[TE_DIRTY_BIT], others == 0, e_cls(e), cv | rbit);
        end
      end else if (demand) begin
        E.commit = 1;
        E.ev_hit = 1;
        E.chk_data_op = 1;
        if (others != 0) begin
          E.act = ACT_SNP_INV;
          E.snp = others;
        end else begin
          E.wr = 1;
          E.wr_way = hw;
          E.wr_entry = mk_entry(e_tag(e), e_state(e), e[TE_DIRTY_BIT], 1, e_cls(e), rbit);
          if (L.op == OP_UPGRADE && rin) begin
            E.act = ACT_COMP;
            E.chk_data_op = 0;
          end else begin
            E.act = ACT_DATA;
            E.rd  = 1;
          end
        end
      end else if (L.src == SRC_CORE && L.op == OP_WRITEBACK) begin
        E.act = (hit && excl && rin && others == 0) ? ACT_WB_GO : ACT_WB_STALE;
        E.chk_way = hit;
      end else if (L.src == SRC_CORE && L.op == OP_EVICT) begin
        E.act = ACT_EVICT;
        E.chk_way = hit;
        if (hit) begin
          E.wr = 1;
          E.wr_way = hw;
          E.wr_entry =
              mk_entry(e_tag(e), e_state(e), e[TE_DIRTY_BIT], excl && !rin, e_cls(e), others);
        end
      end

      // Double-bit errors: drop the bad entry, replaying when its write slot is taken
      if (any_double) begin
        entry_t raw;
        raw = L.data[dw] ^ L.flip[dw][TE_DATA_W-1:0];
        E.err = 1;
        E.err_type = ERR_TAG_UE;
        E.err_way = dw;
        E.err_dirty = (e_state(raw) == ST_VALID) && raw[TE_DIRTY_BIT];
        if (!E.wr || E.wr_way == dw || !L.replay) begin
          if (E.wr && E.wr_way != dw) begin
            E.kind = RES_REPLAY;
            E.act = ACT_NONE;
            E.way = dw;
            E.chk_entry = 0;
            E.chk_data_op = 0;
            E.commit = 0;
            E.rd = 0;
            E.snp = '0;
            E.vic_valid = 0;
            E.occ_inc = 0;
            E.occ_dec = 0;
            E.ev_fill = 0;
            E.ev_miss = 0;
            E.ev_evict = 0;
            E.ev_hit = 0;
          end
          if (!E.wr || E.wr_way != dw) begin
            E.wr = 1;
            E.wr_way = dw;
            E.wr_entry = '0;
          end
          if (e_state(raw) != ST_INVALID) begin
            E.occ_dec = 1;
            E.occ_dec_cls = e_cls(raw);
          end
        end
      end else if (any_single) begin
        E.err = 1;
        E.err_type = ERR_TAG_HARD;
        E.err_way = sw;
      end
    end

    // A probe that needs a tracker changes nothing and goes back to its walker
    if (L.probe) begin
      E.retry = !(E.kind == RES_NOALLOC_MISS || (E.kind == RES_MNT && E.act == ACT_NONE));
      if (E.retry && E.kind != RES_REPLAY) begin
        E.wr = 0;
        E.occ_dec = 0;
      end
    end

    E.rb_release = demand && !(E.act == ACT_DATA || E.act == ACT_SNP_SHARED ||
                               E.act == ACT_SNP_INV);
    if (L.src == SRC_STASH && L.op == OP_DEV_RD) begin
      E.rb_release = !(E.act == ACT_DEV_RD && E.kind == RES_HIT);
    end
    return E;
  endfunction

  // Device operations, from the stash path of the architecture: a write
  // that hits invalidates every holder, a hinted write that misses allocates
  // like a demand miss in its class, a plain write that misses goes to
  // memory, and a read snoops an E or M holder and never allocates
  function void stash_result(look_t L, ref exp_t E, input bit hit, input int hw,
                             input int ones[NUM_WAYS]);
    entry_t e;
    cv_t cv;
    int vw;
    e  = L.data[hw];
    cv = e_cv(e);
    if (L.op == OP_DEV_RD) begin
      E.act = ACT_DEV_RD;
      E.chk_way = hit;
      if (hit && e[TE_EXCL_BIT]) E.snp = cv;
    end else if (hit) begin
      E.act = ACT_STASH_HIT;
      E.snp = cv;
    end else if (L.op == OP_STASH_WR) begin
      if (L.vic_valid) begin
        vw = L.vic_way;
        E.kind = RES_MISS;
        E.act = ACT_STASH_FILL;
        E.way = vw;
        E.wr = 1;
        E.wr_way = vw;
        E.wr_entry = mk_entry(line_tag(L.line), ST_PENDING, 0, 0, L.cls, '0);
        E.commit = 1;
        E.occ_inc = 1;
        E.ev_fill = 1;
        E.vic_valid = (e_state(L.data[vw]) == ST_VALID) && (ones[vw] != 2);
        if (E.vic_valid) begin
          E.vic_line = L.lines[vw];
          E.vic_dirty = L.data[vw][TE_DIRTY_BIT];
          E.vic_mask = e_cv(L.data[vw]);
          E.vic_evb = E.vic_dirty || (L.data[vw][TE_EXCL_BIT] && E.vic_mask != 0);
          E.vic_cls = e_cls(L.data[vw]);
          E.occ_dec = 1;
          E.occ_dec_cls = E.vic_cls;
          E.ev_evict = 1;
        end
      end else begin
        E.kind = RES_NO_WAY;
        E.act = ACT_WAIT;
        E.chk_way = 0;
      end
    end else begin
      E.act = ACT_DEV_MEM;
      E.chk_way = 0;
    end
  endfunction

  // Maintenance and scrub, from the maintenance chapters of the
  // specification and the architecture: a set/way operation takes its named
  // way, one by address the way it hits. An owned way is waited for, an
  // invalid way or a line outside the walk's range is left alone, work for a
  // snoop or a write goes to the tracker with the line as its victim line,
  // and an invalidation that needs neither rewrites the tag at once.
  function void mnt_result(look_t L, ref exp_t E, input bit hit, input int hw,
                           input int ones[NUM_WAYS]);
    int mw;
    entry_t me;
    bit found;
    bit busy;
    bit in_range;
    line_t ml;
    cv_t cv;
    bit dirty;
    bit holder_excl;
    bit clean;
    bit inv;
    bit drop;
    int act;
    cv_t mask;
    bit evb;

    if (L.sw) begin
      mw = L.way;
      me = L.data[mw];
      found = (e_state(me) == ST_VALID) && (ones[mw] != 2);
      busy = L.busy[mw];
    end else begin
      mw = hw;
      me = L.data[hw];
      found = hit;
      busy = hit && L.busy[hw];
    end
    ml = L.lines[mw];
    in_range = !(L.src == SRC_MNT && L.sw && range_v) || (ml >= range_first && ml <= range_last);
    cv = e_cv(me);
    dirty = me[TE_DIRTY_BIT];
    holder_excl = me[TE_EXCL_BIT] && (cv != 0);
    clean = (L.op == OP_MNT_CLEAN) || (L.op == OP_SW_CLEAN);
    inv = (L.op == OP_MNT_INV) || (L.op == OP_SW_INV);

    E.kind = RES_NOALLOC_MISS;
    E.act = ACT_NONE;
    E.chk_way = 0;
    E.chk_entry = 0;
    if (busy) begin
      E.kind = RES_NO_WAY;
      E.act  = ACT_WAIT;
      return;
    end
    if (!found) return;
    if (!in_range) begin
      out_of_range++;
      return;
    end

    mask = cv;
    evb  = 0;
    drop = !clean;
    if (L.src == SRC_SCRUB) begin
      act  = ACT_SCRUB;
      mask = '0;
      drop = 0;
    end else if (clean) begin
      act  = (holder_excl || dirty) ? ACT_MNT_CLEAN : ACT_NONE;
      mask = holder_excl ? cv : '0;
    end else if (inv) begin
      act = (cv != 0) ? ACT_MNT_INV : ACT_NONE;
    end else begin
      act = (cv != 0 || dirty) ? ACT_MNT_FLUSH : ACT_NONE;
      evb = dirty || holder_excl;
    end

    if (act != ACT_NONE) begin
      E.kind = RES_MNT;
      E.act = act;
      E.snp = mask;
      E.chk_way = 1;
      E.way = mw;
      E.chk_entry = 1;
      E.entry = me;
      E.vic_valid = 1;
      E.vic_line = ml;
      E.vic_dirty = dirty;
      E.vic_evb = evb;
      E.vic_cls = e_cls(me);
      E.chk_vic_mask = 0;
    end else if (drop) begin
      E.kind = RES_MNT;
      E.chk_way = 1;
      E.way = mw;
      E.wr = 1;
      E.wr_way = mw;
      E.wr_entry = '0;
    end
    if (drop) begin
      E.occ_dec = 1;
      E.occ_dec_cls = e_cls(me);
    end
  endfunction

  // P1: snapshot what the lookup reads, answer the tag read and the compares
  function void p1_snapshot();
    look_t L;
    bit h;
    int p;
    rec_v[2] = ing_valid_p1;
    if (!ing_valid_p1) return;
    L.trk = ing_trk_p1;
    L.op = ing_op_p1;
    L.src = ing_src_p1;
    L.line = ing_line_p1;
    L.cls = ing_cls_p1;
    L.core = ing_core_p1;
    L.rid = ing_rid_p1;
    L.reent = ing_reent_p1;
    L.replay = ing_replay_p1;
    L.way = ing_way_p1;
    L.probe = ing_probe_p1;
    L.sw = op_set_way(L.op);
    L.set = line_set(L.line);
    check_eq("probe flag", ing_probe_p1, p1_probe);
    if (!L.reent) check_eq("lookup way", ing_way_p1, p1_way);
    check_eq("tag read valid", pipe_tag_rd_valid_p1, 1);
    check_eq("tag read set", pipe_tag_rd_set_p1, L.set);
    check_eq("compare valid", pipe_cmp_valid_p1, !L.sw);
    check_eq("compare line", pipe_cmp_line_p1, L.line);
    check_eq("compare tracker", pipe_cmp_trk_p1, L.trk);
    for (int w = 0; w < NUM_WAYS; w++) begin
      L.data[w] = tags.data[L.set][w];
      L.flip[w] = tags.flip[L.set][w];
      L.lines[w] = tags.lines[L.set][w];
      nx_tag_data[w*TE_DATA_W+:TE_DATA_W] = L.data[w];
      nx_tag_flip[w*TE_W+:TE_W] = L.flip[w];
    end
    L.rs   = tags.rs[L.set];
    nx_rs  = L.rs;
    L.busy = '0;
    for (int i = 0; i < TRK_NUM; i++) begin
      if (drv_own_valid[i] && drv_own_set[i] == L.set) L.busy[drv_own_way[i]] = 1'b1;
    end
    L.mask = cfg_way_mask[L.cls*NUM_WAYS+:NUM_WAYS];
    trks.compare(L.line, L.probe ? -1 : L.trk, h, p);
    L.chain = h && !L.sw;
    L.pred  = p;
    trks.evb_compare(L.line, h, p);
    L.evb = h && !L.sw;
    L.evb_idx = p;
    nx_cmp_hit = L.chain;
    nx_cmp_pred = L.pred;
    nx_evb_hit = L.evb;
    nx_evb_idx = L.evb_idx;

    // Retire the owner of a busy way while this lookup is between P1 and P4
    if (busy_probe && L.busy != 0 && !L.reent) begin
      for (int i = 0; i < TRK_NUM; i++) begin
        if (trks.t[i].own && trks.t[i].own_set == L.set && trks.t[i].st == T_WORK) begin
          trks.t[i].retire_at = now + ($urandom % 3);
          busy_probe_hits++;
        end
      end
    end
    rec[2] = L;
  endfunction

  // P3: replacement inputs and the stand-in victim choice
  function void p3_check();
    look_t L;
    exp_t E;
    logic [NUM_WAYS-1:0] invalid_cand;
    check_eq("P3 valid", pipe_rp_valid_p3, rec_v[3]);
    if (!rec_v[3]) return;
    L = rec[3];
    E = expect_result(L);
    check_eq("P3 set", pipe_rp_set_p3, L.set);
    check_eq("P3 class", pipe_rp_cls_p3, L.cls);
    check_eq("P3 demand", pipe_rp_demand_p3, (L.src == SRC_CORE) && op_demand(L.op));
    check_eq("P3 candidates", pipe_rp_cand_p3, L.mask & ~L.busy);
    checks++;
    if (pipe_rp_rs_p3 !== L.rs) fail("P3 replacement state differs from the read");
    if (E.chk_p3) begin
      check_eq("P3 valid ways", pipe_rp_valid_ways_p3, E.valid_ways);
      check_eq("P3 hit", pipe_rp_hit_p3, E.hit);
      if (E.hit) check_eq("P3 hit way", pipe_rp_hit_way_p3, E.hit_way);
    end
    invalid_cand = pipe_rp_cand_p3 & ~pipe_rp_valid_ways_p3;
    L.vic_valid = pipe_rp_cand_p3 != 0;
    L.vic_way = 0;
    if (invalid_cand != 0) begin
      for (int w = NUM_WAYS - 1; w >= 0; w--) if (invalid_cand[w]) L.vic_way = w;
    end else if (L.vic_valid) begin
      do L.vic_way = $urandom % NUM_WAYS; while (!pipe_rp_cand_p3[L.vic_way]);
    end
    nx_vic_valid = L.vic_valid;
    nx_vic_way = L.vic_way;
    rec[3] = L;
  endfunction

  // P4: compare the result with the table, then apply it to the models
  function void p4_check();
    look_t L;
    exp_t E;
    logic [DTAG_W-1:0] dtag;
    exp5_v = 0;
    if (!rec_v[4]) begin
      check_eq("result valid", pipe_res_valid_p4, 0);
      check_eq("probe result valid", pipe_mnt_valid_p4, 0);
      return;
    end
    L = rec[4];
    E = expect_result(L);
    check_eq("result valid", pipe_res_valid_p4, !L.probe);
    check_eq("probe result valid", pipe_mnt_valid_p4, L.probe);
    lookups++;
    seen_kind[E.kind]++;
    seen_act[E.act]++;
    if (E.err) seen_err[E.err_type]++;

    if (L.probe) begin
      check_eq("probe retry", pipe_mnt_retry_p4, E.retry);
      check_eq("probe source", pipe_mnt_src_p4, L.src);
      check_eq("probe line", pipe_mnt_line_p4, L.line);
      check_eq("probe way", pipe_mnt_way_p4, L.way);
    end
    // The result fields are defined only for a lookup with a tracker
    if (!L.probe) begin
      check_eq("result tracker", pipe_res_trk_p4, L.trk);
      check_eq($sformatf("result kind (trk %0d src %0d op %0d)", L.trk, L.src, L.op),
               pipe_res_kind_p4, E.kind);
      check_eq($sformatf("result action (trk %0d op %0d kind %0d)", L.trk, L.op, E.kind),
               pipe_res_act_p4, E.act);
      if (E.chk_way) check_eq("result way", pipe_res_way_p4, E.way);
      if (E.chk_entry) check_eq("result entry", pipe_res_entry_p4, E.entry);
      if (E.chk_data_op) check_eq("result data op", pipe_res_data_op_p4, E.data_op);
      if (E.act == ACT_SNP_SHARED || E.act == ACT_SNP_INV || (E.chk_snp && E.act != ACT_NONE && E.act != ACT_WAIT)) begin
        check_eq("snoop mask", pipe_res_snp_mask_p4, E.snp);
      end
      check_eq("victim valid", pipe_res_vic_valid_p4, E.vic_valid);
      if (E.vic_valid) begin
        check_eq("victim line", pipe_res_vic_line_p4, E.vic_line);
        check_eq("victim dirty", pipe_res_vic_dirty_p4, E.vic_dirty);
        check_eq("victim needs evb", pipe_res_vic_evb_p4, E.vic_evb);
        if (E.chk_vic_mask) check_eq("victim holders", pipe_res_vic_mask_p4, E.vic_mask);
        check_eq("victim class", pipe_res_vic_cls_p4, E.vic_cls);
      end
      if (E.kind == RES_CHAIN) check_eq("chain predecessor", pipe_res_pred_p4, L.pred);
      if (E.kind == RES_EVB_WAIT) check_eq("evb entry", pipe_res_evb_p4, L.evb_idx);
    end
    check_eq("return buffer release", pipe_rb_release_p4, E.rb_release);
    check_eq("replacement commit", pipe_rp_commit_p4, E.commit);
    check_eq("tag write", pipe_tag_wr_valid_p4, E.wr);
    if (E.wr) begin
      check_eq("tag write set", pipe_tag_wr_set_p4, L.set);
      check_eq("tag write way", pipe_tag_wr_way_p4, E.wr_way);
      check_eq("tag write entry", pipe_tag_wr_entry_p4, E.wr_entry);
    end
    check_eq("data read", pipe_dat_rd_valid_p4, E.rd);
    if (E.rd) begin
      dtag = pipe_dat_rd_tag_p4;
      check_eq("data read set", pipe_dat_rd_set_p4, L.set);
      check_eq("data read way", pipe_dat_rd_way_p4, E.way);
      check_eq("data tag kind", dtag[DT_KIND_LSB+:DK_W], DK_CORE);
      check_eq("data tag tracker", dtag[DT_TRK_LSB+:TRK_W], L.trk);
      check_eq("data tag dest", dtag[DT_DEST_LSB+:DOUT_DEST_W], L.core);
      check_eq("data tag op", dtag[DT_OP_BIT], E.data_op);
      check_eq("data tag rid", dtag[DT_RID_LSB+:MSG_RID_W], L.rid);
      check_eq("data tag hit", dtag[DT_HIT_BIT], 1);
    end
    check_eq("occupancy inc", pipe_occ_inc_valid_p4, E.occ_inc);
    if (E.occ_inc) check_eq("occupancy inc class", pipe_occ_inc_cls_p4, L.cls);
    check_eq("occupancy dec", pipe_occ_dec_valid_p4, E.occ_dec);
    if (E.occ_dec) check_eq("occupancy dec class", pipe_occ_dec_cls_p4, E.occ_dec_cls);

    // Apply the expected writes so one mistake does not cascade
    if (E.wr) begin
      line_t ln;
      ln = (E.kind == RES_MISS) ? L.line : L.lines[E.wr_way];
      tags.write(L.set, E.wr_way, E.wr_entry, ln);
      tags.enqueue(L.set % TAG_BANKS);
    end
    tags.reserved[L.set%TAG_BANKS]--;
    rs_wr_p5 = E.commit;
    rs_wr_bank_p5 = L.set % TAG_BANKS;
    if (E.occ_inc) occ[L.cls]++;
    if (E.occ_dec) occ[E.occ_dec_cls]--;
    if (E.rb_release) trks.rb_count--;
    if (E.act == ACT_DATA) trks.rb_free_at.push_back(now + 6);
    if (L.probe) begin
      walker_result(L, E);
    end else begin
      trk_result(L, E);
    end
    exp5 = E;
    exp5.vic_cls = L.cls;
    exp5_v = 1;
  endfunction

  // P5: counters and the error event, one cycle after the result
  function void p5_check(bit v, exp_t E);
    check_eq("lookup event", pipe_ev_lookup, v && E.kind != RES_REPLAY);
    check_eq("hit event", pipe_ev_hit, v && E.ev_hit);
    check_eq("miss event", pipe_ev_miss, v && E.ev_miss);
    check_eq("fill event", pipe_ev_fill, v && E.ev_fill);
    check_eq("evict event", pipe_ev_evict, v && E.ev_evict);
    check_eq("class hit events", pipe_ev_cls_hit, (v && E.ev_hit) ? (16'd1 << E.vic_cls) : 0);
    check_eq("class miss events", pipe_ev_cls_miss, (v && E.ev_miss) ? (16'd1 << E.vic_cls) : 0);
    check_eq("error event", pipe_err_valid, v && E.err);
    if (v && E.err) begin
      check_eq("error type", pipe_err_type, E.err_type);
      check_eq("error way", pipe_err_way, E.err_way);
      if (E.err_type == ERR_TAG_UE) check_eq("error dirty flag", pipe_err_syn[7], E.err_dirty);
    end
  endfunction

  // Tracker stand-in reaction to a result
  function void trk_result(look_t L, exp_t E);
    int i;
    i = L.trk;
    trks.t[i].kind = E.kind;
    trks.t[i].act = E.act;
    if (trks.block_v && trks.block_trk == i && E.kind != RES_NO_WAY) trks.block_v = 0;
    case (E.kind)
      RES_CHAIN: begin
        if (trks.active(L.pred) && L.pred != i) begin
          trks.t[i].st   = T_CHAIN;
          trks.t[i].pred = L.pred;
        end else trks.queue_reent(i, 0);
      end
      RES_EVB_WAIT: begin
        if (trks.evb_v[L.evb_idx]) begin
          trks.t[i].st = T_EVB;
          trks.t[i].evb_idx = L.evb_idx;
        end else trks.queue_reent(i, 0);
      end
      RES_NO_WAY: begin
        trks.t[i].tries++;
        if (trks.t[i].tries >= 5 && !trks.block_v) begin
          trks.block_v   = 1;
          trks.block_set = L.set;
          trks.block_trk = i;
        end
        if (trks.flood || !trks.set_active(L.set, i)) trks.queue_reent(i, 0);
        else trks.t[i].st = T_WAY;
      end
      RES_REPLAY: trks.queue_reent(i, 1);
      default: begin
        if (trks.flood) begin
          trks.queue_reent(i, 0);
        end else begin
          trks.t[i].st = T_WORK;
          trks.t[i].retire_at = trks.hold_work ? 64'h7fff_ffff_ffff :
              now + trks.min_work + ($urandom % (trks.max_work - trks.min_work + 1));
          trks.t[i].own = (E.kind == RES_MISS) || (E.kind == RES_HIT && (E.act == ACT_DATA ||
              E.act == ACT_COMP || E.act == ACT_SNP_SHARED || E.act == ACT_SNP_INV ||
              E.act == ACT_WB_GO || E.act == ACT_STASH_HIT || E.act == ACT_DEV_RD ||
              E.act == ACT_AT_HIT)) ||
              (E.kind == RES_MNT && E.act != ACT_NONE);
          trks.t[i].own_set = L.set;
          trks.t[i].own_way = E.way;
          trks.t[i].has_vic = E.vic_valid;
          trks.t[i].vic_line = E.vic_line;
          trks.t[i].snp = E.snp;
          trks.t[i].holds_rb = (E.act == ACT_SNP_SHARED || E.act == ACT_SNP_INV) ||
              (E.act == ACT_DEV_RD && E.kind == RES_HIT);
          trks.t[i].fill_fails = (E.kind == RES_MISS) && (($urandom % 100) < trks.fill_fail_pct);
          if (E.vic_evb) void'(trks.evb_alloc(E.vic_line, now + 5 + ($urandom % 40)));
        end
      end
    endcase
  endfunction

  // Walker stand-in: a probe that needs a tracker comes back as a line
  // operation with one
  function void walker_result(look_t L, exp_t E);
    aux_t a;
    if (E.retry) probe_retries++;
    if (!E.retry && E.wr) probe_writes++;
    if (!E.retry || !walker_retries) return;
    a.src = L.src;
    a.op = L.op;
    a.line = L.line;
    a.cls = L.cls;
    a.way = L.way;
    a.probe = 0;
    auxq.push_back(a);
  endfunction

  // Finish write, retirement and wake-ups
  function void trk_step();
    for (int i = 0; i < TRK_NUM; i++) begin
      trk_t r;
      r = trks.t[i];
      if (r.st == T_WORK && now >= r.retire_at) begin
        bit needs_write;
        entry_t e;
        int bank;
        cv_t rbit;
        rbit = cv_t'(1) << r.core;
        needs_write = 1;
        e = tags.data[r.own_set][r.own_way];
        if (r.kind == RES_MISS && r.src == SRC_STASH) begin
          e = mk_entry(line_tag(r.line), ST_VALID, 1, 0, r.cls, '0);
          if (r.fill_fails) e = '0;
        end else if (r.kind == RES_MISS && r.act == ACT_AT_FILL) begin
          e = mk_entry(line_tag(r.line), ST_VALID, $urandom % 2, 0, r.cls, '0);
          if (r.fill_fails) e = '0;
        end else if (r.kind == RES_MISS) begin
          e = mk_entry(line_tag(r.line), r.fill_fails ? ST_INVALID : ST_VALID, 0, 1, r.cls, rbit);
          if (r.fill_fails) e = '0;
        end else if (r.act == ACT_AT_HIT) begin
          e = mk_entry(e_tag(e), ST_VALID, e[TE_DIRTY_BIT] | ($urandom % 2), 0, e_cls(e), '0);
        end else if (r.act == ACT_STASH_HIT) begin
          e = mk_entry(e_tag(e), ST_VALID, 1, 0, e_cls(e), '0);
        end else if (r.act == ACT_DEV_RD && r.kind == RES_HIT) begin
          e = mk_entry(e_tag(e), e_state(e), e[TE_DIRTY_BIT] | ($urandom % 2), 0, e_cls(e),
                       e_cv(e));
        end else if (r.act == ACT_MNT_CLEAN) begin
          e = mk_entry(e_tag(e), e_state(e), 0, 0, e_cls(e), e_cv(e));
        end else if (r.act == ACT_MNT_INV || r.act == ACT_MNT_FLUSH) begin
          e = '0;
        end else if (r.act == ACT_SNP_SHARED) begin
          e = mk_entry(e_tag(e), e_state(e), e[TE_DIRTY_BIT] | ($urandom % 2), 0, e_cls(e),
                       r.snp | rbit);
        end else if (r.act == ACT_SNP_INV) begin
          e = mk_entry(e_tag(e), e_state(e), e[TE_DIRTY_BIT] | ($urandom % 2), 1, e_cls(e), rbit);
        end else if (r.act == ACT_WB_GO) begin
          e = mk_entry(e_tag(e), e_state(e), 1, 0, e_cls(e), e_cv(e) & ~rbit);
        end else begin
          needs_write = 0;
        end
        bank = r.own_set % TAG_BANKS;
        if (needs_write && !tags.bank_room(bank)) continue;
        if (r.kind == RES_MISS && r.fill_fails) trks.occ_dec_q.push_back(r.cls);
        if (needs_write) begin
          tags.write(r.own_set, r.own_way, e, tags.lines[r.own_set][r.own_way]);
          tags.enqueue(bank);
        end
        retire(i);
      end
    end
    for (int e = 0; e < EVB_NUM; e++) begin
      if (trks.evb_v[e] && now >= trks.evb_free_at[e]) begin
        trks.evb_v[e] = 0;
        for (int i = 0; i < TRK_NUM; i++) begin
          if (trks.t[i].st == T_EVB && trks.t[i].evb_idx == e) trks.queue_reent(i, 0);
        end
      end
    end
    while (trks.rb_free_at.size() > 0 && trks.rb_free_at[0] <= now) begin
      void'(trks.rb_free_at.pop_front());
      trks.rb_count--;
    end
  endfunction

  function void retire(int i);
    int set;
    set = line_set(trks.t[i].line);
    if (trks.t[i].holds_rb) trks.rb_count--;
    trks.t[i].st = T_IDLE;
    trks.t[i].own = 0;
    trks.t[i].has_vic = 0;
    trks.t[i].holds_rb = 0;
    if (trks.block_v && trks.block_trk == i) trks.block_v = 0;
    for (int k = 0; k < TRK_NUM; k++) begin
      if (trks.t[k].st == T_CHAIN && trks.t[k].pred == i) trks.queue_reent(k, 0);
      if (trks.t[k].st == T_WAY && line_set(trks.t[k].line) == set) trks.queue_reent(k, 0);
    end
  endfunction

  // Set is in P1 to P5 by the testbench's own history
  function bit in_flight(int set);
    for (int s = 0; s < STAGES; s++) if (hist_v[s] && hist_s[s] == set) return 1;
    return 0;
  endfunction

  // Ingress model: predict this cycle's admission and compare
  function void ingress_check();
    bit open;
    bit reent_ok;
    bit core_ok[NUM_CORES];
    bit any_core;
    bit core_first;
    int win;
    int drop;
    bit exp_reent;
    bit exp_core;
    bit exp_aux;
    bit aux_ok;
    bit aux_low;
    int exp_set;

    for (int c = 0; c < NUM_CORES; c++) begin
      check_eq("request buffer ready", ing_req_ready[c], bufm[c].size() < 2);
    end
    open = drv_init && !drv_bubble && !replay_bubble;
    reent_ok = 0;
    if (drv_reent_v) begin
      trk_t r;
      r = trks.t[drv_reent_trk];
      reent_ok = !in_flight(line_set(r.line)) && drv_bank_ok[line_set(r.line)%TAG_BANKS] &&
          (!takes_rb(r.src, r.op) || drv_rb_avail);
    end
    any_core = 0;
    drop = -1;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      core_ok[c] = 0;
      if (bufm[c].size() > 0) begin
        req_t h;
        int   set;
        bit   trk_ok;
        h   = bufm[c][0];
        set = line_set(h.line);
        if (h.op > REQ_ATOMIC) begin
          drop = c;
        end else begin
          trk_ok = drv_free_v[POOL_GEN] && !drv_cls_full[h.cls];
          if (h.op == REQ_WRITEBACK || h.op == REQ_EVICT) trk_ok = trk_ok || drv_free_v[POOL_WB];
          core_ok[c] = trk_ok && !in_flight(set) && drv_bank_ok[set%TAG_BANKS] &&
              !(drv_block_v && drv_block_set == set) && (!op_demand(req_op(h.op)) || drv_rb_avail);
        end
      end
      any_core |= core_ok[c];
    end
    win = -1;
    for (int k = 0; k < NUM_CORES; k++) begin
      int c;
      c = (rr_ptr + k) % NUM_CORES;
      if (win < 0 && core_ok[c]) win = c;
    end
    core_first = (age >= 64) && any_core;
    exp_reent = open && reent_ok && !core_first;

    // The aux slot: stash takes a general tracker under its class quota,
    // maintenance and scrub a snoop-driven one, and a probe none
    aux_ok = 0;
    aux_low = 0;
    if (auxq.size() > 0) begin
      aux_t a;
      int   set;
      bit   trk_ok;
      a = auxq[0];
      set = line_set(a.line);
      trk_ok = a.probe || ((a.src == SRC_STASH) ? (drv_free_v[POOL_GEN] && !drv_cls_full[a.cls]) :
          drv_free_v[POOL_SNP]);
      aux_ok = trk_ok && (!takes_rb(a.src, a.op) || drv_rb_avail) && !in_flight(set) &&
          drv_bank_ok[set%TAG_BANKS] && !(drv_block_v && drv_block_set == set);
      aux_low = (a.src == SRC_SCRUB) && !aux_urgent;
    end

    // Aux and core heads take turns when both can go, the side admitted last
    // yielding; scrub yields to any core unless it is urgent. After reset the
    // first contest may go either way.
    exp_aux = 0;
    if (open && aux_ok && !exp_reent && !core_first) begin
      if (!any_core) exp_aux = 1;
      else if (aux_low) exp_aux = 0;
      else if (!turn_known) exp_aux = ing_aux_ready;
      else exp_aux = !last_aux;
    end
    exp_core = open && any_core && !exp_reent && !exp_aux;

    check_eq("re-entry taken", ing_reent_take, exp_reent);
    check_eq("aux taken", ing_aux_ready, exp_aux);
    check_eq("allocation", ing_alloc_valid, exp_core || (exp_aux && !auxq[0].probe));
    check_eq("admission", ing_adm_valid_p0, exp_reent || exp_core || exp_aux);
    check_eq("protocol error", ing_err_valid, drop_prev >= 0);
    if (drop_prev >= 0) begin
      check_eq("protocol error type", ing_err_type, ERR_PROTOCOL);
      check_eq("protocol error line", ing_err_line, drop_prev_line);
      check_eq("protocol error syndrome", ing_err_syn, (drop_prev << 4) | 1);
    end
    if (exp_core) begin
      req_t h;
      int   pool;
      h = bufm[win][0];
      pool = ((h.op == REQ_WRITEBACK || h.op == REQ_EVICT) && drv_free_v[POOL_WB]) ? POOL_WB :
          POOL_GEN;
      check_eq("admitted core", ing_alloc_core, win);
      check_eq("allocation pool", ing_alloc_pool, pool);
      check_eq("allocated tracker", ing_alloc_trk, drv_free_i[pool]);
      check_eq("allocation op", ing_alloc_op, req_op(h.op));
      check_eq("allocation line", ing_alloc_line, h.line);
      check_eq("allocation class", ing_alloc_cls, h.cls);
      check_eq("allocation rid", ing_alloc_rid, h.rid);
      check_eq("allocation source", ing_alloc_src, SRC_CORE);
      check_eq("return buffer reserve", ing_rb_reserve, op_demand(req_op(h.op)));
      exp_set = line_set(h.line);
    end
    if (exp_aux) begin
      aux_t a;
      int   pool;
      a = auxq[0];
      pool = (a.src == SRC_STASH) ? POOL_GEN : POOL_SNP;
      if (!a.probe) begin
        check_eq("aux allocation pool", ing_alloc_pool, pool);
        check_eq("aux allocated tracker", ing_alloc_trk, drv_free_i[pool]);
        check_eq("aux allocation op", ing_alloc_op, a.op);
        check_eq("aux allocation source", ing_alloc_src, a.src);
        check_eq("aux allocation line", ing_alloc_line, a.line);
        check_eq("aux allocation class", ing_alloc_cls, a.cls);
        check_eq("aux allocation way", ing_alloc_way, a.way);
      end
      check_eq("return buffer reserve", ing_rb_reserve, takes_rb(a.src, a.op));
      exp_set = line_set(a.line);
    end
    if (exp_reent) begin
      trk_t r;
      r = trks.t[drv_reent_trk];
      check_eq("return buffer reserve", ing_rb_reserve, takes_rb(r.src, r.op));
      exp_set = line_set(r.line);
    end
    if (!exp_reent && !exp_core && !exp_aux) check_eq("return buffer reserve", ing_rb_reserve, 0);
    if (exp_reent || exp_core || exp_aux) check_eq("admitted set", ing_adm_set_p0, exp_set);

    // Follow the design's choice from here so one mismatch does not cascade
    if (ing_alloc_valid && !ing_aux_ready) begin
      int   i;
      int   c;
      req_t h;
      i = ing_alloc_trk;
      c = ing_alloc_core;
      if (bufm[c].size() == 0) begin
        fail("allocation from an empty request buffer");
      end else begin
        h = bufm[c].pop_front();
        if (trks.active(i)) fail($sformatf("tracker %0d allocated while busy", i));
        trks.t[i].st = T_LOOKUP;
        trks.t[i].pool = ing_alloc_pool;
        trks.t[i].op = req_op(h.op);
        trks.t[i].src = SRC_CORE;
        trks.t[i].line = h.line;
        trks.t[i].cls = h.cls;
        trks.t[i].core = c;
        trks.t[i].rid = h.rid;
        trks.t[i].way = 0;
        trks.t[i].seq = ++trks.seq;
        trks.t[i].tries = 0;
        trks.t[i].own = 0;
        trks.t[i].has_vic = 0;
        trks.t[i].holds_rb = 0;
        admits_core[c]++;
      end
      rr_ptr = (c + 1) % NUM_CORES;
      age = 0;
    end else if (any_core && (ing_reent_take || ing_aux_ready) && age < 64) begin
      age++;
    end

    // The next P1 carries the probe flag and way of what was admitted
    p1_probe = 0;
    p1_way   = 0;
    if (ing_aux_ready) begin
      aux_t a;
      if (auxq.size() == 0) begin
        fail("aux slot taken with nothing offered");
      end else begin
        a = auxq.pop_front();
        p1_probe = a.probe;
        p1_way = a.way;
        if (!a.probe) begin
          int i;
          i = ing_alloc_trk;
          if (trks.active(i)) fail($sformatf("tracker %0d allocated while busy", i));
          trks.t[i].st = T_LOOKUP;
          trks.t[i].pool = ing_alloc_pool;
          trks.t[i].op = a.op;
          trks.t[i].src = a.src;
          trks.t[i].line = a.line;
          trks.t[i].cls = a.cls;
          trks.t[i].core = 0;
          trks.t[i].rid = 0;
          trks.t[i].way = a.way;
          trks.t[i].seq = ++trks.seq;
          trks.t[i].tries = 0;
          trks.t[i].own = 0;
          trks.t[i].has_vic = 0;
          trks.t[i].holds_rb = 0;
        end
      end
      last_aux   = 1;
      turn_known = 1;
    end else if (ing_alloc_valid) begin
      last_aux   = 0;
      turn_known = 1;
    end
    if (ing_reent_take) begin
      int i;
      i = trks.reent_q.pop_front();
      void'(trks.replay_q.pop_front());
      trks.t[i].st = T_LOOKUP;
    end
    drop_prev = drop;
    if (drop >= 0) begin
      drop_prev_line = bufm[drop][0].line;
      void'(bufm[drop].pop_front());
    end
    if (ing_rb_reserve) trks.rb_count++;
    if (ing_adm_valid_p0) begin
      tags.reserved[ing_adm_set_p0%TAG_BANKS] += 2;
      if (count_admits) admits_window++;
    end
    replay_bubble = ing_reent_take && drv_reent_replay;
    for (int s = STAGES - 1; s > 0; s--) begin
      hist_v[s] = hist_v[s-1];
      hist_s[s] = hist_s[s-1];
    end
    hist_v[0] = ing_adm_valid_p0;
    hist_s[0] = ing_adm_set_p0;

    // Requests pushed into the buffers this cycle
    for (int c = 0; c < NUM_CORES; c++) begin
      if (fab_req_valid[c]) begin
        if (!ing_req_ready[c]) fail($sformatf("core %0d pushed without room", c));
        bufm[c].push_back(stim[c].pop_front());
      end
    end
  endfunction

  // One clock cycle of the environment
  task cycle();
    @(posedge clk);
    #0.1;
    drive();
    @(negedge clk);
    if (rst_n) update();
    now++;
  endtask

  function void update();
    // Occupancy counters reflect every event before the last cycle, because
    // the unit registers its events before it counts them
    for (int c = 0; c < NUM_CLASSES; c++) begin
      check_eq($sformatf("occupancy of class %0d", c), qos_occ_count[c*OCC_W+:OCC_W], occ_lag[c]);
      occ_lag[c] = occ[c];
    end
    if (trk_occ_dec_valid) occ[trk_occ_dec_cls]--;
    for (int b = 0; b < TAG_BANKS; b++) rd_bank_now[b] = 0;
    if (pipe_tag_rd_valid_p1) rd_bank_now[pipe_tag_rd_set_p1%TAG_BANKS] = 1;

    // P5 before P4 so this cycle's result lands in the next check
    p5_check(exp5_v, exp5);
    if (exp5_v) begin
      if (rs_wr_p5) tags.enqueue(rs_wr_bank_p5);
      tags.reserved[rs_wr_bank_p5]--;
    end
    rs_wr_p5 = 0;
    p4_check();
    p3_check();
    rec[4]   = rec[3];
    rec_v[4] = rec_v[3];
    rec[3]   = rec[2];
    rec_v[3] = rec_v[2];
    p1_snapshot();
    ingress_check();

    // Drain the bank queues that were not read
    for (int b = 0; b < TAG_BANKS; b++) begin
      if (!rd_bank_now[b] && tags.queued[b] > 0) tags.queued[b]--;
      if (tags.queued[b] + tags.reserved[b] > BANK_DEPTH) begin
        fail($sformatf(
             "bank %0d overflow: %0d queued, %0d reserved", b, tags.queued[b], tags.reserved[b]));
      end
    end
    trk_step();
    if (trks.rb_count < 0 || trks.rb_count > RB_NUM) begin
      fail($sformatf("return buffer count %0d out of range", trks.rb_count));
    end

    // Random disturbances
    nx_bubble  = ($urandom % 100) < bubble_pct;
    nx_occ_dec = 0;
    if (trks.occ_dec_q.size() > 0) begin
      nx_occ_dec = 1;
      nx_occ_cls = trks.occ_dec_q.pop_front();
    end
    if (err_pct > 0 && ($urandom % 1000) < err_pct) inject_error(pool_set(), $urandom % 3);
    if (mutate_pct > 0 && ($urandom % 100) < mutate_pct) mutate_entry(pool_set());
    compute_drives();
  endfunction

  // Flip one or two bits of a valid entry
  function void inject_error(int set, int kind);
    int w;
    int b0;
    int b1;
    w = $urandom % NUM_WAYS;
    if (in_flight(set) || tags.flip[set][w] != 0) return;
    b0 = $urandom % TE_W;
    tags.flip[set][w][b0] = 1'b1;
    if (kind == 2) begin
      // Keep double errors off the state and class bits, whose raw value steers occupancy
      tags.flip[set][w] = '0;
      b0 = $urandom % TAG_W;
      b1 = TE_DATA_W + ($urandom % TE_ECC_W);
      tags.flip[set][w][b0] = 1'b1;
      tags.flip[set][w][b1] = 1'b1;
    end
  endfunction

  // Change the holders of a valid line nobody owns, as finished trackers would
  function void mutate_entry(int set);
    int w;
    entry_t e;
    cv_t cv;
    w = $urandom % NUM_WAYS;
    e = tags.data[set][w];
    if (e_state(e) != ST_VALID || in_flight(set)) return;
    for (int i = 0; i < TRK_NUM; i++) begin
      if (trks.t[i].own && trks.t[i].own_set == set && trks.t[i].own_way == w) return;
    end
    case ($urandom % 4)
      0: cv = '0;
      1: cv = cv_t'(1) << ($urandom % NUM_CORES);
      2: cv = (cv_t'(1) << ($urandom % NUM_CORES)) | (cv_t'(1) << ($urandom % NUM_CORES));
      default: cv = cv_t'($urandom);
    endcase
    e = mk_entry(e_tag(e), ST_VALID, $urandom % 2, $urandom % 2, e_cls(e), cv);
    tags.data[set][w] = e;
  endfunction

  function bit idle();
    if (auxq.size() > 0) return 0;
    for (int c = 0; c < NUM_CORES; c++) if (stim[c].size() > 0 || bufm[c].size() > 0) return 0;
    for (int i = 0; i < TRK_NUM; i++) if (trks.active(i)) return 0;
    return 1;
  endfunction

  task run_cycles(int n);
    repeat (n) cycle();
  endtask

  task drain(int limit);
    int n;
    n = 0;
    while (!idle() && n < limit) begin
      cycle();
      n++;
    end
    if (!idle()) fail($sformatf("work still pending after %0d cycles", limit));
    run_cycles(8);
  endtask

  // Reset and the initialization window
  task start();
    rst_n = 1'b0;
    fab_req_valid = '0;
    fab_req_flit = '0;
    tb_tag_data_p2 = '0;
    tb_tag_flip_p2 = '0;
    tag_rd_rs_p2 = '0;
    trk_cmp_hit_p2 = 0;
    trk_cmp_pred_p2 = '0;
    evb_cmp_hit_p2 = 0;
    evb_cmp_idx_p2 = '0;
    repl_victim_valid_p4 = 0;
    repl_victim_way_p4 = '0;
    cfg_slice_id = 3'(SLICE_ID % NUM_SLICES);
    aux_req_valid = 1'b0;
    aux_req_src = SRC_MNT;
    aux_req_op = '0;
    aux_req_line = '0;
    aux_req_cls = '0;
    aux_req_way = '0;
    aux_req_probe = 1'b0;
    aux_req_urgent = 1'b0;
    mnt_range_valid = 1'b0;
    mnt_range_first = '0;
    mnt_range_last = '0;
    nx_init = 0;
    compute_drives();
    drive();
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    nx_init = 0;
    compute_drives();
    run_cycles(INIT_CYCLES);
    nx_init = 1;
    compute_drives();
  endtask

  function void set_masks_all();
    for (int c = 0; c < NUM_CLASSES; c++) cfg_way_mask[c*NUM_WAYS+:NUM_WAYS] = '1;
  endfunction

  function void set_masks_random();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [NUM_WAYS-1:0] m;
      do m = NUM_WAYS'($urandom); while (m == 0);
      cfg_way_mask[c*NUM_WAYS+:NUM_WAYS] = m;
    end
  endfunction

  // Sets of the random line pool
  function int pool_set();
    return (($urandom % 8) * 5) % NUM_SETS;
  endfunction

  // Random request of a core from a small line pool, for hits and conflicts
  function void random_request(int core, int sets, int tags_per_set);
    int r;
    int op;
    int set;
    r = $urandom % 100;
    if (r < 35) op = REQ_RD_SHARED;
    else if (r < 55) op = REQ_RD_UNIQUE;
    else if (r < 70) op = REQ_UPGRADE;
    else if (r < 84) op = REQ_WRITEBACK;
    else if (r < 93) op = REQ_EVICT;
    else if (r < 97) op = REQ_ATOMIC;
    else op = 6 + ($urandom % 2);
    set = (sets == 8) ? pool_set() : ($urandom % NUM_SETS);
    send(core, op, make_line(set, 1 + ($urandom % tags_per_set)), $urandom % 4);
  endfunction

  // Tests
  task test_random(int cycles);
    set_masks_random();
    for (int c = 0; c < 4; c++) trks.quota[c] = 2 + ($urandom % 12);
    bubble_pct = 3;
    err_pct = 4;
    mutate_pct = 25;
    trks.fill_fail_pct = 5;
    trks.rb_limit = 6;
    trks.max_work = 30;
    busy_probe = 1;
    start();
    for (int n = 0; n < cycles; n++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (stim[c].size() < 2 && ($urandom % 100) < 40) random_request(c, 8, NUM_WAYS + 3);
      end
      cycle();
    end
    bubble_pct = 0;
    err_pct = 0;
    mutate_pct = 0;
    drain(4000);
    report_seen();
    if (seen_kind[RES_HIT] == 0 || seen_kind[RES_MISS] == 0 || seen_kind[RES_CHAIN] == 0 ||
        seen_kind[RES_REPLAY] == 0 || seen_kind[RES_NOALLOC_MISS] == 0) begin
      fail("random traffic did not reach every common result kind");
    end
  endtask

  task test_interlock();
    int first[$];
    set_masks_all();
    start();
    // Same set from every core at once, then with gaps of 1 to 5 cycles
    for (int c = 0; c < NUM_CORES; c++) send(c, REQ_RD_UNIQUE, make_line(3, 10 + c), 0);
    drain(500);
    for (int gap = 1; gap <= 5; gap++) begin
      send(0, REQ_RD_SHARED, make_line(5, 20 + gap), 0);
      run_cycles(gap);
      send(1 % NUM_CORES, REQ_RD_SHARED, make_line(5, 40 + gap), 0);
      drain(500);
    end
    // Hits to one line from every core
    for (int c = 0; c < NUM_CORES; c++) send(c, REQ_RD_SHARED, make_line(3, 10), 0);
    drain(500);
  endtask

  task test_throughput();
    int cycles;
    set_masks_all();
    trks.min_work = 2;
    trks.max_work = 4;
    start();
    // Warm up every set, then stream hits to a new set each cycle
    for (int s = 0; s < NUM_SETS; s++) send(s % NUM_CORES, REQ_RD_UNIQUE, make_line(s, 7), 0);
    drain(NUM_SETS * 4 + 500);
    cycles = 400;
    for (int n = 0; n < cycles + 40; n++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (stim[c].size() < 3)
          send(c, REQ_RD_SHARED, make_line((n * NUM_CORES + c) % NUM_SETS, 7), 0);
      end
      if (n == 20) begin
        admits_window = 0;
        count_admits  = 1;
      end
      if (n == 20 + cycles) count_admits = 0;
      cycle();
    end
    $display("[tb_kl_pipe] %0d lookups admitted in %0d cycles", admits_window, cycles);
    check_eq("lookups admitted in the window", admits_window, cycles);
    for (int c = 0; c < NUM_CORES; c++) stim[c].delete();
    drain(2000);
  endtask

  task test_table();
    int set;
    set_masks_all();
    trks.min_work = 1;
    trks.max_work = 3;
    start();
    set = 9;
    for (int op = REQ_RD_SHARED; op <= REQ_ATOMIC; op++) begin
      for (int cvk = 0; cvk < 4; cvk++) begin
        for (int ex = 0; ex < 2; ex++) begin
          for (int d = 0; d < 2; d++) begin
            line_t line;
            int r;
            cv_t rbit;
            cv_t other;
            cv_t cv;
            int w;
            r = $urandom % NUM_CORES;
            rbit = cv_t'(1) << r;
            other = cv_t'(1) << ((r + 1) % NUM_CORES);
            cv = (cvk == 0) ? '0 : (cvk == 1) ? rbit : (cvk == 2) ? other : (rbit | other);
            line = make_line(set, 100);
            send(r, REQ_RD_UNIQUE, line, 1);
            drain(200);
            w = -1;
            for (int k = 0; k < NUM_WAYS; k++) begin
              if (e_state(
                      tags.data[set][k]
                  ) == ST_VALID && e_tag(
                      tags.data[set][k]
                  ) == line_tag(
                      line
                  ))
                w = k;
            end
            if (w < 0) begin
              fail("table setup: line not filled");
            end else begin
              tags.data[set][w] = mk_entry(line_tag(line), ST_VALID, d, ex, 1, cv);
            end
            send(r, op, line, 1);
            drain(200);
          end
        end
      end
      // Miss of the same op
      send(0, op, make_line(set + 1, 200 + op), 2);
      drain(200);
    end
    // No candidate way: a one-way class with its way held
    cfg_way_mask[3*NUM_WAYS+:NUM_WAYS] = NUM_WAYS'(1);
    trks.min_work = 60;
    trks.max_work = 60;
    send(0, REQ_RD_UNIQUE, make_line(set + 2, 300), 3);
    run_cycles(10);
    send(1 % NUM_CORES, REQ_RD_UNIQUE, make_line(set + 2, 301), 3);
    drain(1000);
    report_seen();
    if (seen_act[ACT_SNP_SHARED] == 0 || seen_act[ACT_SNP_INV] == 0 || seen_act[ACT_COMP] == 0 ||
        seen_act[ACT_DATA] == 0 || seen_act[ACT_FILL] == 0 || seen_act[ACT_WB_GO] == 0 ||
        seen_act[ACT_WB_STALE] == 0 || seen_act[ACT_EVICT] == 0 || seen_act[ACT_WAIT] == 0 ||
        seen_act[ACT_AT_HIT] == 0 || seen_act[ACT_AT_FILL] == 0) begin
      fail("table test did not reach every action");
    end
  endtask

  task test_chain_evb();
    line_t a;
    line_t b;
    int e;
    set_masks_all();
    trks.min_work = 40;
    trks.max_work = 40;
    start();
    a = make_line(12, 5);
    b = make_line(13, 6);
    send(0, REQ_RD_UNIQUE, a, 0);
    run_cycles(8);
    send(1 % NUM_CORES, REQ_RD_SHARED, a, 0);
    run_cycles(8);
    send(2 % NUM_CORES, REQ_RD_SHARED, a, 0);
    send(3 % NUM_CORES, REQ_WRITEBACK, a, 0);
    e = trks.evb_alloc(b, now + 30);
    send(0, REQ_RD_SHARED, b, 0);
    drain(2000);
    report_seen();
    if (seen_kind[RES_CHAIN] < 3 || seen_kind[RES_EVB_WAIT] < 1) fail("chain or evb wait not seen");
  endtask

  task test_busy_hold();
    set_masks_all();
    cfg_way_mask[1*NUM_WAYS+:NUM_WAYS] = NUM_WAYS'(3);
    trks.min_work = 6;
    trks.max_work = 20;
    busy_probe = 1;
    start();
    for (int n = 0; n < 400; n++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (stim[c].size() == 0 && ($urandom % 100) < 30) begin
          send(c, REQ_RD_UNIQUE, make_line(20 + ($urandom % 2) * 4, 1 + ($urandom % 6)), 1);
        end
      end
      cycle();
    end
    drain(3000);
    $display("[tb_kl_pipe] %0d owners retired inside a lookup window", busy_probe_hits);
    if (busy_probe_hits == 0) fail("no owner retired between P1 and P4");
    report_seen();
  endtask

  task test_replay();
    line_t a;
    int w;
    set_masks_all();
    start();
    a = make_line(30, 9);
    send(0, REQ_RD_UNIQUE, a, 0);
    send(1 % NUM_CORES, REQ_RD_UNIQUE, make_line(30, 10), 0);
    drain(300);
    for (int k = 0; k < NUM_WAYS; k++) if (e_tag(tags.data[30][k]) == line_tag(a)) w = k;

    // Single-bit error, corrected and replayed while other cores keep ingress busy
    tags.flip[30][w][3] = 1'b1;
    send(1 % NUM_CORES, REQ_RD_SHARED, a, 0);
    for (int k = 0; k < 12; k++) begin
      for (int c = 2; c < NUM_CORES; c++) send(c, REQ_RD_SHARED, make_line(40 + k, c), 0);
    end
    drain(300);

    // Stuck bit: the replay sees it again
    tags.flip[30][w][5] = 1'b1;
    tags.sticky[30][w]  = 1;
    send(2 % NUM_CORES, REQ_RD_SHARED, a, 0);
    drain(300);
    tags.sticky[30][w] = 0;
    tags.flip[30][w] = '0;

    // Double-bit error with no write of its own: rewritten invalid
    tags.flip[30][w][0] = 1'b1;
    tags.flip[30][w][TE_DATA_W+1] = 1'b1;
    send(3 % NUM_CORES, REQ_WRITEBACK, make_line(30, 77), 0);
    drain(300);

    // Double-bit error while a miss fills another way: replayed
    send(0, REQ_RD_UNIQUE, make_line(31, 1), 0);
    send(0, REQ_RD_UNIQUE, make_line(31, 2), 0);
    drain(300);
    tags.flip[31][1][2] = 1'b1;
    tags.flip[31][1][7] = 1'b1;
    send(1 % NUM_CORES, REQ_RD_UNIQUE, make_line(31, 3), 0);
    drain(300);
    tags.flip[31][1][2] = 1'b1;
    tags.flip[31][1][7] = 1'b1;
    send(0, REQ_EVICT, make_line(31, 1), 0);
    drain(300);
    report_seen();
    if (seen_err[ERR_TAG_CE] == 0 || seen_err[ERR_TAG_HARD] == 0 || seen_err[ERR_TAG_UE] < 3) begin
      fail("not every tag error case was reached");
    end
  endtask

  task test_bank();
    set_masks_all();
    trks.min_work = 1;
    trks.max_work = 4;
    start();
    // 32 lookups to one bank back to back, with finish writes competing
    for (int k = 0; k < 32; k++) begin
      send(k % NUM_CORES, REQ_RD_UNIQUE, make_line((k * TAG_BANKS) % NUM_SETS, 50 + k / 16), 0);
    end
    drain(3000);
    $display("[tb_kl_pipe] deepest bank queue %0d of %0d", tags.max_queued, BANK_DEPTH);
    check_eq("lookups of the bank test", lookups, 32);
  endtask

  task test_rr();
    int blocked;
    set_masks_all();
    trks.quota[1] = 1;
    trks.min_work = 3;
    trks.max_work = 3;
    start();
    blocked = 1 % NUM_CORES;
    // Core 1's class holds its only tracker for a long time
    trks.hold_work = 1;
    send(blocked, REQ_RD_UNIQUE, make_line(40, 1), 1);
    run_cycles(16);
    trks.hold_work = 0;
    for (int n = 0; n < 600; n++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (stim[c].size() < 2)
          send(c, REQ_RD_SHARED, make_line(($urandom % (NUM_SETS / 2)) * 2, 2 + c),
               (c == blocked) ? 1 : 0);
      end
      cycle();
    end
    $display("[tb_kl_pipe] admissions per core: %p", admits_core);
    if (NUM_CORES > 1 && admits_core[blocked] > 2) fail("core over its quota was not skipped");
    for (int i = 0; i < TRK_NUM; i++) if (trks.t[i].st == T_WORK) trks.t[i].retire_at = now;
    for (int c = 0; c < NUM_CORES; c++) stim[c].delete();
    drain(4000);
  endtask

  task test_age();
    set_masks_all();
    trks.min_work = 2;
    trks.max_work = 2;
    start();
    trks.flood = 1;
    for (int k = 0; k < 8; k++) send(k % NUM_CORES, REQ_RD_SHARED, make_line(k * 2 + 1, 3), 0);
    run_cycles(40);
    for (int c = 0; c < NUM_CORES; c++) admits_core[c] = 0;
    for (int n = 0; n < 800; n++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (stim[c].size() < 2) send(c, REQ_RD_SHARED, make_line(32 + c * 2, 4), 0);
      end
      cycle();
    end
    $display("[tb_kl_pipe] core admissions under re-entry flood: %p", admits_core);
    if (admits_core[0] == 0) fail("a core starved behind re-entries");
    trks.flood = 0;
    for (int c = 0; c < NUM_CORES; c++) stim[c].delete();
    drain(4000);
  endtask

  // Offer a line operation to the aux slot
  function void offer(int src, int op, line_t line, int cls, int way, bit probe);
    aux_t a;
    a.src = src;
    a.op = op;
    a.line = line;
    a.cls = cls;
    a.way = way;
    a.probe = probe;
    auxq.push_back(a);
  endfunction

  // Way of a valid line in the model, or -1
  function int way_of(line_t line);
    int set;
    set = line_set(line);
    for (int k = 0; k < NUM_WAYS; k++) begin
      entry_t e;
      e = tags.data[set][k];
      if (e_state(e) == ST_VALID && e_tag(e) == line_tag(line)) return k;
    end
    return -1;
  endfunction

  // Fill a line through a core miss, then give it the holders, exclusive
  // and dirty flags of a case
  task place_line(line_t line, int cvk, bit ex, bit d, output int way);
    cv_t rbit;
    cv_t other;
    cv_t cv;
    rbit = cv_t'(1) << 0;
    other = cv_t'(1) << (1 % NUM_CORES);
    cv = (cvk == 0) ? '0 : (cvk == 1) ? rbit : (cvk == 2) ? other : (rbit | other);
    send(0, REQ_RD_UNIQUE, line, 1);
    drain(300);
    way = way_of(line);
    if (way < 0) fail("setup: line not filled");
    else tags.data[line_set(line)][way] = mk_entry(line_tag(line), ST_VALID, d, ex, 1, cv);
  endtask

  task test_stash();
    int set;
    int way;
    int ops [3];
    ops[0] = OP_DEV_RD;
    ops[1] = OP_DEV_WR;
    ops[2] = OP_STASH_WR;
    set_masks_all();
    trks.min_work = 1;
    trks.max_work = 4;
    start();
    set = 11;

    // Every device operation on a resident line, with every holder case
    for (int k = 0; k < 3; k++) begin
      for (int cvk = 0; cvk < 4; cvk++) begin
        for (int ex = 0; ex < 2; ex++) begin
          for (int d = 0; d < 2; d++) begin
            line_t line;
            line = make_line(set, 100 + k);
            place_line(line, cvk, ex, d, way);
            offer(SRC_STASH, ops[k], line, 2, 0, 0);
            drain(300);
          end
        end
      end
      // The same operation on a line that is not resident
      offer(SRC_STASH, ops[k], make_line(set + 1, 200 + k), 2, 0, 0);
      drain(300);
    end

    // Hinted writes that allocate in a full set of their class, so they take
    // valid and dirty victims
    for (int n = 0; n < NUM_WAYS + 4; n++) begin
      offer(SRC_STASH, OP_STASH_WR, make_line(set + 2, 300 + n), 2, 0, 0);
      if (n % 3 == 0) send(n % NUM_CORES, REQ_RD_UNIQUE, make_line(set + 2, 400 + n), 2);
      drain(400);
    end

    // A hinted write whose class has its only way held waits for a way
    cfg_way_mask[3*NUM_WAYS+:NUM_WAYS] = NUM_WAYS'(1);
    trks.min_work = 60;
    trks.max_work = 60;
    send(0, REQ_RD_UNIQUE, make_line(set + 3, 500), 3);
    run_cycles(10);
    offer(SRC_STASH, OP_STASH_WR, make_line(set + 3, 501), 3, 0, 0);
    drain(1000);

    // Device operations among core requests, under class quotas and a small
    // return buffer
    set_masks_random();
    for (int c = 0; c < 4; c++) trks.quota[c] = 2 + ($urandom % 12);
    trks.min_work = 2;
    trks.max_work = 30;
    trks.rb_limit = 6;
    mutate_pct = 25;
    bubble_pct = 3;
    for (int n = 0; n < 3000; n++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (stim[c].size() < 2 && ($urandom % 100) < 30) random_request(c, 8, NUM_WAYS + 3);
      end
      if (auxq.size() < 2 && ($urandom % 100) < 30) begin
        offer(SRC_STASH, ops[$urandom%3], make_line(pool_set(), 1 + ($urandom % (NUM_WAYS + 3))),
              $urandom % 4, 0, 0);
      end
      cycle();
    end
    mutate_pct = 0;
    bubble_pct = 0;
    drain(4000);
    report_seen();
    if (seen_act[ACT_DEV_RD] == 0 || seen_act[ACT_DEV_MEM] == 0 || seen_act[ACT_STASH_HIT] == 0 ||
        seen_act[ACT_STASH_FILL] == 0 || seen_kind[RES_NO_WAY] == 0) begin
      fail("stash test did not reach every device action");
    end
  endtask

  task test_mnt();
    int set;
    int way;
    int ops [7];
    int srcs[7];
    ops[0] = OP_SW_CLEAN;
    ops[1] = OP_SW_INV;
    ops[2] = OP_SW_CLEAN_INV;
    ops[3] = OP_MNT_CLEAN;
    ops[4] = OP_MNT_INV;
    ops[5] = OP_MNT_CLEAN_INV;
    ops[6] = OP_SCRUB;
    for (int k = 0; k < 7; k++) srcs[k] = (k == 6) ? SRC_SCRUB : SRC_MNT;
    set_masks_all();
    trks.min_work = 1;
    trks.max_work = 4;
    start();
    set = 13;

    // Every operation, as a probe and with a tracker, on every holder case
    for (int k = 0; k < 7; k++) begin
      for (int probe = 0; probe < 2; probe++) begin
        for (int cvk = 0; cvk < 4; cvk++) begin
          for (int ex = 0; ex < 2; ex++) begin
            for (int d = 0; d < 2; d++) begin
              line_t line;
              line = make_line(set, 100 + k);
              place_line(line, cvk, ex, d, way);
              if (op_set_way(ops[k])) offer(srcs[k], ops[k], set_line(set), 0, way, probe);
              else offer(srcs[k], ops[k], line, 0, 0, probe);
              drain(300);
            end
          end
        end
        // An invalid way and a line that is not resident
        if (op_set_way(ops[k])) begin
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (e_state(tags.data[set+1][w]) != ST_VALID) begin
              offer(srcs[k], ops[k], set_line(set + 1), 0, w, probe);
              break;
            end
          end
        end else begin
          offer(srcs[k], ops[k], make_line(set + 1, 300 + k), 0, 0, probe);
        end
        drain(300);
      end
    end

    // A way that a tracker owns is waited for; a probe of it comes back
    trks.hold_work = 1;
    send(0, REQ_RD_UNIQUE, make_line(set + 2, 400), 1);
    run_cycles(12);
    trks.hold_work = 0;
    way = -1;
    for (int i = 0; i < TRK_NUM; i++)
      if (trks.t[i].own && trks.t[i].own_set == set + 2) way = trks.t[i].own_way;
    if (way < 0) fail("setup: no owned way");
    offer(SRC_MNT, OP_SW_CLEAN_INV, set_line(set + 2), 0, way, 1);
    offer(SRC_SCRUB, OP_SCRUB, set_line(set + 2), 0, way, 0);
    run_cycles(30);
    for (int i = 0; i < TRK_NUM; i++) if (trks.t[i].st == T_WORK) trks.t[i].retire_at = now;
    drain(1000);

    // A line operation by address meets a tracker of its line and chains
    trks.min_work = 30;
    trks.max_work = 30;
    send(1 % NUM_CORES, REQ_RD_UNIQUE, make_line(set + 3, 500), 1);
    run_cycles(6);
    offer(SRC_MNT, OP_MNT_CLEAN_INV, make_line(set + 3, 500), 0, 0, 0);
    offer(SRC_MNT, OP_MNT_INV, make_line(set + 3, 500), 0, 0, 1);
    drain(1000);

    // A walk over every set and way of a range acts only inside it
    trks.min_work = 1;
    trks.max_work = 4;
    for (int n = 0; n < NUM_WAYS; n++) begin
      send(n % NUM_CORES, REQ_RD_UNIQUE, make_line(set + 4, 600 + n), 1);
    end
    drain(1000);
    range_v = 1;
    range_first = make_line(set + 4, 600 + NUM_WAYS / 4);
    range_last = make_line(set + 4, 600 + NUM_WAYS / 2);
    for (int w = 0; w < NUM_WAYS; w++)
      offer(SRC_MNT, OP_SW_CLEAN_INV, set_line(set + 4), 0, w, w % 2);
    drain(2000);
    range_v = 0;
    report_seen();
    $display("[tb_kl_pipe] probes back %0d, probes that wrote their tag %0d, out of range %0d",
             probe_retries, probe_writes, out_of_range);
    if (seen_act[ACT_MNT_CLEAN] == 0 || seen_act[ACT_MNT_INV] == 0 || seen_act[ACT_MNT_FLUSH] == 0 ||
        seen_act[ACT_SCRUB] == 0 || seen_kind[RES_MNT] == 0 || seen_kind[RES_NO_WAY] == 0 ||
        seen_kind[RES_CHAIN] == 0 || probe_retries == 0 || probe_writes == 0 || out_of_range == 0) begin
      fail("maintenance test did not reach every case");
    end
  endtask

  // Random aux operation on the line pool: stash, maintenance by address or
  // by set and way, probes and scrub
  function void random_aux();
    int r;
    int set;
    line_t line;
    set = pool_set();
    line = make_line(set, 1 + ($urandom % (NUM_WAYS + 3)));
    r = $urandom % 100;
    if (r < 25) begin
      int op;
      op = (r < 8) ? OP_DEV_RD : (r < 16) ? OP_DEV_WR : OP_STASH_WR;
      offer(SRC_STASH, op, line, $urandom % 4, 0, 0);
    end else if (r < 55) begin
      offer(SRC_MNT, OP_SW_CLEAN + ($urandom % 3), set_line(set), 0, $urandom % NUM_WAYS,
            ($urandom % 100) < 70);
    end else if (r < 80) begin
      offer(SRC_MNT, OP_MNT_CLEAN + ($urandom % 3), line, 0, 0, ($urandom % 100) < 70);
    end else begin
      offer(SRC_SCRUB, OP_SCRUB, set_line(set), 0, $urandom % NUM_WAYS, ($urandom % 100) < 70);
    end
  endfunction

  task test_aux_random(int cycles);
    set_masks_random();
    for (int c = 0; c < 4; c++) trks.quota[c] = 2 + ($urandom % 12);
    bubble_pct = 3;
    mutate_pct = 25;
    trks.fill_fail_pct = 5;
    trks.rb_limit = 6;
    trks.max_work = 30;
    busy_probe = 1;
    start();
    range_v = 1;
    range_first = make_line(pool_set(), 3);
    range_last = make_line(pool_set(), NUM_WAYS);
    if (range_last < range_first) begin
      line_t t;
      t = range_first;
      range_first = range_last;
      range_last = t;
    end
    for (int n = 0; n < cycles; n++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (stim[c].size() < 2 && ($urandom % 100) < 30) random_request(c, 8, NUM_WAYS + 3);
      end
      if (auxq.size() < 3 && ($urandom % 100) < 35) random_aux();
      aux_urgent = ($urandom % 100) < 20;
      cycle();
    end
    bubble_pct = 0;
    mutate_pct = 0;
    aux_urgent = 0;
    drain(6000);
    range_v = 0;
    report_seen();
    $display("[tb_kl_pipe] probes back %0d, probes that wrote their tag %0d, out of range %0d",
             probe_retries, probe_writes, out_of_range);
    if (seen_kind[RES_MNT] == 0 || seen_kind[RES_MISS] == 0 || seen_kind[RES_CHAIN] == 0 ||
        seen_act[ACT_STASH_FILL] == 0 || seen_act[ACT_SCRUB] == 0 || probe_retries == 0) begin
      fail("random aux traffic did not reach every common case");
    end
  endtask

  // Reset in mid-traffic: the models restart with the design, requests stay queued
  task reset_mid_traffic();
    @(posedge clk);
    #0.1 rst_n = 1'b0;
    tags = new();
    trks = new();
    for (int c = 0; c < NUM_CORES; c++) bufm[c].delete();
    auxq.delete();
    turn_known = 0;
    p1_probe = 0;
    p1_way = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      occ[c] = 0;
      occ_lag[c] = 0;
    end
    for (int s = 0; s < STAGES; s++) hist_v[s] = 0;
    for (int s = 0; s < 5; s++) rec_v[s] = 0;
    exp5_v = 0;
    rs_wr_p5 = 0;
    rr_ptr = 0;
    age = 0;
    replay_bubble = 0;
    drop_prev = -1;
    nx_vic_valid = 0;
    nx_cmp_hit = 0;
    nx_evb_hit = 0;
    nx_occ_dec = 0;
    $display("[tb_kl_pipe] reset at cycle %0d with %0d lookups done", now, lookups);
    start();
  endtask

  task test_reset_mid();
    set_masks_random();
    bubble_pct = 3;
    mutate_pct = 25;
    trks.rb_limit = 6;
    start();
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 1200 + round * 37; n++) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          if (stim[c].size() < 2 && ($urandom % 100) < 50) random_request(c, 8, NUM_WAYS + 3);
        end
        cycle();
      end
      if (round < 2) begin
        reset_mid_traffic();
        trks.rb_limit = 6;
      end
    end
    bubble_pct = 0;
    mutate_pct = 0;
    drain(4000);
  endtask

  function void report_seen();
    $display("[tb_kl_pipe] kinds %p", seen_kind);
    $display("[tb_kl_pipe] actions %p", seen_act);
    $display("[tb_kl_pipe] errors %p", seen_err);
  endfunction

  task run_test(string name);
    int ok;
    int h_slice;
    int h_set;
    logic [63:0] h_tag;
    // Check the testbench hash against the worked examples of the specification
    hash_pa(44'h123_4567_8940, 3, 11, h_slice, h_set, h_tag);
    check_eq("hash example slice", h_slice, 5);
    check_eq("hash example set", h_set, 964);
    check_eq("hash example tag", h_tag, 64'h123456);
    hash_pa(44'hABC_DEF0_1240, 2, 8, h_slice, h_set, h_tag);
    check_eq("hash example slice", h_slice, 3);
    check_eq("hash example set", h_set, 18);
    ok = 1;
    case (name)
      "random": test_random(6000);
      "interlock": test_interlock();
      "throughput": test_throughput();
      "table": test_table();
      "chain_evb": test_chain_evb();
      "busy_hold": test_busy_hold();
      "replay": test_replay();
      "bank": test_bank();
      "rr": test_rr();
      "age": test_age();
      "reset_mid": test_reset_mid();
      "stash": test_stash();
      "mnt": test_mnt();
      "aux_random": test_aux_random(5000);
      default: begin
        fail($sformatf("unknown test %s", name));
        ok = 0;
      end
    endcase
    if (ok) $display("[tb_kl_pipe] test %s done at cycle %0d", name, now);
  endtask
endclass

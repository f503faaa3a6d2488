// Tracker testbench classes

package kl_trk_tb_pkg;

  localparam NUM_SLICES = 2;
  localparam NUM_SETS = 64;
  localparam NUM_WAYS = 8;
  localparam NUM_CORES = 4;

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  typedef virtual kl_trk_tb_if #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) tb_vif_t;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_W-1:0] line_t;

  // Core line states
  localparam int CS_I = 0;
  localparam int CS_S = 1;
  localparam int CS_E = 2;
  localparam int CS_M = 3;

  // Model tracker states
  localparam int MS_IDLE = 0;
  localparam int MS_LOOKUP = 1;
  localparam int MS_WAIT = 2;
  localparam int MS_READY = 3;
  localparam int MS_RUN = 4;

  localparam int WK_CHAIN = 0;
  localparam int WK_EVB = 1;
  localparam int WK_WAY = 2;

  function automatic line_data_t pattern(line_t line, int version);
    line_data_t d;
    for (int i = 0; i < LINE_BITS / 64; i++) begin
      d[i*64+:64] = {line[31:0], 8'(i), 24'(version)} ^ 64'h5a5a_0000_3c3c_0000;
    end
    return d;
  endfunction

  function automatic int line_set(line_t line);
    return int'(line[SLICE_BITS+:SET_W]);
  endfunction

  function automatic logic [TAG_W-1:0] line_tag(line_t line);
    return line[SLICE_BITS+SET_W+:TAG_W];
  endfunction

  function automatic line_t make_line(int set, int tag);
    line_t l;
    l = '0;
    l[SLICE_BITS+:SET_W] = set[SET_W-1:0];
    l[SLICE_BITS+SET_W+:TAG_W] = tag[TAG_W-1:0];
    return l;
  endfunction

  // Core request waiting at ingress
  class core_req;
    int core;
    int op;
    line_t line;
    int cls;
    int rid;
  endclass

  // Timed message toward a core
  class core_msg;
    int at;
    int kind;  // 0 data, 1 rsp down, 2 snoop
    int core;
    int op;
    int trk;
    int rid;
    bit err;
    line_t line;
    line_data_t data;
  endclass

  // Timed flit toward the slice
  class up_msg;
    int at;
    bit stray;
    int core;
    logic [URSP_W-1:0] rsp;
    bit is_data;
    int trk;
    line_data_t data;
  endclass

  // One lookup in the pipeline model
  class lookup;
    int trk;
    int seq;
    int p0;
    bit fresh;
    int exp_pred;
    int exp_pred_seq;
    bit exp_hit;
    bit [NUM_WAYS-1:0] busy;
  endclass

  // Model of one tracker
  class trk_state;
    int ms = MS_IDLE;
    int seq;
    int op;
    line_t line;
    int core;
    int rid;
    int cls;
    bit fresh;
    int wait_kind;
    int pred;
    int pred_seq;
    int wait_set;
    int wait_evb;
    int wait_evb_gen;
    int nw_count;
    int ready_at;
    bit replay;
    int alloc_at;
    int rechained_at = -1;
    int way_at = -100;
    // Flow
    int act;
    int kind;
    int way;
    logic [TE_DATA_W-1:0] entry;
    int data_op;
    bit vic_valid;
    line_t vic_line;
    bit vic_dirty;
    bit vic_evb;
    bit [NUM_CORES-1:0] vic_mask;
    bit vic_gone;
    int vic_left_at = -1;
    bit [NUM_CORES-1:0] snp_exp;
    bit [NUM_CORES-1:0] snp_seen;
    bit [NUM_CORES-1:0] snp_keep;
    bit snp_data;
    int snp_resp;
    bit exp_drsp;
    int drsp_op;
    bit got_drsp;
    bit got_ar;
    bit got_ealloc;
    int evb_idx;
    bit got_commit;
    bit vic_read;
    bit got_wr;
    bit got_wr_done;
    bit got_dout;
    bit got_crd;
    bit got_ack;
    bit got_tag;
    bit mem_err;
    line_data_t mem_data;
    bit got_occ;
    bit got_err;
    bit got_rbrel;
  endclass

  // Eviction-buffer entry
  class evb_entry;
    bit busy;
    int gen;
    line_t line;
    bit has_data;
    line_data_t data;
    bit committed;
    int free_at;
  endclass

  class trk_env;
    tb_vif_t vif;
    int cycle;
    int errors;
    string test;

    // Knobs
    int ready_pct = 80;
    line_t trace_line = '1;
    int ack_delay_max = 6;
    int mem_lat_min = 8;
    int mem_lat_max = 40;
    int mem_err_pct = 0;
    int replay_pct = 0;
    int snoop_delay_max = 6;
    bit ack_hold[NUM_CORES];
    bit align_r_udat;
    bit [NUM_WAYS-1:0] way_mask[16];

    // Directory, arrays and memory
    int dir_state[NUM_SETS][NUM_WAYS];
    logic [TAG_W-1:0] dir_tag[NUM_SETS][NUM_WAYS];
    bit dir_dirty[NUM_SETS][NUM_WAYS];
    bit dir_excl[NUM_SETS][NUM_WAYS];
    int dir_cls[NUM_SETS][NUM_WAYS];
    bit [NUM_CORES-1:0] dir_cv[NUM_SETS][NUM_WAYS];
    int owner[NUM_SETS][NUM_WAYS];
    line_data_t arr[NUM_SETS][NUM_WAYS];
    line_data_t golden[line_t];
    line_data_t mem[line_t];
    int version;

    // Cores
    int cst[NUM_CORES][line_t];
    int pend_op[NUM_CORES][line_t];
    int pend_rid[NUM_CORES][line_t];
    bit owes_ack[NUM_CORES][line_t];
    bit wb_buf[NUM_CORES][line_t];
    line_data_t wb_data[NUM_CORES][line_t];
    int out_count[NUM_CORES];
    int rid_next[NUM_CORES];
    core_req req_q[NUM_CORES][$];
    core_msg down_q[$];
    up_msg rsp_q[$];
    up_msg dat_q[$];
    up_msg dat_cur;
    bit dat_second;
    int rr_core;
    bit prev_block_valid;
    int prev_block_set;
    int prev_block_trk;

    // Trackers and lookups
    trk_state tm[TRK_NUM];
    int alloc_seq;
    lookup inflight[$];
    int set_last_p0[NUM_SETS];
    int tail_of[line_t];
    int tail_seq[line_t];

    // Neighbours
    evb_entry evb[EVB_NUM];
    int evb_gen;
    int d4_at[$];
    logic [DTAG_W-1:0] d4_tag[$];
    line_data_t d4_data[$];
    int done_at[$];
    int done_trk[$];
    int r_at[$];
    int r_trk[$];
    line_t r_line[$];
    bit r_err[$];
    int r_beat;
    int dout_pending;

    // Coverage
    int cov_act[32];
    int cov_kind[8];
    int cov_snp_data;
    int cov_vic_release;
    int cov_vic_wake;
    int cov_vic_snoop_data;
    int cov_vic_read;
    int cov_vic_drop;
    int cov_mem_err;
    int cov_sink_same;
    int cov_noway_same;
    int cov_chain_gone;
    int cov_upgrade_comp;
    int cov_block;
    int completed;
    int retire_cycle = -1;
    int rb_seen;
    int trk_proto_seen;
    int trk_proto_max;
    int snp_proto_seen;
    int snp_proto_max;
    int rb_done;
    int retire_set = -1;
    bit udat_hold[NUM_CORES];
    // Victim of the last P4, held against re-entry at P5
    bit hold_valid;
    bit hold_tail;
    line_t hold_line;
    int hold_trk;
    int hold_seq;

    function new(tb_vif_t vif, string test);
      this.vif = vif;
      this.test = test;
      for (int t = 0; t < TRK_NUM; t++) tm[t] = new();
      for (int e = 0; e < EVB_NUM; e++) evb[e] = new();
      for (int s = 0; s < NUM_SETS; s++) begin
        set_last_p0[s] = -100;
        for (int w = 0; w < NUM_WAYS; w++) begin
          dir_state[s][w] = ST_INVALID;
          owner[s][w] = -1;
          dir_cv[s][w] = '0;
        end
      end
      for (int c = 0; c < 16; c++) way_mask[c] = '1;
    endfunction

    function void fail(string msg);
      errors++;
      $display("[%0d] TRK CHECK FAILED: %s", cycle, msg);
    endfunction

    function line_data_t gold(line_t l);
      if (!golden.exists(l)) golden[l] = pattern(l, 0);
      return golden[l];
    endfunction

    function line_data_t memory(line_t l);
      if (!mem.exists(l)) mem[l] = pattern(l, 0);
      return mem[l];
    endfunction

    function int core_state(int c, line_t l);
      if (!cst[c].exists(l)) return CS_I;
      return cst[c][l];
    endfunction

    function bit pending(int c, line_t l);
      return pend_op[c].exists(l);
    endfunction

    function bit any_active();
      foreach (tm[t]) if (tm[t].ms != MS_IDLE) return 1;
      return 0;
    endfunction

    // Requests from the core models
    function bit core_issue(int c, int op, line_t l, int cls);
      core_req r;
      if (pending(c, l)) return 0;
      if (wb_buf[c].exists(l)) return 0;
      r = new();
      r.core = c;
      r.op = op;
      r.line = l;
      r.cls = cls;
      r.rid = rid_next[c];
      rid_next[c] = (rid_next[c] + 1) % 32;
      if (op == OP_WRITEBACK) begin
        wb_buf[c][l] = 1;
        wb_data[c][l] = gold(l);
        cst[c][l] = CS_I;
        pend_op[c][l] = op;
        pend_rid[c][l] = r.rid;
      end else if (op == OP_EVICT) begin
        cst[c][l] = CS_I;
      end else begin
        pend_op[c][l] = op;
        pend_rid[c][l] = r.rid;
        out_count[c]++;
      end
      req_q[c].push_back(r);
      return 1;
    endfunction

    // Store into a line held exclusively
    function void core_store(int c, line_t l);
      version++;
      golden[l] = pattern(l, version);
      cst[c][l] = CS_M;
    endfunction

    // Ingress: re-entries first, then cores round robin
    function bit set_busy(int s);
      return (cycle - set_last_p0[s]) <= 5;
    endfunction

    function void start_lookup(int t, bit fresh);
      lookup lk = new();
      lk.trk = t;
      lk.seq = tm[t].seq;
      lk.p0 = cycle;
      lk.fresh = fresh;
      inflight.push_back(lk);
      set_last_p0[line_set(tm[t].line)] = cycle;
      tm[t].ms = MS_LOOKUP;
    endfunction

    function void drive_ingress();
      bit took = 0;
      vif.ing_reent_take = 0;
      vif.ing_alloc_valid = 0;

      // Re-entry offer
      if (vif.trk_reent_valid) begin
        int t = vif.trk_reent_trk;
        if (tm[t].ms != MS_READY && tm[t].rechained_at == cycle) begin
          took = 0;
        end else if (tm[t].ms != MS_READY)
          fail($sformatf("re-entry offered for tracker %0d in state %0d (wait %0d pred %0d set %0d evb %0d)",
                         t, tm[t].ms, tm[t].wait_kind, tm[t].pred, tm[t].wait_set, tm[t].wait_evb));
        else if (prev_block_valid && prev_block_set == line_set(tm[t].line) && prev_block_trk != t)
          fail($sformatf("re-entry of %0d offered into a blocked set", t));
        else if (vif.trk_reent_line != tm[t].line || vif.trk_reent_replay != tm[t].replay)
          fail($sformatf("re-entry fields of tracker %0d", t));
        else begin
          foreach (tm[j]) begin
            if (j != t && tm[j].ms == MS_READY && tm[j].seq < tm[t].seq &&
                tm[j].ready_at <= cycle - 2 && !blocked(j))
              fail($sformatf("re-entry of %0d offered before older ready tracker %0d", t, j));
          end
          if (!set_busy(line_set(tm[t].line))) begin
            vif.ing_reent_take = 1;
            tm[t].replay = 0;
            start_lookup(t, 0);
            took = 1;
          end
        end
      end
      if (took) return;

      // Fresh requests
      for (int k = 0; k < NUM_CORES; k++) begin
        int c = (rr_core + k) % NUM_CORES;
        core_req r;
        int pool;
        int t;
        int s;
        if (req_q[c].size() == 0) continue;
        r = req_q[c][0];
        s = line_set(r.line);
        pool = (r.op == OP_WRITEBACK || r.op == OP_EVICT) ? POOL_WB : POOL_GEN;
        if (!vif.trk_free_valid[pool]) continue;
        if (pool == POOL_GEN && !vif.trk_cls_open[r.cls]) continue;
        if (set_busy(s)) continue;
        if (vif.trk_set_block_valid && vif.trk_set_block_set == s) continue;
        t = vif.trk_free_idx[pool*TRK_W+:TRK_W];
        void'(req_q[c].pop_front());
        rr_core = (c + 1) % NUM_CORES;
        check_alloc(t, pool);
        vif.ing_alloc_valid = 1;
        vif.ing_alloc_trk = t;
        vif.ing_alloc_pool = pool;
        vif.ing_alloc_op = r.op;
        vif.ing_alloc_src = SRC_CORE;
        vif.ing_alloc_line = r.line;
        vif.ing_alloc_cls = r.cls;
        vif.ing_alloc_core = r.core;
        vif.ing_alloc_rid = r.rid;
        vif.ing_alloc_way = '0;
        tm[t] = new();
        tm[t].seq = ++alloc_seq;
        tm[t].op = r.op;
        tm[t].line = r.line;
        tm[t].core = r.core;
        tm[t].rid = r.rid;
        tm[t].cls = r.cls;
        tm[t].alloc_at = cycle;
        start_lookup(t, 1);
        break;
      end
    endfunction

    // The offer was chosen a cycle earlier, under the block of that cycle
    function bit blocked(int t);
      bit now = vif.trk_set_block_valid && vif.trk_set_block_set == line_set(tm[t].line) &&
          vif.trk_set_block_trk != t;
      bit earlier = prev_block_valid && prev_block_set == line_set(tm[t].line) &&
          prev_block_trk != t;
      return now || earlier;
    endfunction

    function void check_alloc(int t, int pool);
      int lo = (pool == POOL_GEN) ? TRK_GEN_BASE : ((pool == POOL_WB) ? TRK_WB_BASE : TRK_SNP_BASE);
      int n = (pool == POOL_GEN) ? TRK_GEN_NUM : ((pool == POOL_WB) ? TRK_WB_NUM : TRK_SNP_NUM);
      if (t < lo || t >= lo + n) fail($sformatf("offered tracker %0d outside pool %0d", t, pool));
      if (tm[t].ms != MS_IDLE) fail($sformatf("offered tracker %0d is in use", t));
    endfunction

    // Offers and quotas follow the trackers in use
    function void check_offers();
      int used[16];
      bit free_any[3];
      foreach (tm[t]) begin
        int pool = (t < TRK_WB_BASE) ? POOL_GEN : ((t < TRK_SNP_BASE) ? POOL_WB : POOL_SNP);
        if (tm[t].ms == MS_IDLE) free_any[pool] = 1;
        else if (pool == POOL_GEN) used[tm[t].cls]++;
      end
      for (int p = 0; p < 3; p++) begin
        if (vif.trk_free_valid[p] != free_any[p])
          fail($sformatf("pool %0d offer %0b, model %0b", p, vif.trk_free_valid[p], free_any[p]));
      end
      // Owned ways follow the HIT and MISS results until retirement
      foreach (tm[t]) begin
        bit own = tm[t].ms == MS_RUN && tm[t].kind inside {RES_HIT, RES_MISS};
        if (vif.trk_own_valid[t] != own)
          fail($sformatf("tracker %0d ownership %0b, model %0b", t, vif.trk_own_valid[t], own));
        else if (own && (vif.trk_own_set[t*SET_W+:SET_W] != line_set(tm[t].line) ||
                         vif.trk_own_way[t*WAY_W+:WAY_W] != tm[t].way))
          fail($sformatf("tracker %0d owns the wrong way", t));
      end
      for (int c = 0; c < 16; c++) begin
        bit full = used[c] >= vif.cfg_quota[c*QUOTA_W+:QUOTA_W];
        bit open = free_any[POOL_GEN] && !full;
        if (vif.trk_cls_open[c] != open)
          fail($sformatf("class %0d open %0b, model %0d in use, general offer %0b", c,
                         vif.trk_cls_open[c], used[c], free_any[POOL_GEN]));
      end
    endfunction

    // Pipeline model: compare at P1, check at P2, decide at P4
    function void drive_pipeline();
      vif.pipe_cmp_valid_p1 = 0;
      vif.pipe_res_valid_p4 = 0;
      foreach (inflight[i]) begin
        lookup lk = inflight[i];
        int age = cycle - lk.p0;
        if (age == 1) begin
          int s = line_set(tm[lk.trk].line);
          vif.pipe_cmp_valid_p1 = 1;
          vif.pipe_cmp_line_p1 = tm[lk.trk].line;
          vif.pipe_cmp_trk_p1 = lk.trk;
          lk.exp_hit = 0;
          if (tail_of.exists(tm[lk.trk].line)) begin
            int p = tail_of[tm[lk.trk].line];
            if (p != lk.trk && tm[p].ms != MS_IDLE && tm[p].seq == tail_seq[tm[lk.trk].line]) begin
              lk.exp_hit = 1;
              lk.exp_pred = p;
              lk.exp_pred_seq = tm[p].seq;
            end
          end
          for (int w = 0; w < NUM_WAYS; w++) lk.busy[w] = owner[s][w] >= 0;
        end
        if (age == 2 && lk.fresh) begin
          if (vif.trk_cmp_hit_p2 != lk.exp_hit ||
              (lk.exp_hit && vif.trk_cmp_pred_p2 != lk.exp_pred))
            fail($sformatf("compare for tracker %0d line %h: hit %0b pred %0d, model %0b %0d", lk.trk, tm[lk.trk].line,
                           vif.trk_cmp_hit_p2, vif.trk_cmp_pred_p2, lk.exp_hit, lk.exp_pred));
        end
        if (age == 4) decide(lk);
      end
      while (inflight.size() > 0 && cycle - inflight[0].p0 >= 4) void'(inflight.pop_front());
    endfunction

    function int evb_holding(line_t l);
      foreach (evb[e]) if (evb[e].busy && evb[e].line == l) return e;
      return -1;
    endfunction

    function logic [TE_DATA_W-1:0] pack_entry(int s, int w);
      logic [TE_DATA_W-1:0] e = '0;
      e[TE_TAG_LSB+:TAG_W] = dir_tag[s][w];
      e[TE_STATE_LSB+:ST_W] = dir_state[s][w];
      e[TE_DIRTY_BIT] = dir_dirty[s][w];
      e[TE_EXCL_BIT] = dir_excl[s][w];
      e[TE_CLS_LSB+:CLS_W] = dir_cls[s][w];
      e[TE_CV_LSB+:NUM_CORES] = dir_cv[s][w];
      return e;
    endfunction

    function void decide(lookup lk);
      trk_state m = tm[lk.trk];
      int s = line_set(m.line);
      int hit_way = -1;
      int kind;
      int act = ACT_NONE;
      bit [NUM_CORES-1:0] r = 1 << m.core;
      int ev = evb_holding(m.line);

      vif.pipe_res_valid_p4 = 1;
      vif.pipe_res_trk_p4 = lk.trk;
      vif.pipe_res_way_p4 = '0;
      vif.pipe_res_entry_p4 = '0;
      vif.pipe_res_data_op_p4 = DDAT_DATA_E;
      vif.pipe_res_snp_mask_p4 = '0;
      vif.pipe_res_vic_valid_p4 = 0;
      vif.pipe_res_vic_line_p4 = '0;
      vif.pipe_res_vic_dirty_p4 = 0;
      vif.pipe_res_vic_evb_p4 = 0;
      vif.pipe_res_vic_mask_p4 = '0;
      vif.pipe_res_vic_cls_p4 = '0;
      vif.pipe_res_pred_p4 = lk.exp_pred;
      vif.pipe_res_evb_p4 = ev < 0 ? 0 : ev;

      for (int w = 0; w < NUM_WAYS; w++) begin
        if (dir_state[s][w] != ST_INVALID && dir_tag[s][w] == line_tag(m.line)) hit_way = w;
      end

      if (lk.fresh && lk.exp_hit) kind = RES_CHAIN;
      else if (ev >= 0) kind = RES_EVB_WAIT;
      else if (!m.replay && replay_pct > 0 && ($urandom % 100) < replay_pct) kind = RES_REPLAY;
      else begin
        decide_flow(lk, m, s, hit_way, r, kind, act);
      end
      vif.pipe_res_kind_p4 = kind;
      vif.pipe_res_act_p4 = act;
      if (m.line == trace_line || (kind == RES_MISS && m.vic_line == trace_line))
        $display("[%0d] trace: result %0d act %0d for %0d (p0 %0d fresh %0b pred %0d) line %h",
                 cycle, kind, act, lk.trk, lk.p0, lk.fresh, lk.exp_pred, m.line);
      cov_kind[kind]++;
      if (lk.fresh && kind != RES_CHAIN) begin
        if (!tail_of.exists(m.line) || tm[tail_of[m.line]].ms == MS_IDLE ||
            tm[tail_of[m.line]].seq != tail_seq[m.line]) begin
          tail_of[m.line] = lk.trk;
          tail_seq[m.line] = m.seq;
        end
      end

      case (kind)
        RES_CHAIN: begin
          tail_of[m.line] = lk.trk;
          tail_seq[m.line] = m.seq;
          m.wait_kind = WK_CHAIN;
          m.pred = lk.exp_pred;
          m.pred_seq = lk.exp_pred_seq;
          if (tm[m.pred].ms == MS_IDLE || tm[m.pred].seq != m.pred_seq) begin
            cov_chain_gone++;
            make_ready(lk.trk);
          end else if (tm[m.pred].vic_gone && tm[m.pred].vic_valid &&
                       tm[m.pred].vic_line == m.line) begin
            // The predecessor let the victim line go after the compare
            make_ready(lk.trk);
            m.ready_at = cycle + 3;
            cov_vic_wake++;
          end else m.ms = MS_WAIT;
        end
        RES_EVB_WAIT: begin
          m.wait_kind = WK_EVB;
          m.wait_evb = ev;
          m.wait_evb_gen = evb[ev].gen;
          m.ms = MS_WAIT;
        end
        RES_REPLAY: begin
          m.replay = 1;
          make_ready(lk.trk);
        end
        RES_NO_WAY: begin
          bit any = 0;
          m.nw_count++;
          for (int w = 0; w < NUM_WAYS; w++) if (owner[s][w] >= 0) any = 1;
          m.wait_kind = WK_WAY;
          m.wait_set = s;
          if (retire_cycle == cycle && retire_set == s && !any) cov_noway_same++;
          if (!any) make_ready(lk.trk);
          else m.ms = MS_WAIT;
        end
        default: ;
      endcase
    endfunction

    function void make_ready(int t);
      tm[t].ms = MS_READY;
      tm[t].ready_at = cycle;
    endfunction

    // Lookup outcome from the contract's flow list
    function void decide_flow(lookup lk, trk_state m, int s, int hit_way, bit [NUM_CORES-1:0] r,
                              output int kind, output int act);
      bit [NUM_CORES-1:0] cv;
      bit [NUM_CORES-1:0] others;
      act = ACT_NONE;
      if (hit_way >= 0) begin
        kind = RES_HIT;
        cv = dir_cv[s][hit_way];
        others = cv & ~r;
        m.entry = pack_entry(s, hit_way);
        m.way = hit_way;
        vif.pipe_res_way_p4 = hit_way;
        vif.pipe_res_entry_p4 = m.entry;
        case (m.op)
          OP_RD_SHARED: begin
            if (dir_excl[s][hit_way] && others != 0) begin
              act = ACT_SNP_SHARED;
              m.data_op = DDAT_DATA_S;
              m.snp_exp = others;
            end else begin
              act = ACT_DATA;
              m.data_op = (others == 0) ? DDAT_DATA_E : DDAT_DATA_S;
              dir_cv[s][hit_way] = cv | r;
              dir_excl[s][hit_way] = (others == 0);
              p4_read(lk.trk, s, hit_way, m.data_op);
            end
          end
          OP_RD_UNIQUE, OP_UPGRADE: begin
            m.data_op = DDAT_DATA_E;
            if (others != 0) begin
              act = ACT_SNP_INV;
              m.snp_exp = others;
            end else if (m.op == OP_UPGRADE && (cv & r) != 0) begin
              act = ACT_COMP;
              dir_cv[s][hit_way] = r;
              dir_excl[s][hit_way] = 1;
            end else begin
              act = ACT_DATA;
              dir_cv[s][hit_way] = r;
              dir_excl[s][hit_way] = 1;
              p4_read(lk.trk, s, hit_way, m.data_op);
            end
          end
          OP_WRITEBACK: act = (dir_excl[s][hit_way] && cv == r) ? ACT_WB_GO : ACT_WB_STALE;
          default: begin
            act = ACT_EVICT;
            dir_cv[s][hit_way] = cv & ~r;
            if (cv == r) dir_excl[s][hit_way] = 0;
          end
        endcase
        vif.pipe_res_data_op_p4 = m.data_op;
        vif.pipe_res_snp_mask_p4 = m.snp_exp;
      end else if (m.op == OP_WRITEBACK || m.op == OP_EVICT) begin
        kind = RES_NOALLOC_MISS;
        act = (m.op == OP_WRITEBACK) ? ACT_WB_STALE : ACT_EVICT;
      end else begin
        int cand[$];
        int v = -1;
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (way_mask[m.cls][w] && !lk.busy[w]) cand.push_back(w);
        end
        foreach (cand[i]) if (v < 0 && dir_state[s][cand[i]] == ST_INVALID) v = cand[i];
        if (v < 0 && cand.size() > 0) v = cand[$urandom % cand.size()];
        if (v < 0) begin
          kind = RES_NO_WAY;
          act = ACT_WAIT;
          return;
        end
        kind = RES_MISS;
        act = ACT_FILL;
        m.way = v;
        m.data_op = DDAT_DATA_E;
        vif.pipe_res_way_p4 = v;
        vif.pipe_res_data_op_p4 = DDAT_DATA_E;
        if (dir_state[s][v] == ST_VALID) begin
          m.vic_valid = 1;
          m.vic_line = make_line(s, int'(dir_tag[s][v]));
          m.vic_dirty = dir_dirty[s][v];
          m.vic_mask = dir_cv[s][v];
          m.vic_evb = dir_dirty[s][v] || (dir_excl[s][v] && dir_cv[s][v] != 0);
          m.snp_exp = m.vic_mask;
          vif.pipe_res_vic_valid_p4 = 1;
          vif.pipe_res_vic_line_p4 = m.vic_line;
          vif.pipe_res_vic_dirty_p4 = m.vic_dirty;
          vif.pipe_res_vic_evb_p4 = m.vic_evb;
          vif.pipe_res_vic_mask_p4 = m.vic_mask;
          vif.pipe_res_vic_cls_p4 = dir_cls[s][v];
          hold_valid = 1;
          hold_line = m.vic_line;
          hold_trk = lk.trk;
          hold_seq = m.seq;
        end
        dir_state[s][v] = ST_PENDING;
        dir_tag[s][v] = line_tag(m.line);
        dir_dirty[s][v] = 0;
        dir_excl[s][v] = 0;
        dir_cls[s][v] = m.cls;
        dir_cv[s][v] = '0;
      end
      if (kind == RES_HIT || kind == RES_MISS) owner[s][m.way] = lk.trk;
      m.act = act;
      m.kind = kind;
      m.ms = MS_RUN;
      m.nw_count = 0;
      m.way_at = cycle;
      m.exp_drsp = act inside {ACT_COMP, ACT_WB_GO, ACT_WB_STALE};
      m.drsp_op = (act == ACT_COMP) ? DRSP_COMP : ((act == ACT_WB_GO) ? DRSP_WB_GO : DRSP_WB_STALE);
      cov_act[act]++;
    endfunction

    // P4 hit read, seen at D4 four cycles later
    function void p4_read(int t, int s, int w, int op);
      logic [DTAG_W-1:0] tag = '0;
      tag[DT_KIND_LSB+:DK_W] = DK_CORE;
      tag[DT_TRK_LSB+:TRK_W] = t;
      tag[DT_DEST_LSB+:DOUT_DEST_W] = tm[t].core;
      tag[DT_OP_BIT] = op;
      tag[DT_RID_LSB+:MSG_RID_W] = tm[t].rid;
      tag[DT_HIT_BIT] = 1;
      d4_at.push_back(cycle + 4);
      d4_tag.push_back(tag);
      d4_data.push_back(arr[s][w]);
    endfunction

    // Retirement: check what the tracker owed, then wake its waiters
    function void on_retire(int t);
      trk_state m = tm[t];
      int s = line_set(m.line);
      bit owned = m.kind inside {RES_HIT, RES_MISS} && m.ms == MS_RUN;
      if (m.line == trace_line || (m.vic_valid && m.vic_line == trace_line))
        $display("[%0d] trace: retire %0d line %h", cycle, t, m.line);
      if (m.ms != MS_RUN) begin
        fail($sformatf("tracker %0d retired in state %0d", t, m.ms));
        return;
      end
      case (m.act)
        ACT_DATA: if (!m.got_ack) fail($sformatf("tracker %0d retired before COMP_ACK", t));
        ACT_COMP: if (!m.got_drsp || !m.got_ack) fail($sformatf("tracker %0d COMP flow open", t));
        ACT_SNP_SHARED, ACT_SNP_INV: begin
          if (m.snp_seen != m.snp_exp || !m.got_ack || !m.got_tag)
            fail($sformatf("tracker %0d snoop flow open (seen %b of %b, ack %0b, tag %0b)", t,
                           m.snp_seen, m.snp_exp, m.got_ack, m.got_tag));
          if (m.snp_data && !m.got_wr_done) fail($sformatf("tracker %0d snoop data not stored", t));
          if (!m.got_crd && !m.got_drsp) fail($sformatf("tracker %0d never answered", t));
          if (upgrade_comp(t)) begin
            rb_done++;
            if (rb_seen < rb_done) fail($sformatf("tracker %0d kept its return-buffer entry", t));
          end
        end
        ACT_FILL: begin
          if (!m.got_ar || !m.got_dout || !m.got_ack || !m.got_tag)
            fail($sformatf("tracker %0d fill open (ar %0b dout %0b ack %0b tag %0b)", t, m.got_ar,
                           m.got_dout, m.got_ack, m.got_tag));
          if (!m.mem_err && !m.got_wr_done) fail($sformatf("tracker %0d fill not written", t));
          if (m.mem_err && (!m.got_occ || !m.got_err))
            fail($sformatf("tracker %0d memory error not reported", t));
          if (m.vic_evb && !m.got_commit) fail($sformatf("tracker %0d victim not committed", t));
          if (m.snp_seen != m.snp_exp) fail($sformatf("tracker %0d back-invalidation open", t));
        end
        ACT_WB_GO: if (!m.got_drsp || !m.got_wr_done || !m.got_tag)
          fail($sformatf("tracker %0d write-back open (drsp %0b done %0b tag %0b)", t, m.got_drsp,
                         m.got_wr_done, m.got_tag));
        ACT_WB_STALE: if (!m.got_drsp) fail($sformatf("tracker %0d WB_STALE not sent", t));
        default: ;
      endcase
      if (owned && owner[s][m.way] == t) owner[s][m.way] = -1;
      if (owned) begin
        retire_cycle = cycle;
        retire_set = s;
      end
      completed++;

      // Wake waiters
      foreach (tm[j]) begin
        if (tm[j].ms != MS_WAIT) continue;
        if (tm[j].wait_kind == WK_CHAIN && tm[j].pred == t && tm[j].pred_seq == m.seq)
          make_ready(j);
        if (tm[j].wait_kind == WK_WAY && owned && tm[j].wait_set == s) make_ready(j);
      end
      m.ms = MS_IDLE;
    endfunction

    function void finish_entry_check(int t, logic [TE_DATA_W-1:0] got);
      trk_state m = tm[t];
      logic [TE_DATA_W-1:0] exp = m.entry;
      bit [NUM_CORES-1:0] r = 1 << m.core;
      case (m.act)
        ACT_FILL: begin
          exp = '0;
          exp[TE_TAG_LSB+:TAG_W] = line_tag(m.line);
          exp[TE_STATE_LSB+:ST_W] = m.mem_err ? ST_INVALID : ST_VALID;
          exp[TE_EXCL_BIT] = !m.mem_err;
          exp[TE_CLS_LSB+:CLS_W] = m.cls;
          exp[TE_CV_LSB+:NUM_CORES] = m.mem_err ? '0 : r;
        end
        ACT_SNP_SHARED: begin
          exp[TE_DIRTY_BIT] = m.entry[TE_DIRTY_BIT] | m.snp_data;
          exp[TE_EXCL_BIT] = (m.snp_keep & ~r) == 0;
          exp[TE_CV_LSB+:NUM_CORES] = m.snp_keep | r;
        end
        ACT_SNP_INV: begin
          exp[TE_DIRTY_BIT] = m.entry[TE_DIRTY_BIT] | m.snp_data;
          exp[TE_EXCL_BIT] = 1;
          exp[TE_CV_LSB+:NUM_CORES] = r;
        end
        ACT_WB_GO: begin
          exp[TE_DIRTY_BIT] = 1;
          exp[TE_EXCL_BIT] = 0;
          exp[TE_CV_LSB+:NUM_CORES] = m.entry[TE_CV_LSB+:NUM_CORES] & ~r;
        end
        default: fail($sformatf("tracker %0d finish write for action %0d", t, m.act));
      endcase
      if (got !== exp) fail($sformatf("tracker %0d finish entry %h, model %h", t, got, exp));
    endfunction

    function void apply_entry(int s, int w, logic [TE_DATA_W-1:0] e);
      dir_tag[s][w] = e[TE_TAG_LSB+:TAG_W];
      dir_state[s][w] = e[TE_STATE_LSB+:ST_W];
      dir_dirty[s][w] = e[TE_DIRTY_BIT];
      dir_excl[s][w] = e[TE_EXCL_BIT];
      dir_cls[s][w] = e[TE_CLS_LSB+:CLS_W];
      dir_cv[s][w] = e[TE_CV_LSB+:NUM_CORES];
    endfunction

    // Behavioural neighbours, sampled and driven once per cycle
    function bit coin(int pct);
      return ($urandom % 100) < pct;
    endfunction

    function void observe();
      // Retirements first: the model frees what retires in this cycle
      if (vif.trk_retire_valid) on_retire(vif.trk_retire_idx);

      // Evb reservation, writes and commits
      if (vif.trk_evb_alloc_valid && vif.evb_alloc_ready) begin
        int e = vif.evb_alloc_idx;
        int t = find_ealloc(vif.trk_evb_alloc_line);
        if (t < 0) fail("eviction-buffer reservation nobody expected");
        else begin
          tm[t].got_ealloc = 1;
          tm[t].evb_idx = e;
        end
        evb[e].busy = 1;
        evb[e].gen = ++evb_gen;
        evb[e].line = vif.trk_evb_alloc_line;
        evb[e].has_data = 0;
        evb[e].committed = 0;
      end
      if (vif.trk_evb_wr_valid && vif.evb_trk_wr_ready) begin
        int e = vif.trk_evb_wr_idx;
        if (!evb[e].busy) fail($sformatf("write to idle eviction-buffer entry %0d", e));
        if (vif.trk_evb_wr_data !== gold(evb[e].line))
          fail($sformatf("victim snoop data for entry %0d differs from the line", e));
        evb[e].has_data = 1;
        evb[e].data = vif.trk_evb_wr_data;
        cov_vic_snoop_data++;
      end
      if (vif.trk_evb_commit_valid) begin
        int e = vif.trk_evb_commit_idx;
        int t = owner_of_evb(e);
        if (t < 0) fail($sformatf("commit of entry %0d without a tracker", e));
        else tm[t].got_commit = 1;
        if (vif.trk_evb_commit_drop) begin
          cov_vic_drop++;
          if (gold(evb[e].line) !== memory(evb[e].line))
            fail($sformatf("entry %0d dropped but memory is stale", e));
        end else begin
          if (!evb[e].has_data) fail($sformatf("entry %0d committed without data", e));
          else if (evb[e].data !== gold(evb[e].line))
            fail($sformatf("entry %0d committed with wrong data", e));
          mem[evb[e].line] = evb[e].data;
        end
        evb[e].committed = 1;
        evb[e].free_at = cycle + 5 + ($urandom % 40);
      end

      // Memory reads
      if (vif.trk_ar_valid && vif.axim_ar_ready) begin
        int t = vif.trk_ar_id;
        if (tm[t].ms != MS_RUN || tm[t].act != ACT_FILL || tm[t].got_ar ||
            vif.trk_ar_line != tm[t].line)
          fail($sformatf("unexpected read request from tracker %0d", t));
        tm[t].got_ar = 1;
        r_at.push_back(cycle + mem_lat_min + ($urandom % (mem_lat_max - mem_lat_min + 1)));
        r_trk.push_back(t);
        r_line.push_back(vif.trk_ar_line);
        r_err.push_back(coin(mem_err_pct));
      end

      // Array reads and writes
      if (vif.trk_dat_rd_valid && vif.dat_trk_rd_ready) begin
        logic [DTAG_W-1:0] tag = vif.trk_dat_rd_tag;
        int t = tag[DT_TRK_LSB+:TRK_W];
        int s = vif.trk_dat_rd_set;
        int w = vif.trk_dat_rd_way;
        if (s != line_set(tm[t].line) || w != tm[t].way)
          fail($sformatf("tracker %0d array read of the wrong way", t));
        if (tag[DT_KIND_LSB+:DK_W] == DK_EVB) begin
          if (!tm[t].vic_dirty || tm[t].snp_data || tag[DT_EVB_LSB+:EVB_W] != tm[t].evb_idx)
            fail($sformatf("tracker %0d victim read not expected", t));
          tm[t].vic_read = 1;
          cov_vic_read++;
        end else begin
          if (tm[t].act == ACT_SNP_SHARED && (tm[t].snp_keep & ~(1 << tm[t].core)) == 0)
            tm[t].data_op = DDAT_DATA_E;
          if (tag[DT_DEST_LSB+:DOUT_DEST_W] != tm[t].core || tag[DT_RID_LSB+:MSG_RID_W] != tm[t].rid
              || tag[DT_OP_BIT] != tm[t].data_op)
            fail($sformatf("tracker %0d data read tag %h", t, tag));
          if (tm[t].snp_resp != $countones(tm[t].snp_exp) || (tm[t].snp_data && !tm[t].got_wr_done))
            fail($sformatf("tracker %0d read the array before its snoops ended", t));
          tm[t].got_crd = 1;
        end
        d4_at.push_back(cycle + 4);
        d4_tag.push_back(tag);
        d4_data.push_back(arr[s][w]);
      end
      if (vif.trk_dat_wr_valid && vif.dat_trk_wr_ready) begin
        int t = vif.trk_dat_wr_trk;
        int s = vif.trk_dat_wr_set;
        int w = vif.trk_dat_wr_way;
        if (s != line_set(tm[t].line) || w != tm[t].way)
          fail($sformatf("tracker %0d array write of the wrong way", t));
        // A fill writes what memory returned. The requester may already have
        // stored to its forwarded copy, which the line's newest value shows.
        if (vif.trk_dat_wr_data !== (tm[t].act == ACT_FILL ? tm[t].mem_data : gold(tm[t].line)))
          fail($sformatf("tracker %0d array write data differs from the line", t));
        if (tm[t].act == ACT_FILL && tm[t].vic_dirty && !tm[t].snp_data && !tm[t].vic_read)
          fail($sformatf("tracker %0d fill written before the victim was read", t));
        if (tm[t].mem_err) fail($sformatf("tracker %0d wrote a failed fill", t));
        arr[s][w] = vif.trk_dat_wr_data;
        tm[t].got_wr = 1;
        done_at.push_back(cycle + 2 + ($urandom % 3));
        done_trk.push_back(t);
      end

      // Finish writes
      if (vif.trk_tag_wr_valid && vif.tag_trk_wr_ready) begin
        int t = -1;
        foreach (tm[j])
        if (tm[j].ms == MS_RUN && line_set(tm[j].line) == vif.trk_tag_wr_set &&
            tm[j].way == vif.trk_tag_wr_way && tm[j].kind inside {RES_HIT, RES_MISS})
          t = j;
        if (t < 0) fail($sformatf("finish write to set %0d way %0d from no owner", vif.trk_tag_wr_set,
                                  vif.trk_tag_wr_way));
        else begin
          finish_entry_check(t, vif.trk_tag_wr_entry);
          apply_entry(vif.trk_tag_wr_set, vif.trk_tag_wr_way, vif.trk_tag_wr_entry);
          tm[t].got_tag = 1;
        end
      end

      // Data out
      // Data out, from the buffer or forwarded as memory returns the line
      if (vif.trk_dout_valid && vif.dout_trk_ready)
        line_out(vif.trk_dout_tag, vif.trk_dout_data, vif.trk_dout_err);
      if (vif.fwd_seen) line_out(vif.fwd_seen_tag, vif.fwd_seen_data, vif.fwd_seen_err);
      // Releases carry no tracker: count them against the upgrades that owe one
      if (vif.trk_rb_release) begin
        int owing = 0;
        rb_seen++;
        foreach (tm[j])
        if (tm[j].ms == MS_RUN && upgrade_comp(j) && tm[j].snp_resp == $countones(tm[j].snp_exp))
          owing++;
        if (rb_seen > rb_done + owing) fail("return-buffer release nobody owed");
      end

      // RSP down and snoops
      if (vif.slice_drsp_valid && vif.fab_drsp_ready) begin
        int t = vif.slice_drsp_flit[DRSP_TRK_LSB+:MSG_TRK_W];
        int op = vif.slice_drsp_flit[DRSP_OP_LSB+:DRSP_OP_W];
        core_msg msg = new();
        bit ok = tm[t].ms == MS_RUN && !tm[t].got_drsp &&
            (tm[t].exp_drsp ? op == tm[t].drsp_op :
             (tm[t].act == ACT_SNP_INV && op == DRSP_COMP &&
              tm[t].snp_resp == $countones(tm[t].snp_exp)));
        if (!ok || vif.slice_drsp_core != tm[t].core ||
            vif.slice_drsp_flit[DRSP_RID_LSB+:MSG_RID_W] != tm[t].rid)
          fail($sformatf("unexpected RSP down %0d from tracker %0d", op, t));
        if (op == DRSP_COMP && tm[t].act == ACT_SNP_INV) cov_upgrade_comp++;
        tm[t].got_drsp = 1;
        msg.at = cycle + 1;
        msg.kind = 1;
        msg.core = vif.slice_drsp_core;
        msg.op = op;
        msg.trk = t;
        msg.rid = vif.slice_drsp_flit[DRSP_RID_LSB+:MSG_RID_W];
        msg.line = tm[t].line;
        down_q.push_back(msg);
      end
      if (vif.slice_snp_valid && vif.fab_snp_ready) begin
        int t = vif.slice_snp_flit[SNP_TRK_LSB+:MSG_TRK_W];
        int c = vif.slice_snp_core;
        core_msg msg = new();
        line_t l = vif.slice_snp_flit[SNP_LINE_LSB+:MSG_LINE_W];
        bit vic = tm[t].act == ACT_FILL;
        int op = vif.slice_snp_flit[SNP_OP_LSB];
        if (tm[t].ms != MS_RUN || !tm[t].snp_exp[c] || tm[t].snp_seen[c] ||
            l != (vic ? tm[t].vic_line : tm[t].line) ||
            op != ((vic || tm[t].act == ACT_SNP_INV) ? SNP_INV : SNP_SHARED))
          fail($sformatf("unexpected snoop to core %0d from tracker %0d", c, t));
        if (vic && tm[t].vic_evb && !tm[t].got_ealloc)
          fail($sformatf("tracker %0d back-invalidated before reserving an entry", t));
        tm[t].snp_seen[c] = 1;
        msg.at = cycle + 1;
        msg.kind = 2;
        msg.core = c;
        msg.op = op;
        msg.trk = t;
        msg.line = l;
        down_q.push_back(msg);
      end

      // Events
      if (vif.trk_occ_dec_valid) begin
        int t = -1;
        foreach (tm[j]) if (tm[j].ms == MS_RUN && tm[j].mem_err && !tm[j].got_occ) t = j;
        if (t < 0 || vif.trk_occ_dec_cls != tm[t].cls) fail("occupancy decrement nobody owed");
        else tm[t].got_occ = 1;
      end
      if (vif.trk_err_valid && vif.trk_err_type == ERR_PROTOCOL) begin
        trk_proto_seen++;
        if (trk_proto_seen > trk_proto_max) fail("protocol error with no stray message");
        if (!(vif.trk_err_syn[3:0] inside {4'd2, 4'd4}) || vif.trk_err_set != 0 ||
            vif.trk_err_way != 0 || vif.trk_err_line != 0)
          fail($sformatf("protocol error logged with syndrome %h", vif.trk_err_syn));
      end else if (vif.trk_err_valid) begin
        int t = -1;
        if (vif.trk_err_type != ERR_MEM_RD) fail($sformatf("error type %0d", vif.trk_err_type));
        foreach (tm[j]) if (tm[j].ms == MS_RUN && tm[j].mem_err && !tm[j].got_err &&
                            tm[j].line == vif.trk_err_line) t = j;
        if (t < 0) fail("memory error logged for no tracker");
        else if (vif.trk_err_syn != 8'h02 || vif.trk_err_set != line_set(tm[t].line) ||
                 vif.trk_err_way != tm[t].way)
          fail($sformatf("memory error of tracker %0d logged as %h", t, vif.trk_err_syn));
        else tm[t].got_err = 1;
      end
      if (vif.snp_err_valid) begin
        snp_proto_seen++;
        if (vif.snp_err_type != ERR_PROTOCOL || snp_proto_seen > snp_proto_max ||
            vif.snp_err_syn[3:0] != 4'd3 || vif.snp_err_line != 0)
          fail("snoop engine logged an error with no stray response");
      end
      if (vif.trk_set_block_valid) begin
        int t = vif.trk_set_block_trk;
        if ((tm[t].ms == MS_IDLE || tm[t].nw_count < 4) && cycle - tm[t].way_at > 2)
          fail($sformatf("set block by tracker %0d after %0d failed attempts", t, tm[t].nw_count));
        cov_block++;
      end
    endfunction

    function bit upgrade_comp(int t);
      return tm[t].act == ACT_SNP_INV && tm[t].op == OP_UPGRADE && tm[t].entry[TE_CV_LSB+tm[t].core];
    endfunction

    function int find_ealloc(line_t l);
      foreach (tm[t])
      if (tm[t].ms == MS_RUN && tm[t].act == ACT_FILL && tm[t].vic_evb && !tm[t].got_ealloc &&
          tm[t].vic_line == l)
        return t;
      return -1;
    endfunction

    function int owner_of_evb(int e);
      foreach (tm[t])
      if (tm[t].ms == MS_RUN && tm[t].act == ACT_FILL && tm[t].got_ealloc && tm[t].evb_idx == e &&
          !tm[t].got_commit)
        return t;
      return -1;
    endfunction

    // Core side: deliver messages down, answer them up
    function void core_receive(core_msg msg);
      int c = msg.core;
      line_t l = msg.line;
      case (msg.kind)
        0: begin
          if (!pending(c, l) || !(pend_op[c][l] inside {OP_RD_SHARED, OP_RD_UNIQUE, OP_UPGRADE}))
            fail($sformatf("core %0d got data it did not ask for", c));
          if (!msg.err && msg.data !== gold(l))
            fail($sformatf("core %0d got stale data for line %h", c, l));
          if (msg.err) cst[c][l] = CS_I;
          else begin
            for (int o = 0; o < NUM_CORES; o++) begin
              if (o != c && core_state(o, l) inside {CS_E, CS_M})
                fail($sformatf("core %0d installs while core %0d holds the line exclusively", c, o));
              if (o != c && msg.op == DDAT_DATA_E && core_state(o, l) != CS_I)
                fail($sformatf("core %0d gets E while core %0d holds the line", c, o));
            end
            cst[c][l] = (msg.op == DDAT_DATA_E) ? CS_E : CS_S;
          end
          send_ack(c, msg.trk, l);
        end
        1: begin
          if (msg.op == DRSP_COMP) begin
            if (!pending(c, l) || pend_op[c][l] != OP_UPGRADE || core_state(c, l) != CS_S)
              fail($sformatf("core %0d got COMP without an upgrade held in S", c));
            cst[c][l] = CS_E;
            send_ack(c, msg.trk, l);
          end else begin
            if (!pending(c, l) || pend_op[c][l] != OP_WRITEBACK)
              fail($sformatf("core %0d got a write-back answer it did not ask for", c));
            if (msg.op == DRSP_WB_GO) begin
              if (!wb_buf[c].exists(l)) fail($sformatf("core %0d WB_GO without data", c));
              else queue_data(c, msg.trk, wb_data[c][l], 1 + ($urandom % 4));
            end
            wb_buf[c].delete(l);
            pend_op[c].delete(l);
          end
        end
        default: begin
          bit data = 0;
          bit shared = 0;
          up_msg u = new();
          if (owes_ack[c].exists(l)) fail($sformatf("core %0d snooped while it owes COMP_ACK", c));
          if (wb_buf[c].exists(l)) begin
            data = 1;
            wb_data[c][l] = gold(l);
          end else begin
            case (core_state(c, l))
              CS_M: begin
                data = 1;
                shared = msg.op == SNP_SHARED;
              end
              CS_E, CS_S: shared = msg.op == SNP_SHARED;
              default: ;
            endcase
            cst[c][l] = shared ? CS_S : CS_I;
          end
          if (data) tm[msg.trk].snp_data = 1;
          if (shared) tm[msg.trk].snp_keep[c] = 1;
          u.at = cycle + 1 + ($urandom % (snoop_delay_max + 1));
          u.core = c;
          u.rsp = '0;
          u.rsp[URSP_OP_LSB] = URSP_SNP_RESP;
          u.rsp[URSP_TRK_LSB+:MSG_TRK_W] = msg.trk;
          u.rsp[URSP_SHARED_BIT] = shared;
          u.rsp[URSP_DATA_BIT] = data;
          rsp_q.push_back(u);
          if (data) begin
            queue_data(c, msg.trk, gold(l), 1 + ($urandom % (snoop_delay_max + 1)));
            if (tm[msg.trk].act != ACT_FILL) cov_snp_data++;
          end
        end
      endcase
    endfunction

    function void send_ack(int c, int t, line_t l);
      up_msg u = new();
      owes_ack[c][l] = 1;
      u.at = ack_hold[c] ? 32'h7fff_ffff : cycle + 1 + ($urandom % (ack_delay_max + 1));
      u.core = c;
      u.rsp = '0;
      u.rsp[URSP_OP_LSB] = URSP_COMP_ACK;
      u.rsp[URSP_TRK_LSB+:MSG_TRK_W] = t;
      u.trk = t;
      u.data = '0;
      u.data[LINE_W-1:0] = l;
      rsp_q.push_back(u);
      pend_op[c].delete(l);
      out_count[c]--;
    endfunction

    function void release_acks(int c);
      ack_hold[c] = 0;
      foreach (rsp_q[i]) if (rsp_q[i].core == c && rsp_q[i].at == 32'h7fff_ffff) rsp_q[i].at = cycle;
    endfunction

    // Messages that no tracker expects
    function void stray_rsp(int c, int t, bit ack);
      up_msg u = new();
      u.at = cycle;
      u.core = c;
      u.stray = 1;
      u.rsp = '0;
      u.rsp[URSP_OP_LSB] = ack ? URSP_COMP_ACK : URSP_SNP_RESP;
      u.rsp[URSP_TRK_LSB+:MSG_TRK_W] = t;
      rsp_q.push_back(u);
    endfunction

    function void release_data(int c);
      udat_hold[c] = 0;
      foreach (dat_q[i]) if (dat_q[i].core == c && dat_q[i].at == 32'h7fff_ffff) dat_q[i].at = cycle;
    endfunction

    function void release_ack_line(int c, line_t l);
      foreach (rsp_q[i])
      if (rsp_q[i].core == c && rsp_q[i].at == 32'h7fff_ffff && rsp_q[i].data[LINE_W-1:0] == l)
        rsp_q[i].at = cycle;
    endfunction

    function void queue_data(int c, int t, line_data_t d, int delay);
      up_msg u = new();
      u.at = udat_hold[c] ? 32'h7fff_ffff : cycle + delay;
      u.core = c;
      u.is_data = 1;
      u.trk = t;
      u.data = d;
      dat_q.push_back(u);
    endfunction

    // Check a fill line toward the requester and queue its delivery
    function void line_out(logic [DTAG_W-1:0] tag, logic [LINE_BITS-1:0] data, logic err);
      int t = tag[DT_TRK_LSB+:TRK_W];
      core_msg msg = new();
      if (tm[t].act != ACT_FILL || tm[t].got_dout) fail($sformatf("tracker %0d extra line out", t));
      if (err != tm[t].mem_err) fail($sformatf("tracker %0d error flag", t));
      tm[t].got_dout = 1;
      msg.at = cycle + 2;
      msg.kind = 0;
      msg.core = tag[DT_DEST_LSB+:DOUT_DEST_W];
      msg.op = tag[DT_OP_BIT];
      msg.rid = tag[DT_RID_LSB+:MSG_RID_W];
      msg.trk = t;
      msg.err = err;
      msg.line = tm[t].line;
      msg.data = data;
      down_q.push_back(msg);
    endfunction

    // Ready signals apply to this cycle's requests, so they are chosen first
    function void drive_readies();
      vif.fab_drsp_ready = coin(ready_pct);
      vif.fab_snp_ready = coin(ready_pct);
      vif.tag_trk_wr_ready = coin(ready_pct);
      vif.dat_trk_rd_ready = coin(ready_pct);
      vif.dat_trk_wr_ready = coin(ready_pct);
      vif.dout_trk_ready = coin(ready_pct);
      vif.fwd_ready = coin(ready_pct);
      vif.axim_ar_ready = coin(ready_pct);
      vif.evb_trk_wr_ready = coin(ready_pct);
      vif.evb_alloc_ready = 0;
      for (int e = 0; e < EVB_NUM; e++) begin
        int idx = (e + cycle) % EVB_NUM;
        if (!evb[idx].busy) begin
          vif.evb_alloc_ready = coin(ready_pct);
          vif.evb_alloc_idx = idx;
          break;
        end
      end
    endfunction

    function void drive_neighbours();

      // Eviction-buffer frees
      vif.evb_free_valid = 0;
      foreach (evb[e]) begin
        if (evb[e].busy && evb[e].committed && evb[e].free_at <= cycle) begin
          vif.evb_free_valid = 1;
          vif.evb_free_idx = e;
          evb[e].busy = 0;
          foreach (tm[j])
          if (tm[j].ms == MS_WAIT && tm[j].wait_kind == WK_EVB && tm[j].wait_evb == e)
            make_ready(j);
          break;
        end
      end

      // D4 responses and write completions
      vif.dat_rsp_valid_d4 = 0;
      vif.dat_rsp_ue_d4 = 0;
      if (d4_at.size() > 0 && d4_at[0] <= cycle) begin
        logic [DTAG_W-1:0] tag = d4_tag.pop_front();
        line_data_t d = d4_data.pop_front();
        int t = tag[DT_TRK_LSB+:TRK_W];
        void'(d4_at.pop_front());
        vif.dat_rsp_valid_d4 = 1;
        vif.dat_rsp_tag_d4 = tag;
        vif.dat_rsp_data_d4 = d;
        if (tag[DT_KIND_LSB+:DK_W] == DK_EVB) begin
          int e = tag[DT_EVB_LSB+:EVB_W];
          evb[e].has_data = 1;
          evb[e].data = d;
        end else begin
          core_msg msg = new();
          msg.at = cycle + 2;
          msg.kind = 0;
          msg.core = tag[DT_DEST_LSB+:DOUT_DEST_W];
          msg.op = tag[DT_OP_BIT];
          msg.rid = tag[DT_RID_LSB+:MSG_RID_W];
          msg.trk = t;
          msg.line = tm[t].line;
          msg.data = d;
          down_q.push_back(msg);
        end
      end
      vif.dat_wr_done_valid = 0;
      if (done_at.size() > 0 && done_at[0] <= cycle) begin
        int t = done_trk.pop_front();
        void'(done_at.pop_front());
        vif.dat_wr_done_valid = 1;
        vif.dat_wr_done_trk = t;
        tm[t].got_wr_done = 1;
      end

      // Messages toward the cores
      for (int i = 0; i < down_q.size(); i++) begin
        if (down_q[i].at <= cycle) begin
          core_msg msg = down_q[i];
          down_q.delete(i);
          core_receive(msg);
          break;
        end
      end

      // RSP up, one flit per cycle
      vif.fab_ursp_valid = 0;
      foreach (rsp_q[i]) begin
        if (rsp_q[i].at <= cycle) begin
          up_msg u = rsp_q[i];
          rsp_q.delete(i);
          vif.fab_ursp_valid = 1;
          vif.fab_ursp_flit = u.rsp;
          vif.fab_ursp_core = u.core;
          if (u.stray) begin
            // Nothing in the model expects it
          end else if (u.rsp[URSP_OP_LSB] == URSP_COMP_ACK) begin
            int t = u.trk;
            owes_ack[u.core].delete(u.data[LINE_W-1:0]);
            tm[t].got_ack = 1;
          end else begin
            tm[u.rsp[URSP_TRK_LSB+:MSG_TRK_W]].snp_resp++;
          end
          break;
        end
      end

      // DAT up, the two beats of a line back to back
      drive_udat_and_r();
    endfunction

    function void drive_udat_and_r();
      bit dat_ready = 0;
      bit r_ready = 0;
      int di = -1;
      vif.fab_udat_valid = 0;
      vif.axim_r_valid = 0;
      if (dat_cur == null) begin
        foreach (dat_q[i]) if (di < 0 && dat_q[i].at <= cycle) di = i;
        dat_ready = di >= 0;
      end
      r_ready = r_beat == 1 || (r_at.size() > 0 && r_at[0] <= cycle);

      // Hold both until they can start together, to make them collide
      if (align_r_udat && r_beat == 0 && dat_cur == null && (dat_ready != r_ready)) begin
        if (r_ready && r_at[0] > cycle - 60) r_ready = 0;
        if (dat_ready && dat_q[di].at > cycle - 60) dat_ready = 0;
      end

      if (dat_cur != null) begin
        vif.fab_udat_valid = 1;
        vif.fab_udat_core = dat_cur.core;
        vif.fab_udat_flit = '0;
        vif.fab_udat_flit[UDAT_BEAT_BIT] = 1;
        vif.fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W] = dat_cur.trk;
        vif.fab_udat_flit[UDAT_DATA_LSB+:MSG_DATA_W] = dat_cur.data[BEAT_BITS+:BEAT_BITS];
        dat_cur = null;
      end else if (dat_ready) begin
        dat_cur = dat_q[di];
        dat_q.delete(di);
        vif.fab_udat_valid = 1;
        vif.fab_udat_core = dat_cur.core;
        vif.fab_udat_flit = '0;
        vif.fab_udat_flit[UDAT_BEAT_BIT] = 0;
        vif.fab_udat_flit[UDAT_TRK_LSB+:MSG_TRK_W] = dat_cur.trk;
        vif.fab_udat_flit[UDAT_DATA_LSB+:MSG_DATA_W] = dat_cur.data[0+:BEAT_BITS];
      end

      if (r_ready) begin
        int t = r_trk[0];
        line_data_t d = memory(r_line[0]);
        vif.axim_r_valid = 1;
        vif.axim_r_id = t;
        vif.axim_r_beat = r_beat;
        vif.axim_r_data = d[r_beat*BEAT_BITS+:BEAT_BITS];
        vif.axim_r_err = r_err[0];
        vif.axim_r_resp = r_err[0] ? 2'b10 : 2'b00;
        if (r_beat == 1) begin
          tm[t].mem_data = d;
          if (vif.fab_udat_valid && vif.fab_udat_flit[UDAT_BEAT_BIT]) cov_sink_same++;
          if (r_err[0]) begin
            tm[t].mem_err = 1;
            cov_mem_err++;
          end
          void'(r_at.pop_front());
          void'(r_trk.pop_front());
          void'(r_line.pop_front());
          void'(r_err.pop_front());
          r_beat = 0;
        end else r_beat = 1;
      end
    endfunction

    // Hold trackers ready for the last victim line behind its tracker, one
    // cycle after P4 and before this cycle's wake-ups
    function void hold_victim_line();
      if (!hold_valid) return;
      hold_valid = 0;
      foreach (tm[j]) begin
        if (tm[j].ms == MS_READY && tm[j].line == hold_line) begin
          tm[j].ms = MS_WAIT;
          tm[j].wait_kind = WK_CHAIN;
          tm[j].pred = hold_trk;
          tm[j].pred_seq = hold_seq;
          tm[j].rechained_at = cycle;
        end
      end
    endfunction

    // A victim with a chain keeps it, decided at P5 after this cycle's
    // retirements
    function void victim_tail();
      if (!hold_tail) return;
      hold_tail = 0;
      if (!tail_of.exists(hold_line) || tm[tail_of[hold_line]].ms == MS_IDLE ||
          tm[tail_of[hold_line]].seq != tail_seq[hold_line]) begin
        tail_of[hold_line] = hold_trk;
        tail_seq[hold_line] = hold_seq;
      end
    endfunction

    // One cycle: check registered outputs, observe transfers, drive inputs
    task step();
      @(negedge vif.clk);
      cycle++;
      hold_tail = hold_valid;
      hold_victim_line();
      check_offers();
      drive_readies();
      observe();
      victim_release();
      victim_tail();
      drive_neighbours();
      drive_pipeline();
      drive_ingress();
      check_bound();
      prev_block_valid = vif.trk_set_block_valid;
      prev_block_set = vif.trk_set_block_set;
      prev_block_trk = vif.trk_set_block_trk;
    endtask

    // A fill lets its victim line go once the victim has left its way: every
    // back-invalidation answered and the victim committed to the eviction
    // buffer or dropped. The snoop engine's answer to the tracker is not seen
    // here, so the release is checked against the cores' answers with a
    // window for the engine. From the release on, the tracker no longer
    // heads the victim line, and a request chained behind it for that line
    // goes ready. Its re-entry offer follows two cycles later.
    function void victim_release();
      foreach (tm[t]) begin
        trk_state m = tm[t];
        bit left;
        if (m.ms == MS_IDLE) continue;
        left = m.ms == MS_RUN && m.act == ACT_FILL && m.snp_resp == $countones(m.snp_exp) &&
            (!m.vic_evb || m.got_commit);
        if (left && m.vic_left_at < 0) m.vic_left_at = cycle;
        if (vif.trk_vic_gone[t] && !m.vic_gone) begin
          if (!left) fail($sformatf("tracker %0d lets its victim line go before the victim left", t));
          m.vic_gone = 1;
          if (m.vic_valid) begin
            cov_vic_release++;
            if (tail_of.exists(m.vic_line) && tail_of[m.vic_line] == t &&
                tail_seq[m.vic_line] == m.seq)
              tail_of.delete(m.vic_line);
            foreach (tm[j]) begin
              if (tm[j].ms == MS_WAIT && tm[j].wait_kind == WK_CHAIN && tm[j].pred == t &&
                  tm[j].pred_seq == m.seq && tm[j].line == m.vic_line) begin
                make_ready(j);
                tm[j].ready_at = cycle + 2;
                cov_vic_wake++;
              end
            end
          end
        end else if (left && !m.vic_gone && cycle - m.vic_left_at > 16) begin
          fail($sformatf("tracker %0d keeps its victim line 16 cycles after the victim left", t));
        end
      end
    endfunction

    function void check_bound();
      foreach (tm[t]) begin
        if (tm[t].ms != MS_IDLE && cycle - tm[t].alloc_at > 4000)
          fail($sformatf("tracker %0d active for more than 4000 cycles", t));
        if (tm[t].ms == MS_IDLE) tm[t].alloc_at = cycle;
      end
    endfunction

    task run_cycles(int n);
      repeat (n) step();
    endtask

    // Wait until every request is answered and every tracker retired
    task drain(int limit);
      int start = cycle;
      while (cycle - start < limit) begin
        bit busy = any_active() || rsp_q.size() > 0 || dat_q.size() > 0 || down_q.size() > 0;
        for (int c = 0; c < NUM_CORES; c++) if (req_q[c].size() > 0) busy = 1;
        if (!busy) begin
          if (rb_seen != rb_done) fail($sformatf("%0d return-buffer releases for %0d upgrades",
                                                 rb_seen, rb_done));
          return;
        end
        step();
      end
      fail("trackers did not drain");
      foreach (tm[t])
      if (tm[t].ms != MS_IDLE)
        $display("  tracker %0d state %0d act %0d line %h", t, tm[t].ms, tm[t].act, tm[t].line);
    endtask

    // Lines resident in the directory at the start
    function void preload(line_t l, int way, int cls, bit [NUM_CORES-1:0] cv, bit excl, bit dirty,
                          int holder_state);
      int s = line_set(l);
      dir_state[s][way] = ST_VALID;
      dir_tag[s][way] = line_tag(l);
      dir_cls[s][way] = cls;
      dir_cv[s][way] = cv;
      dir_excl[s][way] = excl;
      dir_dirty[s][way] = dirty;
      arr[s][way] = gold(l);
      if (!dirty) mem[l] = gold(l);
      else mem[l] = pattern(l, 999);
      for (int c = 0; c < NUM_CORES; c++) if (cv[c]) cst[c][l] = holder_state;
      if (holder_state == CS_M) begin
        version++;
        golden[l] = pattern(l, version);
      end
    endfunction

    // Random traffic from every core over a few sets
    task random_traffic(int n_cycles, int n_sets, int n_tags, int max_out, int store_pct);
      for (int k = 0; k < n_cycles; k++) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          line_t l;
          int st;
          if (!coin(30) || out_count[c] >= max_out || req_q[c].size() > 1) continue;
          l = make_line($urandom % n_sets, 1 + ($urandom % n_tags));

          // Revisit a line the core holds, so stores and write-backs follow
          if (coin(40)) begin
            line_t held[$];
            foreach (cst[c][h]) if (cst[c][h] != CS_I) held.push_back(h);
            if (held.size() > 0) l = held[$urandom % held.size()];
          end
          st = core_state(c, l);
          if (pending(c, l) || wb_buf[c].exists(l) || owes_ack[c].exists(l)) continue;
          case (st)
            CS_I: void'(core_issue(c, coin(50) ? OP_RD_SHARED : OP_RD_UNIQUE, l, c % 2));
            CS_S: void'(core_issue(c, coin(70) ? OP_UPGRADE : OP_EVICT, l, c % 2));
            CS_E: if (coin(store_pct)) core_store(c, l);
 else void'(core_issue(c, OP_EVICT, l, c % 2));
            default: void'(core_issue(c, OP_WRITEBACK, l, c % 2));
          endcase
        end
        step();
      end
    endtask

    function void report();
      $display("[tb] completed %0d transactions in %0d cycles", completed, cycle);
      $display("[tb] actions: data %0d comp %0d snp_shared %0d snp_inv %0d fill %0d wb_go %0d wb_stale %0d evict %0d",
               cov_act[ACT_DATA], cov_act[ACT_COMP], cov_act[ACT_SNP_SHARED], cov_act[ACT_SNP_INV],
               cov_act[ACT_FILL], cov_act[ACT_WB_GO], cov_act[ACT_WB_STALE], cov_act[ACT_EVICT]);
      $display("[tb] waits: chain %0d evb %0d no_way %0d replay %0d, chain after pred left %0d",
               cov_kind[RES_CHAIN], cov_kind[RES_EVB_WAIT], cov_kind[RES_NO_WAY],
               cov_kind[RES_REPLAY], cov_chain_gone);
      $display("[tb] victims: snoop data %0d array read %0d dropped %0d, memory errors %0d",
               cov_vic_snoop_data, cov_vic_read, cov_vic_drop, cov_mem_err);
      $display("[tb] snoop data on hits %0d, upgrade COMP after snoop %0d, R and DAT up together %0d",
               cov_snp_data, cov_upgrade_comp, cov_sink_same);
      $display("[tb] no-way with same-cycle retirement %0d, set block cycles %0d", cov_noway_same,
               cov_block);
      $display("[tb] victim lines released before retirement %0d, requests woken by it %0d",
               cov_vic_release, cov_vic_wake);
    endfunction

  endclass

endpackage

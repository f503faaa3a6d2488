// Scoreboard part for the memory bandwidth regulator, included inside kl_scoreboard

  // Register values as written over APB
  int mbw_cfg[KL_NUM_CLASSES];

  // Longest grant wait of each class seen in this run, for the retirement bound
  longint mbw_wait_max[KL_NUM_CLASSES];

  // Predicted counters of every slice
  longint mbw_rd[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint mbw_wr[KL_MAX_SLICES][KL_NUM_CLASSES];

  // Grants near a counter clear may land on either side of it
  longint mbw_rd_slack[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint mbw_wr_slack[KL_MAX_SLICES][KL_NUM_CLASSES];

  // Asks not yet granted, per slice and class
  int mbw_pending[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint mbw_oldest[KL_MAX_SLICES][KL_NUM_CLASSES];

  longint mbw_asks;
  longint mbw_grants;

  // Cycles by which a slice may take a counter clear before its APB write
  // completes, the most a slice-window access waits
  localparam longint MBW_CLEAR_LAG = 20;

  function void mbw_init();
    for (int c = 0; c < KL_NUM_CLASSES; c++) begin
      mbw_cfg[c] = KL_MBW_RESET;
      mbw_wait_max[c] = 0;
    end
    for (int s = 0; s < KL_MAX_SLICES; s++) begin
      for (int c = 0; c < KL_NUM_CLASSES; c++) begin
        mbw_pending[s][c] = 0;
        mbw_oldest[s][c] = -1;
        mbw_rd[s][c] = 0;
        mbw_wr[s][c] = 0;
        mbw_rd_slack[s][c] = 0;
        mbw_wr_slack[s][c] = 0;
      end
    end
    mbw_asks   = 0;
    mbw_grants = 0;
    kl_chk_limits_pkg::clear_mbw();
  endfunction

  function int mbw_rate(int value);
    return (value >> KL_MBW_RATE_LSB) & 'hFF;
  endfunction

  function int mbw_burst(int value);
    return (value >> KL_MBW_BURST_LSB) & 'h3F;
  endfunction

  function bit mbw_en(int value);
    return value[KL_MBW_EN_BIT];
  endfunction

  // Grant wait of one ask of a regulated class
  function longint mbw_wait_term(int value);
    longint per_line;
    if (!mbw_en(value)) return 0;
    per_line = (256 + mbw_rate(value)) / (mbw_rate(value) + 1);
    return longint'(TRK_NUM) * (2 * per_line + 20);
  endfunction

  // A write of REG_MBW whose access phase completed in cycle cyc
  function void mbw_write(int cls, int value, longint cyc);
    mbw_cfg[cls] = value & ((1 << (KL_MBW_EN_BIT + 1)) - 1) & ~('hC000);
    kl_chk_limits_pkg::mbw_setting(mbw_en(mbw_cfg[cls]), mbw_rate(mbw_cfg[cls]));
    if (mbw_wait_term(mbw_cfg[cls]) > mbw_wait_max[cls])
      mbw_wait_max[cls] = mbw_wait_term(mbw_cfg[cls]);
  endfunction

  // Longest grant wait of any class, for bounds that do not know the class
  function longint mbw_wait_any();
    longint most;
    most = 0;
    foreach (mbw_wait_max[c]) if (mbw_wait_max[c] > most) most = mbw_wait_max[c];
    return most;
  endfunction

  // SREG_CNT_CLEAR of one slice, whose APB write completed in cycle cyc. The
  // slice takes the clear up to MBW_CLEAR_LAG cycles earlier, so grants in
  // that stretch may be counted or not, and asks not yet granted will count.
  function void mbw_counters_cleared(int slice, longint cyc);
    kl_sb_slice s;
    s = slices[slice];
    for (int c = 0; c < KL_NUM_CLASSES; c++) begin
      mbw_rd[slice][c] = 0;
      mbw_wr[slice][c] = 0;
      mbw_rd_slack[slice][c] = 0;
      mbw_wr_slack[slice][c] = 0;
    end
    foreach (s.trk[t]) begin
      if (s.trk[t].state == KL_TS_IDLE || !s.trk[t].mbw_due) continue;
      mbw_rd[slice][s.trk[t].cls] += s.trk[t].mbw_rd_line;
      mbw_wr[slice][s.trk[t].cls] += s.trk[t].mbw_wr_line;
    end
    foreach (s.mbw_recent_cyc[i]) begin
      if (s.mbw_recent_cyc[i] < cyc - MBW_CLEAR_LAG) continue;
      mbw_rd_slack[slice][s.mbw_recent_cls[i]] += s.mbw_recent_rd[i];
      mbw_wr_slack[slice][s.mbw_recent_cls[i]] += s.mbw_recent_wr[i];
    end
  endfunction

  // Charge of a lookup result by the charge table: a read line for a fill or
  // a merge read, a write line for a victim that needs an eviction-buffer
  // entry or for a device write that goes to memory
  function void mbw_charge_of(kl_sb_trk t, output int rd, output int wr);
    bit victim_out;
    victim_out = t.vic_valid && (t.vic_dirty || (t.vic_exclusive && t.vic_cv != 0));
    rd = 0;
    wr = 0;
    if (t.kind == int'(RES_MISS)) begin
      if (is_read(t.op) || t.op == int'(OP_ATOMIC)) begin
        rd = 1;
        wr = victim_out;
      end else if (t.dev != null && t.dev.write) begin
        rd = !t.dev.full();
        wr = victim_out;
      end
    end else if (t.kind == int'(RES_NOALLOC_MISS) && t.dev != null) begin
      if (t.dev.write) wr = 1;
      else rd = 1;
    end
  endfunction

  // The ask of a tracker whose lookup decided work that touches memory
  function void mbw_ask(kl_sb_slice s, kl_sb_trk t, longint cyc);
    int rd;
    int wr;
    mbw_charge_of(t, rd, wr);
    if (rd + wr == 0) return;
    if (t.mbw_due)
      fail($sformatf("%s asks again at cycle %0d before its ask of cycle %0d was granted",
                     where_text(s.id, t.index), cyc, t.mbw_ask_cyc));
    t.mbw_due = 1;
    t.mbw_rd_line = rd;
    t.mbw_wr_line = wr;
    t.mbw_asks++;
    t.mbw_ask_cyc = cyc;
    mbw_asks++;
    if (mbw_pending[s.id][t.cls] == 0) mbw_oldest[s.id][t.cls] = cyc;
    mbw_pending[s.id][t.cls]++;
    mbw_rd[s.id][t.cls] += rd;
    mbw_wr[s.id][t.cls] += wr;
    note($sformatf("%0d: %s asks for %0d read and %0d write lines in class %0d", cyc,
                   where_text(s.id, t.index), rd, wr, t.cls));
  endfunction

  // A grant seen at the slice probes. Gives the class and charge the model
  // expects, or the probe's own when the tracker has no ask.
  function bit mbw_grant(int slice, longint cyc, int trk, int cls, int rd, int wr,
                         output int want_cls, output int want_lines);
    kl_sb_slice s;
    kl_sb_trk t;
    want_cls = cls;
    want_lines = rd + wr;
    if (slice >= num_slices || trk >= TRK_NUM) begin
      fail($sformatf("grant on slice %0d tracker %0d outside the build", slice, trk));
      return 0;
    end
    s = slices[slice];
    t = s.trk[trk];
    if (t.state == KL_TS_IDLE || !t.mbw_due) begin
      fail($sformatf("%s granted in class %0d for %0d read and %0d write lines with no ask (op %0d line %h state %0d, %0d asks before)",
                     where_text(slice, trk), cls, rd, wr, t.op, t.line, t.state, t.mbw_asks));
      return 0;
    end
    want_cls = t.cls;
    want_lines = t.mbw_rd_line + t.mbw_wr_line;
    if (cls != t.cls || rd != t.mbw_rd_line || wr != t.mbw_wr_line)
      fail($sformatf("%s (op %0d line %h) granted in class %0d for %0d read and %0d write lines, expected class %0d with %0d and %0d",
                     where_text(slice, trk), t.op, t.line, cls, rd, wr, t.cls, t.mbw_rd_line,
                     t.mbw_wr_line));
    t.mbw_due = 0;
    mbw_pending[slice][t.cls]--;
    if (t.mbw_ask_cyc == mbw_oldest[slice][t.cls]) mbw_find_oldest(slice, t.cls);
    if (t.mbw_rd_line != 0) t.mbw_rd_granted = 1;
    mbw_grants++;
    s.mbw_recent_cyc.push_back(cyc);
    s.mbw_recent_cls.push_back(t.cls);
    s.mbw_recent_rd.push_back(t.mbw_rd_line);
    s.mbw_recent_wr.push_back(t.mbw_wr_line);
    while (s.mbw_recent_cyc.size() != 0 && s.mbw_recent_cyc[0] < cyc - MBW_CLEAR_LAG) begin
      void'(s.mbw_recent_cyc.pop_front());
      void'(s.mbw_recent_cls.pop_front());
      void'(s.mbw_recent_rd.pop_front());
      void'(s.mbw_recent_wr.pop_front());
    end
    note($sformatf("%0d: %s granted", cyc, where_text(slice, trk)));
    if (t.dev != null) stash.try_perform(s, t, cyc);
    return 1;
  endfunction

  // A tracker retires only once its ask is granted
  function void mbw_retire(kl_sb_slice s, kl_sb_trk t, longint cyc);
    if (!t.mbw_due) return;
    fail($sformatf("%s (op %0d line %h) retires at cycle %0d with its ask of cycle %0d never granted",
                   where_text(s.id, t.index), t.op, t.line, cyc, t.mbw_ask_cyc));
    t.mbw_due = 0;
    mbw_pending[s.id][t.cls]--;
    mbw_find_oldest(s.id, t.cls);
  endfunction

  // A device write that goes to memory enters the eviction buffer only after
  // its grant
  function void mbw_check_write(kl_sb_slice s, longint line, longint cyc);
    foreach (s.trk[t]) begin
      kl_sb_trk trk;
      trk = s.trk[t];
      if (trk.state != KL_TS_IDLE && trk.dev != null && trk.kind == int'(RES_NOALLOC_MISS) &&
          trk.dev.write && trk.line == line && trk.mbw_due)
        fail($sformatf("slice %0d writes device line %h to memory at cycle %0d before the grant of tracker %0d",
                       s.id, line, cyc, t));
    end
  endfunction

  // Grant wait that the retirement bounds add for one tracker's last lookup,
  // and for a chain of trackers of any class
  function longint mbw_own_term(kl_sb_trk t);
    return (t.mbw_asks > 0) ? mbw_wait_max[t.cls] : 0;
  endfunction

  function longint mbw_chain_term(bit no_way);
    longint chain;
    longint term;
    chain = retire_bound / merge_fail_bound;
    term  = chain * mbw_wait_any() * ((atomics_seen || stash_refetches != 0) ? 2 : 1);
    if (no_way) term += (5 + TRK_NUM - 1) * mbw_wait_any();
    return term;
  endfunction

  function void mbw_summary();
    if (mbw_asks == 0 && mbw_grants == 0) return;
    $display("[SB] regulator: %0d asks, %0d grants, longest grant wait allowed %0d cycles", mbw_asks,
             mbw_grants, mbw_wait_any());
  endfunction

  // Cycle of the oldest ask not yet granted of a class in a slice
  function longint mbw_oldest_ask(int slice, int cls);
    return mbw_oldest[slice][cls];
  endfunction

  function void mbw_find_oldest(int slice, int cls);
    mbw_oldest[slice][cls] = -1;
    foreach (slices[slice].trk[t]) begin
      kl_sb_trk trk;
      trk = slices[slice].trk[t];
      if (trk.state == KL_TS_IDLE || !trk.mbw_due || trk.cls != cls) continue;
      if (mbw_oldest[slice][cls] < 0 || trk.mbw_ask_cyc < mbw_oldest[slice][cls])
        mbw_oldest[slice][cls] = trk.mbw_ask_cyc;
    end
  endfunction

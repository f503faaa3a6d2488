// Memory bandwidth regulator checker

class kl_mbw_checker;
  int num_slices;
  virtual kl_apb_if apb_vif;
  virtual kl_probe_if probe_vifs[];
  virtual kl_mem_if mem_vifs[];
  kl_scoreboard sb;
  longint cyc;
  int errors;
  int max_reports = 30;
  bit verbose;

  // Grants always reach the model, and checking can be turned off
  bit checking;

  // Settings in force in the slices, and writes still on their way there
  int cfg[KL_NUM_CLASSES];
  int next_cfg[$];
  int next_cls[$];
  longint next_cyc[$];

  // The same settings taken apart, and the classes with EN set
  bit cfg_en[KL_NUM_CLASSES];
  int cfg_refill[KL_NUM_CLASSES];
  int cfg_cap[KL_NUM_CLASSES];
  longint cfg_window[KL_NUM_CLASSES];
  // First cycle in which a slice uses a class's settings. The balance of that
  // cycle is still the one held under the old settings, so windows of the
  // bound start in the cycle after it.
  longint cfg_first[KL_NUM_CLASSES];
  int regulated[$];

  // Balance of every class in every slice, in 1/256 line, as of the end of
  // cycle base_cyc. Between grants a balance only refills, so it is brought
  // up to date when a grant or a settings change needs it.
  int bal[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint base_cyc[KL_MAX_SLICES][KL_NUM_CLASSES];

  // Recomputed allow bits of every slice, valid until the cycle in which
  // the next held class refills to zero
  bit [15:0] allow_now[KL_MAX_SLICES];
  longint allow_until[KL_MAX_SLICES];

  // Window bound: lines granted, and the lowest of 256 * granted - cycle *
  // (RATE + 1) since the settings were last changed. That value falls
  // between grants, so its lowest point is always just before a grant.
  longint granted[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint low_mark[KL_MAX_SLICES][KL_NUM_CLASSES];

  // Read grants of each tracker not yet followed by their AR
  int ar_owed[KL_MAX_SLICES][TRK_NUM];

  // Held cycles: those with a regulated class not allowed and an ask of the
  // class in the model, and those of them whose ask is older than HELD_LAG
  longint held_hi[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint held_lo[KL_MAX_SLICES][KL_NUM_CLASSES];
  longint held_slack[KL_MAX_SLICES];
  bit asked_before[KL_MAX_SLICES][KL_NUM_CLASSES];
  localparam int HELD_LAG = 16;

  longint grants;
  longint held_grants;
  longint ar_checked;
  longint last_activity;
  int lowest;

  function new(int num_slices, virtual kl_apb_if apb_vif, kl_scoreboard sb);
    this.num_slices = num_slices;
    this.apb_vif = apb_vif;
    this.sb = sb;
    probe_vifs = new[num_slices];
    mem_vifs = new[num_slices];
    errors = 0;
    verbose = 0;
    checking = 1;
    reset();
  endfunction

  function void add_slice(int slice, virtual kl_mem_if mem_vif, virtual kl_probe_if probe_vif);
    mem_vifs[slice]   = mem_vif;
    probe_vifs[slice] = probe_vif;
  endfunction

  function void set_scoreboard(kl_scoreboard sb);
    this.sb = sb;
  endfunction

  // Reset values in both register stages and full balances
  function void reset();
    cyc = 0;
    next_cfg.delete();
    next_cls.delete();
    next_cyc.delete();
    for (int c = 0; c < KL_NUM_CLASSES; c++) begin
      use_settings(c, KL_MBW_RESET);
      cfg_first[c] = -1;
    end
    for (int s = 0; s < KL_MAX_SLICES; s++) begin
      held_slack[s] = 0;
      allow_now[s] = 16'hFFFF;
      allow_until[s] = -1;
      for (int c = 0; c < KL_NUM_CLASSES; c++) begin
        bal[s][c] = cfg_cap[c];
        base_cyc[s][c] = 0;
        granted[s][c] = 0;
        low_mark[s][c] = 0;
        held_hi[s][c] = 0;
        held_lo[s][c] = 0;
        asked_before[s][c] = 0;
      end
      foreach (ar_owed[s][t]) ar_owed[s][t] = 0;
    end
    grants = 0;
    held_grants = 0;
    ar_checked = 0;
    last_activity = 0;
    lowest = 0;
  endfunction

  function void fail(string msg);
    if (!checking) return;
    errors++;
    if (errors <= max_reports) $error("[MBW] cycle %0d: %s", cyc, msg);
    else if (errors == max_reports + 1) $error("[MBW] further errors are counted only");
  endfunction

  function void use_settings(int cls, int value);
    cfg[cls] = value;
    cfg_en[cls] = value[KL_MBW_EN_BIT];
    cfg_refill[cls] = ((value >> KL_MBW_RATE_LSB) & 'hFF) + 1;
    cfg_cap[cls] = 256 * (((value >> KL_MBW_BURST_LSB) & 'h3F) + 1);
    cfg_window[cls] = 256 * (((value >> KL_MBW_BURST_LSB) & 'h3F) + 3);
    regulated.delete();
    for (int c = 0; c < KL_NUM_CLASSES; c++) if (cfg_en[c]) regulated.push_back(c);
  endfunction

  // Balance of a class at the start of cycle when, with no grant since
  // base_cyc. The refill of each cycle is added at its end. The cap clamps
  // only at an update, so in the first cycle of a smaller BURST, or of EN
  // set after a larger cap, the balance is still the one held before.
  function int balance_at(int s, int c, longint when);
    longint value;
    if (!cfg_en[c]) return bal[s][c];
    value = longint'(bal[s][c]) + (when - 1 - base_cyc[s][c]) * cfg_refill[c];
    if (when - 1 > base_cyc[s][c] && value > cfg_cap[c]) value = cfg_cap[c];
    return int'(value);
  endfunction

  // Bring a balance up to the start of this cycle
  function void settle(int s, int c);
    bal[s][c] = balance_at(s, c, cyc);
    base_cyc[s][c] = cyc - 1;
  endfunction

  // Allow bits at the start of this cycle, and the cycle in which they
  // next change without a grant
  function void update_allow(int s);
    allow_now[s] = 16'hFFFF;
    allow_until[s] = -1;
    foreach (regulated[i]) begin
      int c;
      int now_bal;
      longint up;
      c = regulated[i];
      now_bal = balance_at(s, c, cyc);
      if (now_bal >= 0) continue;
      allow_now[s][c] = 1'b0;
      up = cyc + (-now_bal + cfg_refill[c] - 1) / cfg_refill[c];
      if (allow_until[s] < 0 || up < allow_until[s]) allow_until[s] = up;
    end
  endfunction

  function void sample (longint now, bit checking);
    this.checking = checking;
    cyc = now;
    take_settings();
    for (int s = 0; s < num_slices; s++) check_slice(s);
    snoop_apb();
  endfunction

  // Settings written two cycles ago reach the slices now, and a window of
  // the bound starts afresh with them. A class with EN clear keeps a full
  // balance. A smaller BURST clamps a regulated class at its next update.
  function void take_settings();
    bit changed;
    changed = 0;
    while (next_cyc.size() != 0 && next_cyc[0] <= cyc) begin
      int cls;
      cls = next_cls[0];
      for (int s = 0; s < num_slices; s++) settle(s, cls);
      use_settings(cls, next_cfg[0]);
      void'(next_cls.pop_front());
      void'(next_cfg.pop_front());
      void'(next_cyc.pop_front());
      cfg_first[cls] = cyc;
      for (int s = 0; s < num_slices; s++) begin
        low_mark[s][cls] = 256 * granted[s][cls] - cyc * cfg_refill[cls];
        if (!cfg_en[cls]) bal[s][cls] = cfg_cap[cls];
        asked_before[s][cls] = 0;
      end
      changed = 1;
      if (verbose)
        $display("[MBW] %0d: class %0d in force with EN %0d, refill %0d and cap %0d", cyc, cls,
                 cfg_en[cls], cfg_refill[cls], cfg_cap[cls]);
    end
    if (changed) for (int s = 0; s < num_slices; s++) update_allow(s);
  endfunction

  function void check_slice(int s);
    virtual kl_probe_if vif;
    bit [15:0] allow;
    int gcls;
    int grd;
    int gwr;
    int gtrk;
    int want_cls;
    int want_lines;
    vif = probe_vifs[s];

    // Allow vector as recomputed from the grants and settings
    if (allow_until[s] >= 0 && cyc >= allow_until[s]) update_allow(s);
    allow = allow_now[s];
    if (vif.mbw_allow !== allow)
      fail($sformatf("slice %0d allows classes %h, expected %h", s, vif.mbw_allow, allow));

    // Cycles a held class has an ask in the model. The slice may see the
    // asks a cycle late, so an ask granted in the cycle before can still
    // count.
    if (allow != 16'hFFFF) begin
      foreach (regulated[i]) begin
        int c;
        c = regulated[i];
        if (allow[c]) continue;
        if (sb.mbw_pending[s][c] != 0 || asked_before[s][c]) held_hi[s][c]++;
        if (sb.mbw_pending[s][c] != 0 && sb.mbw_oldest_ask(s, c) <= cyc - HELD_LAG)
          held_lo[s][c]++;
      end
    end
    foreach (regulated[i]) asked_before[s][regulated[i]] = sb.mbw_pending[s][regulated[i]] != 0;

    // Grant, its class and its charge
    if (vif.mbw_gnt_valid === 1'b1) begin
      int c;
      int k;
      longint mark_before;
      gcls = vif.mbw_gnt_cls;
      grd = vif.mbw_gnt_rd;
      gwr = vif.mbw_gnt_wr;
      gtrk = vif.mbw_gnt_trk;
      grants++;
      last_activity = cyc;
      if (!allow[gcls])
        fail($sformatf("slice %0d grants tracker %0d of class %0d with EN set and balance %0d",
                       s, gtrk, gcls, balance_at(s, gcls, cyc)));
      if (cfg_en[gcls]) held_grants++;
      if (grd + gwr == 0)
        fail($sformatf("slice %0d grants tracker %0d of class %0d for no line", s, gtrk, gcls));
      if (sb.mbw_grant(s, cyc, gtrk, gcls, grd, gwr, want_cls, want_lines)) begin
        c = want_cls;
        k = want_lines;
      end else begin
        c = gcls;
        k = grd + gwr;
      end
      if (grd != 0) ar_owed[s][gtrk]++;
      if (verbose)
        $display("[MBW] %0d: slice %0d grants tracker %0d class %0d read %0d write %0d balance %0d",
                 cyc, s, gtrk, gcls, grd, gwr, balance_at(s, gcls, cyc));

      // Charge the class at the end of this cycle, and check every window
      // that ends here
      mark_before = 256 * granted[s][c] - (cyc - 1) * cfg_refill[c];
      granted[s][c] += k;
      if (cfg_en[c]) begin
        settle(s, c);
        bal[s][c] = bal[s][c] + cfg_refill[c] - 256 * k;
        if (bal[s][c] > cfg_cap[c]) bal[s][c] = cfg_cap[c];
        base_cyc[s][c] = cyc;
        if (bal[s][c] < lowest) lowest = bal[s][c];
        if (bal[s][c] < -512)
          fail($sformatf("slice %0d class %0d balance %0d below -512", s, c, bal[s][c]));
        if (cyc == cfg_first[c]) begin
          low_mark[s][c] = 256 * granted[s][c] - cyc * cfg_refill[c];
        end else if (mark_before < low_mark[s][c]) begin
          low_mark[s][c] = mark_before;
        end
        if (cyc != cfg_first[c] &&
            256 * granted[s][c] - cyc * cfg_refill[c] - low_mark[s][c] > cfg_window[c])
          fail($sformatf("slice %0d charges class %0d more than BURST + 3 + n(RATE + 1)/256 lines in a window (settings %h, %0d/256 lines over)",
                         s, c, cfg[c],
                         256 * granted[s][c] - cyc * cfg_refill[c] - low_mark[s][c] - cfg_window[c]));
        cyc++;
        update_allow(s);
        cyc--;
      end
    end

    // Every AR at the memory port follows a read grant of its tracker
    if (mem_vifs[s].arvalid === 1'b1 && mem_vifs[s].arready === 1'b1) begin
      int id;
      id = mem_vifs[s].arid;
      ar_checked++;
      if (ar_owed[s][id] == 0)
        fail($sformatf("slice %0d issues AR for tracker %0d line %h with no read grant since its last AR",
                       s, id, mem_vifs[s].araddr >> 6));
      else ar_owed[s][id]--;
    end
  endfunction

  // Register writes that complete this cycle, whichever thread made them
  function void snoop_apb();
    int addr;
    int value;
    int slice;
    int word;
    if (!(apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready === 1'b1 &&
          apb_vif.pwrite === 1'b1 && apb_vif.pslverr !== 1'b1))
      return;
    addr  = int'(apb_vif.paddr) & ~3;
    value = int'(apb_vif.pwdata);
    if (addr >= KL_REG_MBW_BASE && addr < KL_REG_MBW_BASE + 4 * KL_NUM_CLASSES) begin
      sb.mbw_write((addr - KL_REG_MBW_BASE) / 4, value, cyc);
      next_cls.push_back((addr - KL_REG_MBW_BASE) / 4);
      next_cfg.push_back(sb.mbw_cfg[(addr-KL_REG_MBW_BASE)/4]);
      next_cyc.push_back(cyc + 2);
      if (verbose)
        $display("[MBW] %0d: class %0d settings %h written", cyc, (addr - KL_REG_MBW_BASE) / 4,
                 value);
    end else if (addr >= KL_REG_SLICE_BASE) begin
      slice = (addr - KL_REG_SLICE_BASE) / KL_REG_SLICE_STRIDE;
      word  = ((addr - KL_REG_SLICE_BASE) % KL_REG_SLICE_STRIDE) / 4;
      if (slice < num_slices && word == KL_SREG_CNT_CLEAR && value[0]) begin
        sb.mbw_counters_cleared(slice, cyc);
        held_slack[slice] = sb.MBW_CLEAR_LAG;
        for (int c = 0; c < KL_NUM_CLASSES; c++) begin
          held_hi[slice][c] = 0;
          held_lo[slice][c] = 0;
        end
      end
    end
  endfunction

  // Read grants whose AR never came
  function void final_check();
    for (int s = 0; s < num_slices; s++)
      foreach (ar_owed[s][t])
        if (ar_owed[s][t] != 0)
          fail($sformatf("slice %0d tracker %0d has %0d read grants with no AR", s, t,
                         ar_owed[s][t]));
    $display("[MBW] %0d grants checked (%0d in regulated classes), %0d AR handshakes, lowest balance %0d",
             grants, held_grants, ar_checked, lowest);
  endfunction
endclass

// Slice probe monitor

class kl_probe_mon;
  int slice;
  virtual kl_probe_if vif;
  kl_scoreboard sb;
  kl_stats stats;
  longint cyc;
  int errors;
  bit verbose;

  // Admission cycle of each tracker's lookup, to time its result
  longint adm_cyc[int];
  int adm_op[int];
  int active;
  longint lookups;
  longint hits;
  longint misses;
  longint kinds[int];
  int last_kind;
  int last_way;
  longint probe_results;
  longint last_activity;

  function new(int slice, virtual kl_probe_if vif, kl_scoreboard sb, kl_stats stats);
    this.slice = slice;
    this.vif = vif;
    this.sb = sb;
    this.stats = stats;
    errors = 0;
    verbose = 0;
    reset();
  endfunction

  function void set_scoreboard(kl_scoreboard sb);
    this.sb = sb;
  endfunction

  function void reset();
    adm_cyc.delete();
    adm_op.delete();
    active = 0;
    lookups = 0;
    hits = 0;
    misses = 0;
    kinds.delete();
    probe_results = 0;
    last_activity = 0;
    cyc = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $error("[PROBE%0d] cycle %0d: %s", slice, cyc, msg);
  endfunction

  function void sample (longint now);
    int trk;
    cyc = now;

    // Result of a lookup admitted three cycles ago
    if (vif.res_valid === 1'b1) begin
      trk = vif.res_trk;
      last_activity = cyc;
      if (!adm_cyc.exists(trk)) fail($sformatf("result for tracker %0d with no lookup", trk));
      else if (cyc - adm_cyc[trk] != 3)
        fail($sformatf("result for tracker %0d %0d cycles after its lookup", trk, cyc - adm_cyc[trk]
             ));
      adm_cyc.delete(trk);

      // Demand hits and misses are those of reads and upgrades
      if (adm_op.exists(trk) && adm_op[trk] <= OP_UPGRADE) begin
        if (vif.res_kind == KIND_HIT) hits++;
        if (vif.res_kind == KIND_MISS) misses++;
      end
      kinds[vif.res_kind]++;
      last_kind = vif.res_kind;
      last_way  = vif.res_way;
      if (vif.res_vic_valid === 1'b1) kinds[8]++;
      if (verbose)
        $display(
            "[PROBE%0d] %0d: result trk %0d kind %0d way %0d victim %0d line %h",
            slice,
            cyc,
            trk,
            vif.res_kind,
            vif.res_way,
            vif.res_vic_valid,
            vif.res_vic_line
        );
      stats.result(slice, trk, vif.res_kind);
      sb.probe_result(slice, cyc, trk, vif.res_kind, vif.res_way, vif.res_vic_valid,
                      vif.res_vic_line);
    end

    // Released victim lines, which the P1 compare of this cycle already sees
    sb.probe_vic_gone(slice, cyc, vif.vic_gone);

    // Lookup entering P1
    if (vif.adm_valid === 1'b1) begin
      trk = vif.adm_trk;
      last_activity = cyc;
      lookups++;
      if (adm_cyc.exists(trk)) fail($sformatf("tracker %0d admitted twice", trk));
      adm_cyc[trk] = cyc;
      adm_op[trk]  = vif.adm_op;
      if (!vif.adm_reent) active++;
      else kinds[9]++;
      if (verbose)
        $display(
            "[PROBE%0d] %0d: admit trk %0d op %0d line %h cls %0d core %0d rid %0d reent %0d",
            slice,
            cyc,
            trk,
            vif.adm_op,
            vif.adm_line,
            vif.adm_cls,
            vif.adm_core,
            vif.adm_rid,
            vif.adm_reent
        );
      stats.admit(slice, trk, cyc, vif.adm_op, vif.adm_core);
      sb.probe_admit(slice, cyc, trk, vif.adm_op, vif.adm_line, vif.adm_cls, vif.adm_core,
                     vif.adm_rid, vif.adm_reent);
    end

    // Maintenance probe decision, then a new probe
    if (vif.walk_res_valid === 1'b1) begin
      last_activity = cyc;
      probe_results++;
      if (verbose)
        $display("[PROBE%0d] %0d: probe way %0d decision %0d", slice, cyc, vif.walk_res_way,
                 vif.walk_res_act);
      sb.mnt_probe_result(slice, cyc, vif.walk_res_way, vif.walk_res_act);
    end
    if (vif.walk_adm_valid === 1'b1) begin
      last_activity = cyc;
      if (verbose)
        $display("[PROBE%0d] %0d: probe op %0d line %h", slice, cyc, vif.walk_adm_op,
                 vif.walk_adm_line);
      sb.mnt_probe_admit(slice, cyc, vif.walk_adm_op, vif.walk_adm_line);
    end

    // Tracker retirement
    if (vif.retire_valid === 1'b1) begin
      last_activity = cyc;
      active--;
      if (verbose) $display("[PROBE%0d] %0d: retire trk %0d", slice, cyc, vif.retire_trk);
      sb.probe_retire(slice, cyc, vif.retire_trk);
    end
  endfunction
endclass

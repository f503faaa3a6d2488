// Latency and data-out measurements

class kl_stats;
  // Latest lookup of each tracker, keyed by slice and tracker
  longint adm_cyc[int];
  int adm_op[int];
  int adm_core[int];
  int res_kind[int];

  // Read-hit latencies per core, and those of atomics that hit
  int hit_latency[int][$];
  int at_latency[int][$];

  // Data-out beats per slice inside the window
  longint slice_beats[int];
  bit window_on;
  longint window_start;
  longint window_end;

  function int key(int slice, int trk);
    return slice * 64 + trk;
  endfunction

  function void clear();
    adm_cyc.delete();
    adm_op.delete();
    adm_core.delete();
    res_kind.delete();
    hit_latency.delete();
    at_latency.delete();
    slice_beats.delete();
    window_on = 0;
    window_start = 0;
    window_end = 0;
  endfunction

  function void admit(int slice, int trk, longint cyc, int op, int core);
    adm_cyc[key(slice, trk)]  = cyc;
    adm_op[key(slice, trk)]   = op;
    adm_core[key(slice, trk)] = core;
    res_kind[key(slice, trk)] = -1;
  endfunction

  function void result(int slice, int trk, int kind);
    res_kind[key(slice, trk)] = kind;
  endfunction

  // Acceptance is the cycle before the lookup shows at P1
  function void first_beat(int core, int slice, int trk, longint cyc);
    int k;
    k = key(slice, trk);
    if (!adm_cyc.exists(k)) return;
    if (res_kind[k] != KIND_HIT || adm_core[k] != core) return;
    if (adm_op[k] == OP_ATOMIC) begin
      at_latency[core].push_back(int'(cyc - (adm_cyc[k] - 1)));
      res_kind[k] = -1;
      return;
    end
    if (adm_op[k] != OP_RD_SHARED && adm_op[k] != OP_RD_UNIQUE) return;
    hit_latency[core].push_back(int'(cyc - (adm_cyc[k] - 1)));
    res_kind[k] = -1;
  endfunction

  function void beat(int slice);
    if (window_on) slice_beats[slice]++;
  endfunction

  function void start_window(longint cyc);
    slice_beats.delete();
    window_on = 1;
    window_start = cyc;
  endfunction

  function void stop_window(longint cyc);
    window_on  = 0;
    window_end = cyc;
  endfunction

  function real busy_pct(int slice);
    if (window_end <= window_start || !slice_beats.exists(slice)) return 0.0;
    return 100.0 * real'(slice_beats[slice]) / real'(window_end - window_start);
  endfunction

  function int samples(int core);
    if (!hit_latency.exists(core)) return 0;
    return hit_latency[core].size();
  endfunction

  function int max_latency(int core);
    int sorted[$];
    if (!hit_latency.exists(core) || hit_latency[core].size() == 0) return 0;
    sorted = hit_latency[core];
    sorted.sort();
    return sorted[sorted.size()-1];
  endfunction

  function int min_latency(int core);
    int sorted[$];
    if (!hit_latency.exists(core) || hit_latency[core].size() == 0) return 0;
    sorted = hit_latency[core];
    sorted.sort();
    return sorted[0];
  endfunction

  // Nearest-rank percentile
  function int percentile(int core, int pct);
    int sorted[$];
    int rank;
    if (!hit_latency.exists(core) || hit_latency[core].size() == 0) return 0;
    sorted = hit_latency[core];
    sorted.sort();
    rank = (pct * sorted.size() + 99) / 100;
    if (rank < 1) rank = 1;
    return sorted[rank-1];
  endfunction
endclass

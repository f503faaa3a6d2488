// Miss lifetime and memory channel monitor

// Cycles at which one demand miss passed each step
class kl_miss_life;
  longint accept;
  longint result;
  longint ar;
  longint rlast;
  longint first_beat;
  longint last_beat;
  longint ack;
  int op;
  bit miss;
  bit in_window;

  function new(longint accept, int op);
    this.accept = accept;
    this.op = op;
    result = -1;
    ar = -1;
    rlast = -1;
    first_beat = -1;
    last_beat = -1;
    ack = -1;
    miss = 0;
    in_window = 0;
  endfunction
endclass

// Parts of a miss lifetime, in the order a miss passes them
typedef enum int {
  PART_PIPELINE,
  PART_AR_ISSUE,
  PART_MEMORY,
  PART_DATA_OUT,
  PART_SECOND_BEAT,
  PART_COMP_ACK,
  PART_RETIRE,
  PART_COUNT
} kl_life_part_e;

class kl_perf_mon;
  int num_slices;
  int num_cores;
  virtual kl_probe_if probe_vifs[];
  virtual kl_mem_if mem_vifs[];
  virtual kl_core_if core_vifs[];
  bit enabled;
  longint cyc;
  int errors;

  // Measuring window
  bit window_on;
  longint window_start;
  longint window_end;

  // Trackers of each slice, keyed by slice and tracker
  kl_miss_life life[int];
  int active[];

  // Per slice, inside the window
  longint misses[];
  longint valid_victims[];
  longint write_bursts[];
  longint write_beats[];
  longint active_sum[];
  int active_max[];

  // Per slice, over the whole run
  longint run_misses[];
  longint run_valid_victims[];
  longint run_write_bursts[];

  // Lifetime parts of the misses accepted in the window
  longint part_sum[PART_COUNT];
  longint lives;
  longint incomplete;

  // Tracker hold of core WRITEBACK and EVICT requests accepted in the window
  longint wb_hold_sum;
  longint wb_holds;
  longint evict_hold_sum;
  longint evict_holds;

  function new(int num_slices, int num_cores);
    this.num_slices = num_slices;
    this.num_cores = num_cores;
    probe_vifs = new[num_slices];
    mem_vifs = new[num_slices];
    core_vifs = new[num_cores];
    active = new[num_slices];
    misses = new[num_slices];
    valid_victims = new[num_slices];
    write_bursts = new[num_slices];
    write_beats = new[num_slices];
    active_sum = new[num_slices];
    active_max = new[num_slices];
    run_misses = new[num_slices];
    run_valid_victims = new[num_slices];
    run_write_bursts = new[num_slices];
    enabled = 0;
    errors = 0;
    reset();
  endfunction

  function void reset();
    life.delete();
    foreach (active[s]) begin
      active[s] = 0;
      run_misses[s] = 0;
      run_valid_victims[s] = 0;
      run_write_bursts[s] = 0;
    end
    clear_window();
    window_on = 0;
    cyc = 0;
  endfunction

  function void clear_window();
    foreach (misses[s]) begin
      misses[s] = 0;
      valid_victims[s] = 0;
      write_bursts[s] = 0;
      write_beats[s] = 0;
      active_sum[s] = 0;
      active_max[s] = 0;
    end
    foreach (part_sum[p]) part_sum[p] = 0;
    lives = 0;
    incomplete = 0;
    wb_hold_sum = 0;
    wb_holds = 0;
    evict_hold_sum = 0;
    evict_holds = 0;
  endfunction

  function void fail(string msg);
    errors++;
    $error("[PERF] cycle %0d: %s", cyc, msg);
  endfunction

  function int key(int slice, int trk);
    return slice * 64 + trk;
  endfunction

  function void start_window(longint now);
    clear_window();
    window_on = 1;
    window_start = now;
  endfunction

  function void stop_window(longint now);
    window_on  = 0;
    window_end = now;
  endfunction

  function longint window_cycles();
    return window_end - window_start;
  endfunction

  function void sample (longint now);
    cyc = now;
    if (!enabled) return;
    for (int s = 0; s < num_slices; s++) begin
      sample_probe(s);
      sample_mem(s);
    end
    for (int c = 0; c < num_cores; c++) sample_core(c);
    if (window_on)
      for (int s = 0; s < num_slices; s++) begin
        active_sum[s] += active[s];
        if (active[s] > active_max[s]) active_max[s] = active[s];
      end
  endfunction

  // Admission, lookup result and retirement of a slice's trackers
  function void sample_probe(int s);
    virtual kl_probe_if vif;
    kl_miss_life item;
    int k;
    vif = probe_vifs[s];

    // Retire before admitting, since a freed tracker can be taken again
    if (vif.retire_valid === 1'b1) begin
      k = key(s, vif.retire_trk);
      active[s]--;
      if (life.exists(k)) begin
        retire(life[k], s);
        life.delete(k);
      end
    end

    if (vif.res_valid === 1'b1) begin
      k = key(s, vif.res_trk);
      if (life.exists(k) && vif.res_kind == KIND_MISS && life[k].op <= OP_UPGRADE) begin
        item = life[k];
        item.miss = 1;
        item.result = cyc;
        run_misses[s]++;
        if (vif.res_vic_valid === 1'b1) run_valid_victims[s]++;
        if (window_on) begin
          misses[s]++;
          if (vif.res_vic_valid === 1'b1) valid_victims[s]++;
        end
      end
    end

    // Acceptance is the cycle before the lookup shows at P1
    if (vif.adm_valid === 1'b1 && vif.adm_reent !== 1'b1) begin
      k = key(s, vif.adm_trk);
      active[s]++;
      item = new(cyc - 1, vif.adm_op);
      item.in_window = window_on;
      life[k] = item;
    end
  endfunction

  // Read address and last read beat by tracker ID, write bursts and beats
  function void sample_mem(int s);
    virtual kl_mem_if vif;
    int k;
    vif = mem_vifs[s];
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      k = key(s, vif.arid);
      if (life.exists(k) && life[k].miss && life[k].ar < 0) life[k].ar = cyc;
    end
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1) begin
      k = key(s, vif.rid);
      if (life.exists(k) && life[k].ar >= 0 && life[k].rlast < 0) life[k].rlast = cyc;
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      run_write_bursts[s]++;
      if (window_on) write_bursts[s]++;
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1 && window_on) write_beats[s]++;
  endfunction

  // Data beats and COMP_ACK at a core port, by slice and tracker
  function void sample_core(int c);
    virtual kl_core_if vif;
    kl_ddat_msg_t m;
    int k;
    bit [URSP_W-1:0] f;
    vif = core_vifs[c];
    if (vif.ddat_valid === 1'b1) begin
      m = kl_unpack_ddat(vif.ddat_flit);
      k = key(m.slice, m.trk);
      if (life.exists(k) && life[k].rlast >= 0) begin
        if (m.beat == 0 && life[k].first_beat < 0) life[k].first_beat = cyc;
        if (m.beat == 1 && life[k].last_beat < 0) life[k].last_beat = cyc;
      end
    end
    if (vif.ursp_valid === 1'b1) begin
      f = vif.ursp_flit;
      if (f[URSP_OP_LSB+:URSP_OP_W] == URSP_COMP_ACK) begin
        k = key(f[URSP_SLICE_LSB+:MSG_SLICE_W], f[URSP_TRK_LSB+:MSG_TRK_W]);
        if (life.exists(k) && life[k].last_beat >= 0 && life[k].ack < 0) life[k].ack = cyc;
      end
    end
  endfunction

  // Add a retired miss of the window to the lifetime parts
  function void retire(kl_miss_life item, int s);
    longint stamps[PART_COUNT+1];
    if (item.in_window && item.op == OP_WRITEBACK) begin
      wb_hold_sum += cyc - item.accept;
      wb_holds++;
    end
    if (item.in_window && item.op == OP_EVICT) begin
      evict_hold_sum += cyc - item.accept;
      evict_holds++;
    end
    if (!item.miss || !item.in_window) return;
    stamps = '{
        item.accept,
        item.result,
        item.ar,
        item.rlast,
        item.first_beat,
        item.last_beat,
        item.ack,
        cyc
    };
    foreach (stamps[i]) begin
      if (stamps[i] < 0 || (i > 0 && stamps[i] < stamps[i-1])) begin
        incomplete++;
        return;
      end
    end
    for (int p = 0; p < PART_COUNT; p++) part_sum[p] += stamps[p+1] - stamps[p];
    lives++;
  endfunction

  function real part_mean(int part);
    if (lives == 0) return 0.0;
    return real'(part_sum[part]) / real'(lives);
  endfunction

  function real wb_hold_mean();
    if (wb_holds == 0) return 0.0;
    return real'(wb_hold_sum) / real'(wb_holds);
  endfunction

  function real evict_hold_mean();
    if (evict_holds == 0) return 0.0;
    return real'(evict_hold_sum) / real'(evict_holds);
  endfunction

  function real lifetime_mean();
    real total;
    total = 0.0;
    for (int p = 0; p < PART_COUNT; p++) total += part_mean(p);
    return total;
  endfunction

  function real per_cycle(longint count);
    if (window_cycles() <= 0) return 0.0;
    return real'(count) / real'(window_cycles());
  endfunction

  function real active_mean(int s);
    if (window_cycles() <= 0) return 0.0;
    return real'(active_sum[s]) / real'(window_cycles());
  endfunction
endclass

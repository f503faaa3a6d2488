// Transaction-level scoreboard

class kl_scoreboard;
  int num_slices;
  int num_sets;
  int num_ways;
  int num_cores;

  kl_sb_slice slices[];
  kl_stash_sb stash;

  // Registers mirrored from APB
  int way_mask[KL_NUM_CLASSES];
  int old_way_mask[KL_NUM_CLASSES];
  longint mask_change_cyc[KL_NUM_CLASSES];
  int quota[KL_NUM_CLASSES];
  int old_quota[KL_NUM_CLASSES];
  longint quota_change_cyc[KL_NUM_CLASSES];
  int epoch_log2;

  // Line values: the latest coherent value, and the copies held by memory,
  // the data array, the eviction buffer and the cores
  bit [511:0] latest[longint];
  bit [511:0] memory[longint];
  bit [511:0] array_data[longint];
  bit [511:0] evb_data[longint];
  bit [511:0] copy_data[longint];
  bit unknown[longint];

  // Lines whose array copy holds an uncorrectable word
  bit poisoned[longint];

  // Lines whose every fill gets an uncorrectable word, as a stuck fault does
  bit stuck[longint];

  // Lines kept clean in the array after memory refused their write. The
  // array copy stays the line's value until the slice probes show the line
  // leaving, and memory's older copy is its value from then on.
  bit refused[longint];

  // Core side: copies, requests in flight and acknowledgements owed
  int core_state[longint];
  longint evict_cyc[longint];
  kl_sb_req requests[int][$];
  int acks_owed[longint];
  kl_sb_stale stale_due[$];

  // DATA_AT of retired atomic trackers still on their way to the core
  kl_sb_at_due at_due[$];

  // Atomics as they are performed, for the cover collector to take
  kl_sb_at_event at_events[$];

  // Limits of the environment for the retirement bound
  longint mem_limit;
  longint core_limit;
  longint credit_limit;
  longint own_bound;
  longint merge_fail_bound;
  longint retire_bound;
  longint no_way_bound;
  longint at_bound;
  bit atomics_seen;

  longint hits;
  longint misses;
  longint replays;
  longint lost_lines;
  longint refused_kept;
  longint refused_left;
  longint refused_hits;
  longint results_checked;
  longint grants_checked;
  longint snoops_checked;
  longint writes_checked;
  longint at_gos;
  longint atomics_performed;
  longint atomics_written;
  longint atomic_errors;
  longint atomic_hits;
  longint atomic_misses;
  longint at_refetches;
  longint stash_refetches;
  longint at_stray;
  longint data_at_checked;
  longint vic_releases;
  longint vic_release_wakes;
  longint reentry_gap_release;
  longint reentry_gap_retire;
  longint release_edge_after;
  longint release_edge_before;
  longint serial;
  longint last_bound_check;
  longint now;
  int errors;
  int max_reports;
  bit silent;
  bit verbose;

  `include "kl_sb_mnt.svh"
  `include "kl_sb_atomic.svh"
  `include "kl_sb_mbw.svh"

  function new(int num_slices, int num_sets, int num_ways, int num_cores);
    this.num_slices = num_slices;
    this.num_sets = num_sets;
    this.num_ways = num_ways;
    this.num_cores = num_cores;
    slices = new[num_slices];
    foreach (slices[s]) slices[s] = new(s, num_sets, num_ways);
    stash = new(this);
    for (int cls = 0; cls < KL_NUM_CLASSES; cls++) begin
      way_mask[cls] = (1 << num_ways) - 1;
      old_way_mask[cls] = way_mask[cls];
      mask_change_cyc[cls] = -100;
      quota[cls] = TRK_GEN_NUM;
      old_quota[cls] = TRK_GEN_NUM;
      quota_change_cyc[cls] = -100;
    end
    epoch_log2 = KL_EPOCH_LOG2_RESET;
    set_epoch_log2(epoch_log2);
    for (int core = 0; core < num_cores; core++) requests[core] = {};
    hits = 0;
    misses = 0;
    replays = 0;
    lost_lines = 0;
    refused_kept = 0;
    refused_left = 0;
    refused_hits = 0;
    results_checked = 0;
    grants_checked = 0;
    snoops_checked = 0;
    writes_checked = 0;
    at_gos = 0;
    atomics_performed = 0;
    atomics_written = 0;
    atomic_errors = 0;
    atomic_hits = 0;
    atomic_misses = 0;
    at_refetches = 0;
    stash_refetches = 0;
    at_stray = 0;
    data_at_checked = 0;
    vic_releases = 0;
    vic_release_wakes = 0;
    reentry_gap_release = -1;
    reentry_gap_retire = -1;
    release_edge_after = 0;
    release_edge_before = 0;
    atomics_seen = 0;
    serial = 0;
    last_bound_check = 0;
    now = 0;
    errors = 0;
    max_reports = 50;
    void'($value$plusargs("SB_MAX_REPORTS=%d", max_reports));
    silent  = 0;
    verbose = $test$plusargs("SB_VERBOSE");
    mbw_init();
    set_env_limits(256, 64, 16);
  endfunction

  // Helpers

  function void fail(string msg);
    errors++;
    if (silent) note(msg);
    else if (errors <= max_reports) $error("[SB] %s", msg);
    else if (errors == max_reports + 1) $error("[SB] further errors are counted only");
  endfunction

  function void note(string msg);
    if (verbose) $display("[SB] %s", msg);
  endfunction

  function longint key(int core, longint line);
    return (longint'(core) << 40) | line;
  endfunction

  function kl_core_state_e copy_of(int core, longint line);
    if (!core_state.exists(key(core, line))) return KL_CS_I;
    return kl_core_state_e'(core_state[key(core, line)]);
  endfunction

  function void set_copy(int core, longint line, kl_core_state_e state);
    if (state == KL_CS_I) core_state.delete(key(core, line));
    else core_state[key(core, line)] = int'(state);
  endfunction

  function bit [511:0] value_of(longint line);
    if (latest.exists(line)) return latest[line];
    return kl_mem_init(line);
  endfunction

  function bit [511:0] memory_of(longint line);
    if (memory.exists(line)) return memory[line];
    return kl_mem_init(line);
  endfunction

  // Value the array returns for a resident line
  function bit [511:0] array_of(longint line);
    if (array_data.exists(line)) return array_data[line];
    return memory_of(line);
  endfunction

  // A line kept after a refused write leaves the array. Reads return
  // memory's copy from now on, unless a write of the line is still to be
  // answered, in which case its response decides.
  function void leave_refused(kl_sb_slice s, longint line, bit written);
    if (!refused.exists(line)) return;
    refused.delete(line);
    refused_left++;
    written |= evb_busy(s, line, now, 0);
    if (!written && !unknown.exists(line)) latest[line] = memory_of(line);
    note($sformatf("refused line %h leaves the array%s", line, written ? " with a write" : ""));
  endfunction

  // Compare a line with the copy the model expects it to come from
  function void check_copy(string what, string source, bit [511:0] data, bit [511:0] copy,
                           bit [63:0] strb);
    for (int b = 0; b < 64; b++) begin
      if (strb[b] && data[b*8+:8] != copy[b*8+:8]) begin
        fail($sformatf(
             "%s differs from the %s at byte %0d (%h, expected %h)",
             what,
             source,
             b,
             data[b*8+:8],
             copy[b*8+:8]
             ));
        return;
      end
    end
  endfunction

  function bit is_read(int op);
    return op == int'(OP_RD_SHARED) || op == int'(OP_RD_UNIQUE) || op == int'(OP_UPGRADE);
  endfunction

  // Lookup operations that come from a core request
  function bit is_core_op(int op);
    return op <= int'(OP_EVICT) || op == int'(OP_ATOMIC);
  endfunction

  // Lookup operation of a REQ opcode
  function int lookup_op(int req_op);
    if (req_op == int'(REQ_ATOMIC)) return int'(OP_ATOMIC);
    return req_op;
  endfunction

  function bit is_set_way(int op);
    return op == int'(OP_SW_CLEAN) || op == int'(OP_SW_INV) || op == int'(OP_SW_CLEAN_INV) ||
        op == int'(OP_SCRUB);
  endfunction

  function string where_text(int slice, int trk);
    return $sformatf("slice %0d tracker %0d", slice, trk);
  endfunction

  // Check one data line against the latest value, and learn unknown lines
  function void check_data(string what, longint line, bit [511:0] data, bit [63:0] strb);
    bit [511:0] expect_data;
    if (unknown.exists(line)) begin
      latest[line] = data;
      unknown.delete(line);
      return;
    end
    expect_data = value_of(line);
    for (int b = 0; b < 64; b++) begin
      if (strb[b] && data[b*8+:8] != expect_data[b*8+:8]) begin
        fail($sformatf(
             "%s line %h byte %0d is %h, expected %h",
             what,
             line,
             b,
             data[b*8+:8],
             expect_data[b*8+:8]
             ));
        return;
      end
    end
  endfunction

  // Configuration

  function void set_way_mask(int cls, int mask);
    old_way_mask[cls] = way_mask[cls];
    way_mask[cls] = mask & ((1 << num_ways) - 1);
    mask_change_cyc[cls] = now;
  endfunction

  function void set_quota(int cls, int quota);
    old_quota[cls] = this.quota[cls];
    this.quota[cls] = quota;
    quota_change_cyc[cls] = now;
  endfunction

  // A class may take a general tracker only below its quota
  function void check_quota(kl_sb_slice s, kl_sb_trk t, longint cyc);
    int in_use;
    int limit;
    if (t.index >= TRK_GEN_NUM) return;
    in_use = 0;
    foreach (s.trk[o]) begin
      if (o != t.index && o < TRK_GEN_NUM && s.trk[o].state != KL_TS_IDLE && s.trk[o].cls == t.cls)
        in_use++;
    end
    limit = quota[t.cls];
    if (cyc <= quota_change_cyc[t.cls] + 4 && old_quota[t.cls] > limit) limit = old_quota[t.cls];
    if (in_use >= limit)
      fail($sformatf(
           "slice %0d gives class %0d general tracker %0d with %0d in use, quota %0d",
           s.id,
           t.cls,
           t.index,
           in_use,
           quota[t.cls]
           ));
  endfunction

  function void set_epoch_log2(int n);
    epoch_log2 = n;
    foreach (slices[s]) slices[s].repl.set_epoch_log2(n);
  endfunction

  // Limits the environment guarantees, in cycles, for the retirement bound
  function void set_env_limits(longint mem_limit, longint core_limit, longint credit_limit);
    longint chain;
    longint snoop_time;
    longint out_time;
    longint operand_time;
    this.mem_limit = mem_limit;
    this.core_limit = core_limit;
    this.credit_limit = credit_limit;
    kl_chk_limits_pkg::set_limits(mem_limit, core_limit, credit_limit);
    snoop_time = num_cores + core_limit;
    own_bound = 6 + (mem_limit + 2 * EVB_NUM) + ((mem_limit > snoop_time) ? mem_limit : snoop_time) +
        (2 * TRK_NUM + 2 * num_slices + credit_limit) + core_limit;
    // A stash write whose merge read fails waits for a second buffer entry
    // and a memory write, and any tracker may be chained behind it
    merge_fail_bound = own_bound + (mem_limit + 2 * EVB_NUM) + mem_limit;
    chain = 2 * num_cores + 2 + 64;
    if (chain > TRK_NUM) chain = TRK_NUM;
    retire_bound = chain * merge_fail_bound;
    no_way_bound = (5 + TRK_NUM - 1) * own_bound;

    // An atomic also waits for its AT_DATA and the merge slot, twice when a
    // clean line with an uncorrectable word is fetched again
    out_time = 2 * TRK_NUM + 2 * num_slices + credit_limit;
    operand_time = out_time + core_limit;
    at_bound = 6 + (mem_limit + 2 * EVB_NUM) + 16 * TRK_NUM + out_time;
    if (mem_limit >= snoop_time && mem_limit >= operand_time) at_bound += mem_limit;
    else if (snoop_time >= operand_time) at_bound += snoop_time;
    else at_bound += operand_time;
  endfunction

  // Bound of a whole chain, which grows once atomics run
  function longint chain_bound();
    longint chain;
    if (!atomics_seen) return retire_bound;
    chain = retire_bound / merge_fail_bound;
    if (2 * at_bound > merge_fail_bound) return chain * 2 * at_bound;
    return retire_bound;
  endfunction

  // Retirement bound of any tracker from its allocation
  function longint retire_limit();
    return chain_bound() + no_way_bound + mbw_chain_term(1);
  endfunction

  // Longest own work of one tracker, grant waits included, which bounds a
  // stretch in which nothing moves at any port
  function longint own_limit();
    longint longest;
    longest = merge_fail_bound;
    if (atomics_seen && 2 * at_bound > longest) longest = 2 * at_bound;
    return longest + 2 * mbw_wait_any();
  endfunction

  function void set_verbose(bit on);
    verbose = on;
  endfunction

  // Count errors without reporting them, for tests that plant faults
  function void set_silent(bit on);
    silent = on;
  endfunction

  // A test that corrupts the array copy of a dirty line gives the corrupted
  // value here. It becomes the line's value, so the write-back of the line
  // must carry it exactly.
  function void corrupt_array(longint line, bit [511:0] value);
    array_data[line] = value;
    latest[line] = value;
    unknown.delete(line);
    poisoned[line] = 1;
  endfunction

  // As corrupt_array, for one uncorrectable 64-bit word, which the atomic
  // and merge rules need to tell from the others
  function void corrupt_array_word(longint line, bit [511:0] value, int word);
    corrupt_array(line, value);
    stash.mark_ue(line, word);
  endfunction

  // As poison_array, for one word of a clean line
  function void poison_array_word(longint line, int word);
    stash.mark_ue(line, word);
  endfunction

  // Words of the array copy of a line that decode as uncorrectable
  function bit [7:0] bad_words(longint line);
    if (!poisoned.exists(line)) return 8'h00;
    if (stash.poison.exists(line)) return stash.poison[line];
    return 8'hFF;
  endfunction

  // A test that places an uncorrectable error in the array copy of a clean
  // line names it here, so that a hit on it must carry the error flag
  function void poison_array(longint line);
    poisoned[line] = 1;
  endfunction

  // Retirement bound

  function void tick(longint cyc);
    now = cyc;
    if (cyc < last_bound_check + 64) return;
    last_bound_check = cyc;
    foreach (slices[s]) begin
      foreach (slices[s].trk[t]) begin
        kl_sb_trk trk;
        longint   limit;
        trk = slices[s].trk[t];
        if (trk.state == KL_TS_IDLE) continue;
        limit = chain_bound() + (trk.saw_no_way ? no_way_bound : 0) + mbw_chain_term(trk.saw_no_way);
        if (cyc - trk.alloc_cyc > limit && trk.alloc_cyc >= 0) begin
          fail($sformatf(
               "%s (op %0d line %h) not retired after %0d cycles, bound %0d",
               where_text(
                   s, t
               ),
               trk.op,
               trk.line,
               cyc - trk.alloc_cyc,
               limit
               ));
          trk.alloc_cyc = -1 - limit;
        end
      end
    end
  endfunction

  // Slice probes

  function void probe_admit(int slice, longint cyc, int trk, int op, longint line, int cls,
                            int core, int rid, bit reentry);
    kl_sb_slice s;
    kl_sb_trk   t;
    tick(cyc);
    if (slice >= num_slices || trk >= TRK_NUM) begin
      fail($sformatf("admission on slice %0d tracker %0d outside the build", slice, trk));
      return;
    end
    s = slices[slice];
    t = s.trk[trk];

    if (reentry) begin
      // Re-entry of a waiting tracker, or of an atomic that found an
      // uncorrectable word in a clean line
      if (t.state == KL_TS_WORK && t.op == int'(OP_ATOMIC) && t.op == op && t.line == line)
        at_refetch(s, t, cyc);
      else if (t.state == KL_TS_WORK && t.dev != null && t.op == op && t.line == line)
        stash_refetch(s, t, cyc);
      else if (t.state != KL_TS_WAIT) begin
        fail($sformatf("%s re-enters but is not waiting", where_text(slice, trk)));
        if (t.state == KL_TS_IDLE) return;
      end else if (!t.woken && t.wait_kind != int'(RES_REPLAY)) begin
        if (t.wait_kind == int'(RES_EVB_WAIT) && !evb_busy(s, t.line, cyc, 0)) t.woken = 1;
        if (!t.woken)
          fail($sformatf(
               "%s re-enters after result %0d before its wake-up",
               where_text(
                   slice, trk
               ),
               t.wait_kind
               ));
      end
      if (!is_set_way(t.op) && (op != t.op || line != t.line))
        fail($sformatf(
             "%s re-enters as op %0d line %h, allocated as op %0d line %h",
             where_text(
                 slice, trk
             ),
             op,
             line,
             t.op,
             t.line
             ));
      // A woken request re-enters in a later cycle than its wake-up
      if (t.state == KL_TS_WAIT && t.woken && t.woken_cyc >= cyc) begin
        fail($sformatf(
             "%s re-enters at cycle %0d, woken at cycle %0d",
             where_text(
                 slice, trk
             ),
             cyc,
             t.woken_cyc
             ));
      end else if (t.state == KL_TS_WAIT && t.woken && t.woken_cyc >= 0) begin
        if (t.woken_by_release)
          reentry_gap_release = shorter(reentry_gap_release, cyc - t.woken_cyc);
        else reentry_gap_retire = shorter(reentry_gap_retire, cyc - t.woken_cyc);
      end
      // A re-entry is not compared with trackers again, so whatever it waited
      // for, it waits while another tracker evicts its line until the
      // back-invalidation of that line is answered and the line is released.
      // A set/way operation has no line before its lookup.
      if (!is_set_way(t.op))
        foreach (s.trk[o])
        if (s.trk[o].state != KL_TS_IDLE && s.trk[o].vic_valid && s.trk[o].vic_line == line &&
            ((s.trk[o].snp_victim && s.trk[o].snp_answered != s.trk[o].snp_todo) ||
             (s.trk[o].line != line && !s.trk[o].vic_gone)))
          fail($sformatf(
               "%s re-enters while %s evicts its line %h (victim line %sreleased)",
               where_text(
                   slice, trk
               ),
               where_text(
                   slice, o
               ),
               line,
               s.trk[o].vic_gone ? "" : "not "
               ));
      t.reentry = 1;
    end else begin
      // New tracker
      if (t.state != KL_TS_IDLE)
        fail($sformatf("%s allocated while still active", where_text(slice, trk)));
      t.clear();
      serial++;
      t.serial = serial;
      t.op = op;
      t.line = line;
      t.cls = cls;
      t.core = core;
      t.rid = rid;
      t.alloc_cyc = cyc;
      t.reentry = 0;
      if (op == int'(OP_ATOMIC)) atomics_seen = 1;
      if (is_core_op(op)) match_request(slice, t);
      else if (op <= int'(OP_STASH_WR)) stash.admit(s, t, cyc);
      check_quota(s, t, cyc);
      mnt_admit(op);
      if (op == int'(OP_SCRUB)) begin
        scrub_trk_cyc[slice].push_back(cyc);
        scrub_trk_set[slice].push_back(kl_line_set(line, num_slices, num_sets));
      end
      if (!is_set_way(op) && kl_line_slice(line, num_slices) != slice)
        fail($sformatf(
             "%s admitted line %h of slice %0d",
             where_text(
                 slice, trk
             ),
             line,
             kl_line_slice(
                 line, num_slices
             )
             ));
    end

    t.state = KL_TS_LOOKUP;
    t.adm_cyc = cyc;
    t.set = kl_line_set(t.line, num_slices, num_sets);
    t.woken = 0;
    t.woken_cyc = -1;
    t.woken_by_release = 0;
    if (t.vic_gone) s.vic_gone_end[trk] = cyc;
    t.vic_gone = 0;
    t.vic_gone_cyc = -1;

    // Snapshot the tracker compare and the owned ways at P1
    t.chain_with.delete();
    t.chain_serial.delete();
    t.chain_same.delete();
    if (!t.reentry) begin
      foreach (s.trk[o]) begin
        kl_sb_trk other;
        other = s.trk[o];
        if (o == trk || other.state == KL_TS_IDLE) continue;
        // A set and way operation is matched only once it has taken its line
        if (is_set_way(other.op) && !other.line_taken) continue;
        // A released victim line is no longer compared
        if (other.line != t.line && other.vic_valid && other.vic_line == t.line &&
            other.vic_gone_cyc == cyc)
          release_edge_after++;
        if (other.line == t.line || (other.vic_valid && other.vic_line == t.line && !other.vic_gone)) begin
          t.chain_with.push_back(o);
          t.chain_serial.push_back(other.serial);
          t.chain_same.push_back(other.line == t.line);
        end
      end
    end
    t.busy_ways = s.owned_ways(t.set);
    note($sformatf(
         "%0d: admit %s op %0d line %h cls %0d core %0d rid %0d reentry %0d",
         cyc,
         where_text(
             slice, trk
         ),
         op,
         line,
         cls,
         core,
         rid,
         reentry
         ));
  endfunction

  // Match an admitted core request with the request the core sent
  function void match_request(int slice, kl_sb_trk t);
    int found;
    found = -1;
    for (int i = 0; i < requests[t.core].size(); i++) begin
      if (requests[t.core][i].rid == t.rid) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "slice %0d admitted op %0d rid %0d of core %0d, which it never sent",
           slice,
           t.op,
           t.rid,
           t.core
           ));
      return;
    end
    if (lookup_op(requests[t.core][found].op) != t.op || requests[t.core][found].line != t.line ||
        requests[t.core][found].cls != t.cls)
      fail($sformatf(
           "slice %0d admitted core %0d rid %0d as op %0d line %h class %0d, sent as op %0d line %h class %0d",
           slice,
           t.core,
           t.rid,
           t.op,
           t.line,
           t.cls,
           requests[t.core][found].op,
           requests[t.core][found].line,
           requests[t.core][found].cls
           ));
    for (int i = 0; i < found; i++) begin
      if (requests[t.core][i].slice == slice) begin
        fail($sformatf(
             "slice %0d admitted core %0d rid %0d ahead of its older rid %0d",
             slice,
             t.core,
             t.rid,
             requests[t.core][i].rid
             ));
        break;
      end
    end
    requests[t.core].delete(found);
  endfunction

  // Line in the eviction buffer: definitely, or also possibly
  function bit evb_busy(kl_sb_slice s, longint line, longint cyc, bit loose);
    if (s.evb_owed.exists(line) && s.evb_owed[line] > 0) return 1;
    foreach (s.wr_line[id]) if (s.wr_line[id] == line) return 1;
    if (!loose) return 0;
    if (s.evb_maybe.exists(line) && s.evb_maybe[line] > 0) return 1;
    if (s.evb_freed_cyc.exists(line) && s.evb_freed_cyc[line] >= cyc - KL_EVB_FREE_LAG) return 1;
    if (s.evb_drop_cyc.exists(line) && s.evb_drop_cyc[line] == cyc) return 1;
    return 0;
  endfunction

  // Whether an earlier tracker of the line was active at P1
  function void chain_status(kl_sb_slice s, kl_sb_trk t, output bit strict, output bit loose);
    strict = 0;
    loose  = 0;
    foreach (t.chain_with[i]) begin
      kl_sb_trk other;
      other = s.trk[t.chain_with[i]];
      if (other.state != KL_TS_IDLE && other.serial == t.chain_serial[i]) strict = 1;
      else begin
        foreach (s.recent[r]) begin
          if (s.recent[r].serial == t.chain_serial[i]) begin
            if (s.recent[r].cyc > t.adm_cyc) strict = 1;
            else loose = 1;
          end
        end
      end
    end
    foreach (s.recent[r]) begin
      if (s.recent[r].cyc >= t.adm_cyc - 1 && s.recent[r].cyc <= t.adm_cyc &&
          (s.recent[r].line == t.line || (s.recent[r].vic_valid && s.recent[r].vic_line == t.line)))
        loose = 1;
    end
    loose = loose | strict;
  endfunction

  // The trackers a lookup met at P1, for messages
  function string chain_text(kl_sb_slice s, kl_sb_trk t);
    string text;
    text = "";
    foreach (t.chain_with[i]) begin
      kl_sb_trk other;
      other = s.trk[t.chain_with[i]];
      if (other.serial == t.chain_serial[i] && other.state != KL_TS_IDLE)
        text = {text, $sformatf(" (active tracker %0d op %0d)", t.chain_with[i], other.op)};
      else
        foreach (s.recent[r])
        if (s.recent[r].serial == t.chain_serial[i])
          text = {
            text,
            $sformatf(
                " (tracker %0d retired at %0d, P1 at %0d)",
                t.chain_with[i],
                s.recent[r].cyc,
                t.adm_cyc
            )
          };
    end
    return text;
  endfunction

  // Ways that retired around P1 and may or may not count as owned
  function int busy_maybe(kl_sb_slice s, kl_sb_trk t);
    int mask;
    mask = 0;
    foreach (s.recent[r]) begin
      if (s.recent[r].owned && s.recent[r].set == t.set && s.recent[r].cyc >= t.adm_cyc - 1 &&
          s.recent[r].cyc <= t.adm_cyc)
        mask[s.recent[r].way] = 1'b1;
    end
    return mask;
  endfunction

  function void probe_result(int slice, longint cyc, int trk, int kind, int way, bit vic_valid,
                             longint vic_line);
    kl_sb_slice s;
    kl_sb_trk t;
    bit chain_strict;
    bit chain_loose;
    bit evb_strict;
    bit evb_loose;
    int hit_way;
    int expect_kind;
    bit allocating;
    bit ok;
    string detail;

    tick(cyc);
    if (slice >= num_slices || trk >= TRK_NUM) begin
      fail($sformatf("result on slice %0d tracker %0d outside the build", slice, trk));
      return;
    end
    s = slices[slice];
    t = s.trk[trk];
    if (t.state != KL_TS_LOOKUP) begin
      fail($sformatf("%s has a result (kind %0d) with no lookup", where_text(slice, trk), kind));
      return;
    end
    note($sformatf(
         "%0d: result %s kind %0d way %0d victim %0d %h",
         cyc,
         where_text(
             slice, trk
         ),
         kind,
         way,
         vic_valid,
         vic_line
         ));

    // Set and way operations learn their line from the way
    if (is_set_way(t.op)) begin
      set_way_result(s, t, kind, way);
      return;
    end

    // A maintenance line operation that acts reports its own kind, and one
    // that finds its resident line needs nothing reports no allocation
    if (kind == MNT_RESULT && is_mnt_line(t.op)) kind = int'(RES_HIT);
    if (kind == int'(RES_NOALLOC_MISS) && is_mnt_line(t.op) && s.where.exists(t.line) &&
        s.dir_state[s.where[t.line]] == int'(ST_VALID)) begin
      mnt_nothing(s, t, s.where[t.line] % num_ways);
      t.kind  = kind;
      t.state = KL_TS_WORK;
      return;
    end

    // A corrected tag error replays the lookup once
    if (kind == int'(RES_REPLAY)) begin
      if (t.replayed)
        fail($sformatf("%s replayed twice for one tag error", where_text(slice, trk)));
      t.replayed = 1;
      replays++;
      enter_wait(s, t, kind, cyc);
      return;
    end
    t.replayed = 0;

    results_checked++;

    // Predict the kind
    if (t.reentry) begin
      chain_strict = 0;
      chain_loose  = 0;
    end else chain_status(s, t, chain_strict, chain_loose);
    evb_strict = evb_busy(s, t.line, t.adm_cyc, 0);
    evb_loose = evb_busy(s, t.line, t.adm_cyc, 1);
    hit_way = -1;
    if (s.where.exists(t.line)) hit_way = s.where[t.line] % num_ways;
    allocating = is_read(t.op) || t.op == int'(OP_STASH_WR) || t.op == int'(OP_ATOMIC);

    if (chain_strict) expect_kind = int'(RES_CHAIN);
    else if (kind == int'(RES_CHAIN) && chain_loose) expect_kind = int'(RES_CHAIN);
    // A maintenance line operation whose line's tracker retires at its P1
    // may still see the way owned, and waits for a retirement in the set
    else if (kind == int'(RES_NO_WAY) && chain_loose && is_mnt_line(t.op))
      expect_kind = int'(RES_NO_WAY);
    else if (kind == int'(RES_NOALLOC_MISS) && evb_strict && hit_way < 0 && is_mnt_line(t.op))
      expect_kind = int'(RES_NOALLOC_MISS);
    else if (evb_strict) expect_kind = int'(RES_EVB_WAIT);
    else if (kind == int'(RES_EVB_WAIT) && evb_loose) expect_kind = int'(RES_EVB_WAIT);
    else if (hit_way >= 0) expect_kind = int'(RES_HIT);
    else if (allocating) expect_kind = int'(RES_MISS);
    else expect_kind = int'(RES_NOALLOC_MISS);

    if (expect_kind == int'(RES_HIT) &&
        s.dir_state[t.set*num_ways+hit_way] == int'(ST_PENDING)) begin
      fail($sformatf(
           "%s line %h is pending in way %0d with no tracker compare match",
           where_text(
               slice, trk
           ),
           t.line,
           hit_way
           ));
    end

    // Victim choice, or the kind and hit way
    if (expect_kind == int'(RES_MISS)) begin
      if (!check_victim(s, t, cyc, kind, way, vic_valid, vic_line, detail))
        fail($sformatf("%s op %0d line %h: %s", where_text(slice, trk), t.op, t.line, detail));
    end else begin
      ok = (kind == expect_kind);
      if (ok && kind == int'(RES_HIT) && way != hit_way) ok = 0;
      if (!ok)
        fail($sformatf(
             "%s op %0d line %h: result kind %0d way %0d, expected kind %0d way %0d%s",
             where_text(
                 slice, trk
             ),
             t.op,
             t.line,
             kind,
             way,
             expect_kind,
             hit_way,
             chain_text(
                 s, t
             )
             ));
    end

    // Follow the design's outcome so that one fault does not cascade
    case (kind)
      int'(RES_CHAIN), int'(RES_EVB_WAIT), int'(RES_NO_WAY): enter_wait(s, t, kind, cyc);
      int'(RES_HIT): begin
        if (hit_way >= 0) apply_hit(s, t, hit_way, cyc);
        else enter_work_without_line(s, t);
      end
      int'(RES_MISS): begin
        if (way >= 0 && way < num_ways) apply_allocation(s, t, way, cyc);
        else enter_work_without_line(s, t);
      end
      int'(RES_NOALLOC_MISS): apply_noalloc(s, t);
      default: begin
        fail($sformatf("%s result kind %0d is not defined", where_text(slice, trk), kind));
        enter_wait(s, t, int'(RES_REPLAY), cyc);
      end
    endcase
  endfunction

  // Compare the design's victim with the model's choice
  function bit check_victim(kl_sb_slice s, kl_sb_trk t, longint cyc, int kind, int way,
                            bit vic_valid, longint vic_line, output string detail);
    int masks[$];
    int owned_now;
    int maybe;
    int valid;
    int certain;
    int subset;
    int candidates;
    bit any_empty;
    bit matched;
    int choices[$];
    int index;

    // Ways released around P1 may count either way
    owned_now = s.owned_ways(t.set);
    maybe = busy_maybe(s, t);
    valid = s.valid_mask(t.set);
    masks.push_back(way_mask[t.cls]);
    if (cyc <= mask_change_cyc[t.cls] + 8) masks.push_back(old_way_mask[t.cls]);

    // The owned ways at P1 come first, then every choice for the ways released
    // around P1
    any_empty = 0;
    certain   = t.busy_ways & ~maybe;
    foreach (masks[m]) begin
      candidates = masks[m] & ~t.busy_ways & ~owned_now;
      if (candidates == 0) any_empty = 1;
      choices.push_back(s.repl.pick_victim(t.set, t.cls, candidates, valid));
      subset = maybe;
      forever begin
        candidates = masks[m] & ~(certain | subset) & ~owned_now;
        if (candidates == 0) any_empty = 1;
        choices.push_back(s.repl.pick_victim(t.set, t.cls, candidates, valid));
        if (subset == 0 || $countones(maybe) > 4) break;
        subset = (subset - 1) & maybe;
      end
      if ($countones(maybe) > 4) begin
        candidates = masks[m] & ~certain & ~owned_now;
        choices.push_back(s.repl.pick_victim(t.set, t.cls, candidates, valid));
      end
    end

    detail = "";
    if (kind == int'(RES_NO_WAY)) begin
      if (any_empty) return 1;
      detail = $sformatf("no candidate way reported, model picks way %0d", choices[0]);
      return 0;
    end
    if (kind != int'(RES_MISS)) begin
      detail = $sformatf("result kind %0d, expected a miss with victim way %0d", kind, choices[0]);
      return 0;
    end

    matched = 0;
    foreach (choices[c]) if (choices[c] == way && way >= 0) matched = 1;
    if (!matched) begin
      detail = $sformatf(
          "victim way %0d, model picks way %0d (candidates %h, owned at P1 %h, released at P1 %h, owned now %h, valid %h, policy P%0d)",
          way,
          choices[0],
          way_mask[t.cls] & ~(t.busy_ways | maybe) & ~owned_now,
          t.busy_ways,
          maybe,
          owned_now,
          valid,
          s.repl.policy_of(
              t.set, t.cls
          )
      );
      return 0;
    end

    index = t.set * num_ways + way;
    if (vic_valid != (s.dir_state[index] != int'(ST_INVALID))) begin
      detail = $sformatf("victim way %0d valid flag %0d, model has state %0d", way, vic_valid,
                         s.dir_state[index]);
      return 0;
    end
    if (vic_valid && vic_line != s.dir_line[index]) begin
      detail =
          $sformatf("victim line %h, model holds %h in way %0d", vic_line, s.dir_line[index], way);
      return 0;
    end
    return 1;
  endfunction

  function void enter_wait(kl_sb_slice s, kl_sb_trk t, int kind, longint cyc);
    t.state = KL_TS_WAIT;
    t.wait_kind = kind;
    t.woken = 0;
    if (kind == int'(RES_NO_WAY)) begin
      t.saw_no_way = 1;
      foreach (s.recent[r]) begin
        if (s.recent[r].set == t.set && s.recent[r].cyc >= t.adm_cyc - 1) t.woken = 1;
      end
    end
    // A chained tracker waits for the youngest tracker that requested its
    // line, and only when there is none for the tracker evicting it
    if (kind == int'(RES_CHAIN)) begin
      bit same_line;
      t.chain_pred = -1;
      same_line = 0;
      foreach (t.chain_same[i]) same_line |= t.chain_same[i];
      foreach (t.chain_serial[i]) begin
        if (t.chain_serial[i] > t.chain_pred && (t.chain_same[i] || !same_line))
          t.chain_pred = t.chain_serial[i];
      end
      t.woken = 1;
      foreach (s.trk[o]) begin
        if (s.trk[o].state != KL_TS_IDLE && s.trk[o].serial == t.chain_pred) t.woken = 0;
      end
      // A victim line released since P1 wakes the request at once
      foreach (s.trk[o]) begin
        if (s.trk[o].state != KL_TS_IDLE && s.trk[o].serial == t.chain_pred && s.trk[o].vic_gone &&
            s.trk[o].line != t.line && s.trk[o].vic_valid && s.trk[o].vic_line == t.line) begin
          t.woken = 1;
          t.woken_cyc = s.trk[o].vic_gone_cyc;
          t.woken_by_release = 1;
        end
      end
    end
    if (kind == int'(RES_EVB_WAIT) && !evb_busy(s, t.line, cyc, 0)) t.woken = 1;
    if (kind == int'(RES_REPLAY)) t.woken = 1;
  endfunction

  // Set and way operations: follow the design, own the way on a hit
  function void set_way_result(kl_sb_slice s, kl_sb_trk t, int kind, int way);
    int index;
    if ((kind == int'(RES_HIT) || kind == MNT_RESULT) && way >= 0 && way < num_ways) begin
      index = t.set * num_ways + way;
      t.way = way;
      t.owns_way = 1;
      if (s.dir_state[index] != int'(ST_INVALID)) begin
        t.line = s.dir_line[index];
        t.line_taken = 1;
      end
      t.kind  = kind;
      t.state = KL_TS_WORK;
      check_owned_way(s, t, way);
      mnt_hit(s, t, way, now);
    end else if (kind == int'(RES_HIT) || kind == int'(RES_MISS) || kind == int'(RES_NOALLOC_MISS)) begin
      t.kind  = kind;
      t.state = KL_TS_WORK;
      if (kind == int'(RES_NOALLOC_MISS)) mnt_nothing(s, t, way);
    end else enter_wait(s, t, kind, t.adm_cyc);
  endfunction

  function void enter_work_without_line(kl_sb_slice s, kl_sb_trk t);
    t.state  = KL_TS_WORK;
    t.kind   = -1;
    t.answer = KL_ANS_NONE;
  endfunction

  // Demand and write-back hits
  function void apply_hit(kl_sb_slice s, kl_sb_trk t, int way, longint cyc);
    int index;
    int others;
    int core_bit;
    index = t.set * num_ways + way;
    t.kind = int'(RES_HIT);
    t.way = way;
    t.owns_way = 1;
    t.state = KL_TS_WORK;
    core_bit = 1 << t.core;
    others = s.dir_cv[index] & ~core_bit;
    t.snp_line = t.line;

    case (t.op)
      int'(OP_RD_SHARED): begin
        hits++;
        s.repl.record_hit(t.set, way);
        if (s.dir_excl[index] && others != 0) begin
          t.snp_op   = int'(SNP_SHARED);
          t.snp_todo = others;
        end
        t.answer = KL_ANS_READ;
      end
      int'(OP_RD_UNIQUE): begin
        hits++;
        s.repl.record_hit(t.set, way);
        t.snp_op   = int'(SNP_INV);
        t.snp_todo = others;
        t.answer   = KL_ANS_DATAE;
      end
      int'(OP_UPGRADE): begin
        hits++;
        s.repl.record_hit(t.set, way);
        t.snp_op   = int'(SNP_INV);
        t.snp_todo = others;
        t.answer   = (s.dir_cv[index] & core_bit) ? KL_ANS_COMP : KL_ANS_DATAE;
      end
      int'(OP_WRITEBACK): begin
        if (s.dir_excl[index] && s.dir_cv[index] == core_bit) t.answer = KL_ANS_WB;
        else t.answer = KL_ANS_STALE;
      end
      int'(OP_EVICT): begin
        s.dir_cv[index] &= ~core_bit;
        if (s.dir_cv[index] == 0) s.dir_excl[index] = 0;
      end
      int'(OP_ATOMIC): begin
        // Every recorded core gives the line up, the requester included
        atomic_hits++;
        s.repl.record_hit(t.set, way);
        t.snp_op = int'(SNP_INV);
        t.snp_todo = s.dir_cv[index];
        t.answer = KL_ANS_AT;
        t.at_outcome = at_hit_outcome(s, t, index);
      end
      default: begin
        // Device and maintenance lookups
        if (t.dev != null) stash.on_hit(s, t, index, cyc);
        else if (is_mnt_line(t.op)) mnt_hit(s, t, way, cyc);
        else unknown[t.line] = 1;
      end
    endcase
  endfunction

  // Miss that takes a victim way
  function void apply_allocation(kl_sb_slice s, kl_sb_trk t, int way, longint cyc);
    int index;
    index = t.set * num_ways + way;
    t.kind = int'(RES_MISS);
    t.way = way;
    t.owns_way = 1;
    t.state = KL_TS_WORK;

    // Victim and its back-invalidation
    t.vic_valid = (s.dir_state[index] != int'(ST_INVALID));
    if (t.vic_valid) begin
      t.vic_line = s.dir_line[index];
      mnt_line_gone(s.id, t.vic_line);
      t.vic_cv = s.dir_cv[index];
      t.vic_dirty = s.dir_dirty[index];
      t.vic_exclusive = s.dir_excl[index];
      s.where.delete(t.vic_line);
      stash.on_victim(t.vic_line, t.vic_dirty);
      if (t.vic_dirty) evb_data[t.vic_line] = array_of(t.vic_line);
      // An exclusive holder may still return dirty data, so its answer decides
      if (t.vic_dirty || !t.vic_exclusive || t.vic_cv == 0)
        leave_refused(s, t.vic_line, t.vic_dirty);
      array_data.delete(t.vic_line);
      poisoned.delete(t.vic_line);
      t.snp_line = t.vic_line;
      t.snp_op = int'(SNP_INV);
      t.snp_victim = 1;

      // A request waiting for an eviction-buffer write of the victim line is
      // held until this tracker retires, and then looks the buffer up again
      foreach (s.trk[o])
      if (s.trk[o].state == KL_TS_WAIT && s.trk[o].wait_kind == int'(RES_EVB_WAIT) &&
          s.trk[o].line == t.vic_line) begin
        s.trk[o].wait_kind = int'(RES_CHAIN);
        s.trk[o].chain_pred = t.serial;
        s.trk[o].woken = 0;
      end
      t.snp_todo = t.vic_cv;
      if (t.vic_dirty)
        s.evb_owed[t.vic_line] = s.evb_owed.exists(t.vic_line) ? s.evb_owed[t.vic_line] + 1 : 1;
      else if (t.vic_exclusive && t.vic_cv != 0)
        s.evb_maybe[t.vic_line] = s.evb_maybe.exists(t.vic_line) ? s.evb_maybe[t.vic_line] + 1 : 1;
    end

    // New line pending in the way
    s.dir_state[index] = int'(ST_PENDING);
    s.dir_line[index] = t.line;
    s.dir_dirty[index] = 0;
    s.dir_excl[index] = 0;
    s.dir_cls[index] = t.cls;
    s.dir_cv[index] = 0;
    s.where[t.line] = index;
    s.repl.record_fill(t.set, way, t.cls);
    mbw_ask(s, t, cyc);

    if (is_read(t.op)) begin
      misses++;
      t.rd_expected = 1;
      t.answer = KL_ANS_DATAE;
    end else if (t.op == int'(OP_ATOMIC)) begin
      atomic_misses++;
      t.rd_expected = 1;
      t.answer = KL_ANS_AT;
      if (!t.vic_valid) t.at_outcome = KL_AT_MISS_EMPTY;
      else if (t.vic_dirty || (t.vic_exclusive && t.vic_cv != 0)) t.at_outcome = KL_AT_MISS_DIRTY;
      else t.at_outcome = KL_AT_MISS_CLEAN;
    end else if (t.dev != null) stash.on_alloc(s, t, index, cyc);
    else unknown[t.line] = 1;
  endfunction

  function void apply_noalloc(kl_sb_slice s, kl_sb_trk t);
    t.kind  = int'(RES_NOALLOC_MISS);
    t.state = KL_TS_WORK;
    if (t.op == int'(OP_WRITEBACK)) t.answer = KL_ANS_STALE;
    else if (t.op != int'(OP_EVICT)) t.answer = KL_ANS_NONE;
    mbw_ask(s, t, now);
    if (t.dev != null) stash.on_noalloc(s, t, now);
  endfunction

  function void probe_retire(int slice, longint cyc, int trk);
    kl_sb_slice s;
    kl_sb_trk t;
    kl_sb_retired_t record;
    tick(cyc);
    if (slice >= num_slices || trk >= TRK_NUM) begin
      fail($sformatf("retirement on slice %0d tracker %0d outside the build", slice, trk));
      return;
    end
    s = slices[slice];
    t = s.trk[trk];
    note($sformatf("%0d: retire %s", cyc, where_text(slice, trk)));
    if (t.state != KL_TS_WORK) begin
      fail($sformatf("%s retires in state %0d", where_text(slice, trk), t.state));
      if (t.state == KL_TS_IDLE) return;
    end else if (t.op == int'(OP_ATOMIC) && t.kind >= 0) begin
      at_retire(s, t, cyc);
    end else if (t.answer == KL_ANS_STALE && !t.answer_sent && t.snoops_done()) begin
      // WB_STALE needs no answer, so it may still be on its way to the core
      kl_sb_stale stale;
      stale = new();
      stale.core = t.core;
      stale.rid = t.rid;
      stale.slice = slice;
      stale.trk = trk;
      stale.line = t.line;
      stale_due.push_back(stale);
    end else if (!t.work_done()) begin
      fail($sformatf(
           "%s (op %0d line %h) retires with work left: snoops %h sent %h answered %h data due %h, answer %0d sent %0d, ack due %0d, write-back data due %0d, memory read %0d done %0d",
           where_text(
               slice, trk
           ),
           t.op,
           t.line,
           t.snp_todo,
           t.snp_sent,
           t.snp_answered,
           t.snp_data_due,
           t.answer,
           t.answer_sent,
           t.ack_due,
           t.wb_data_due,
           t.rd_expected,
           t.rd_done
           ));
    end
    if (t.kind >= 0 && t.alloc_cyc >= 0 && cyc - t.adm_cyc > last_lookup_bound(t) + mbw_own_term(t))
      fail($sformatf(
           "%s took %0d cycles after its last lookup, bound %0d",
           where_text(
               slice, trk
           ),
           cyc - t.adm_cyc,
           last_lookup_bound(t) + mbw_own_term(t)
           ));

    // A victim whose holders returned no data needs no write
    resolve_victim(s, t, cyc);
    if (t.vic_valid && !t.vic_dirty && t.vic_exclusive && !t.snp_dirty)
      s.evb_freed_cyc[t.vic_line] = cyc;
    mnt_retire(s, t, cyc);

    if (t.dev != null) stash.on_retire(s, t, cyc);
    mbw_retire(s, t, cyc);

    // The victim has left its way by now, so its line was released
    if (t.kind == int'(RES_MISS) && t.owns_way && !t.vic_gone)
      fail($sformatf(
           "%s (op %0d line %h) retires without releasing its victim line%s",
           where_text(
               slice, trk
           ),
           t.op,
           t.line,
           t.vic_valid ? $sformatf(
               " %h", t.vic_line
           ) : " (no victim)"
           ));
    if (t.vic_gone) s.vic_gone_end[trk] = cyc;

    // Keep the retirement for lookups that met it at P1
    record.index = trk;
    record.serial = t.serial;
    record.cyc = cyc;
    record.line = t.line;
    record.vic_valid = t.vic_valid && !t.vic_gone;
    record.vic_line = t.vic_line;
    record.set = t.set;
    record.way = t.way;
    record.owned = t.owns_way;
    s.recent.push_back(record);
    while (s.recent.size() > 0 && s.recent[0].cyc < cyc - 8) void'(s.recent.pop_front());

    // Wake the trackers that wait on this one
    foreach (s.trk[o]) begin
      kl_sb_trk other;
      other = s.trk[o];
      if (other.state != KL_TS_WAIT || o == trk) continue;
      if (other.wait_kind == int'(RES_CHAIN) && other.chain_pred == t.serial && !other.woken) begin
        other.woken = 1;
        other.woken_cyc = cyc;
      end
      if (other.wait_kind == int'(RES_NO_WAY) && other.set == t.set) other.woken = 1;
    end

    t.clear();
  endfunction

  // Victim-line release probe of one slice, taken after the lookup results
  // of the cycle and before its admissions, whose P1 compare it governs.
  // The bit of a tracker drops in the cycle after its retirement probe.
  function void probe_vic_gone(int slice, longint cyc, bit [63:0] gone);
    kl_sb_slice s;
    bit [63:0] rose;
    bit [63:0] fell;
    if (slice >= num_slices) return;
    s = slices[slice];
    rose = gone & ~s.vic_gone_seen;
    fell = s.vic_gone_seen & ~gone;
    s.vic_gone_seen = gone;
    for (int i = 0; i < 64; i++) begin
      if (i >= TRK_NUM) begin
        if (rose[i])
          fail($sformatf(
               "slice %0d releases the victim line of tracker %0d outside the build", slice, i));
        continue;
      end
      if (rose[i]) victim_release(s, s.trk[i], cyc);
      if (gone[i] && !rose[i] && !s.trk[i].vic_gone && s.vic_gone_end[i] != cyc - 1)
        fail($sformatf(
             "%s still shows its victim line released (state %0d, op %0d line %h)",
             where_text(
                 slice, i
             ),
             s.trk[i].state,
             s.trk[i].op,
             s.trk[i].line
             ));
      if (fell[i] && s.trk[i].vic_gone)
        fail($sformatf(
             "%s (op %0d line %h) takes back the release of victim line %h",
             where_text(
                 slice, i
             ),
             s.trk[i].op,
             s.trk[i].line,
             s.trk[i].vic_line
             ));
    end
  endfunction

  // A tracker releases its victim line once the victim has left its way.
  // The requests chained behind it for that line are woken as at its
  // retirement.
  function void victim_release(kl_sb_slice s, kl_sb_trk t, longint cyc);
    int woken;
    if (t.state == KL_TS_IDLE) begin
      fail($sformatf("%s releases a victim line while idle", where_text(s.id, t.index)));
      return;
    end
    if (t.vic_gone) begin
      fail($sformatf(
           "%s releases victim line %h again, first at cycle %0d",
           where_text(
               s.id, t.index
           ),
           t.vic_line,
           t.vic_gone_cyc
           ));
      return;
    end
    if (t.state != KL_TS_WORK || t.kind != int'(RES_MISS)) begin
      fail($sformatf(
           "%s (op %0d line %h, state %0d, result %0d) releases a victim line with no allocation",
           where_text(
               s.id, t.index
           ),
           t.op,
           t.line,
           t.state,
           t.kind
           ));
      return;
    end
    if (t.vic_valid && (t.snp_answered != t.snp_todo || t.snp_data_due != 0))
      fail($sformatf(
           "%s releases victim line %h before its back-invalidation is answered (holders %h, answered %h, data due %h)",
           where_text(
               s.id, t.index
           ),
           t.vic_line,
           t.snp_todo,
           t.snp_answered,
           t.snp_data_due
           ));
    resolve_victim(s, t, cyc);
    t.vic_gone = 1;
    t.vic_gone_cyc = cyc;

    // The entry reserved for a held victim that came back clean may still
    // match a P1 compare in the cycle of the release
    if (t.vic_valid && !t.vic_dirty && t.vic_exclusive && t.vic_cv != 0 && !t.snp_dirty)
      s.evb_drop_cyc[t.vic_line] = cyc;
    vic_releases++;
    if (!t.vic_valid) return;
    woken = 0;
    foreach (s.trk[o]) begin
      kl_sb_trk other;
      other = s.trk[o];
      if (other.line == t.vic_line && other.adm_cyc == cyc - 1 && !other.reentry) release_edge_before++;
      if (other.state != KL_TS_WAIT || other.wait_kind != int'(RES_CHAIN) || other.woken) continue;
      if (other.chain_pred != t.serial || other.line != t.vic_line) continue;
      other.woken = 1;
      other.woken_cyc = cyc;
      other.woken_by_release = 1;
      woken++;
    end
    vic_release_wakes += woken;
    note($sformatf(
         "%0d: %s releases victim line %h, waking %0d",
         cyc,
         where_text(
             s.id, t.index
         ),
         t.vic_line,
         woken
         ));
  endfunction

  // Shortest wait from a wake-up to the re-entry
  function longint shorter(longint shortest, longint gap);
    return (shortest < 0 || gap < shortest) ? gap : shortest;
  endfunction

  function longint last_lookup_bound(kl_sb_trk t);
    if (t.op == int'(OP_ATOMIC)) return at_bound;
    if (t.dev != null && t.rd_error) return merge_fail_bound;
    return own_bound;
  endfunction

  // Once every victim holder has answered, settle the eviction buffer entry
  function void resolve_victim(kl_sb_slice s, kl_sb_trk t, longint cyc);
    if (!t.snp_victim || !t.vic_valid) return;
    if (t.snp_answered != t.snp_todo || t.snp_data_due != 0) return;
    if (t.kind == int'(RES_MISS)) leave_refused(s, t.vic_line, t.vic_dirty || t.snp_dirty);
    if (!t.vic_dirty && t.vic_exclusive && t.vic_cv != 0) begin
      if (s.evb_maybe.exists(t.vic_line) && s.evb_maybe[t.vic_line] > 0) begin
        s.evb_maybe[t.vic_line]--;
        if (t.snp_dirty)
          s.evb_owed[t.vic_line] = s.evb_owed.exists(t.vic_line) ? s.evb_owed[t.vic_line] + 1 : 1;
        else s.evb_freed_cyc[t.vic_line] = cyc;
      end
    end
    t.snp_victim = 0;
  endfunction

  // Core port

  function void core_req(int core, longint cyc, int op, int rid, int cls, longint line);
    kl_sb_req r;
    kl_core_state_e state;
    tick(cyc);
    for (int i = 0; i < requests[core].size(); i++) begin
      if (requests[core][i].rid == rid)
        fail($sformatf("core %0d reuses request ID %0d while it is outstanding", core, rid));
    end
    r = new();
    r.op = op;
    r.rid = rid;
    r.cls = cls;
    r.line = line;
    r.slice = kl_line_slice(line, num_slices);
    r.cyc = cyc;
    requests[core].push_back(r);

    // Copy state of the sender
    state = copy_of(core, line);
    case (op)
      int'(REQ_WRITEBACK): begin
        if (state != KL_CS_M)
          fail($sformatf(
               "core %0d writes back line %h that it holds in state %0d", core, line, state));
        else set_copy(core, line, KL_CS_WB);
      end
      int'(REQ_EVICT): begin
        set_copy(core, line, KL_CS_I);
        evict_cyc[key(core, line)] = cyc;
      end
      int'(REQ_RD_SHARED), int'(REQ_RD_UNIQUE): begin
        if (state == KL_CS_M || (state == KL_CS_WB && !write_back_going(core, line)))
          fail($sformatf("core %0d reads line %h that it holds dirty", core, line));
        set_copy(core, line, KL_CS_I);
      end
      default: ;
    endcase
  endfunction

  // A write-back whose data leaves in the cycle of the core's next request
  function bit write_back_going(int core, longint line);
    kl_sb_slice s;
    s = slices[kl_line_slice(line, num_slices)];
    foreach (s.trk[t]) begin
      if (s.trk[t].state == KL_TS_WORK && s.trk[t].wb_data_due && s.trk[t].core == core &&
          s.trk[t].line == line)
        return 1;
    end
    return 0;
  endfunction

  function kl_sb_trk answering(int core, int slice, int trk, string what);
    kl_sb_trk t;
    if (slice >= num_slices || trk >= TRK_NUM) begin
      fail($sformatf(
           "core %0d got %s from slice %0d tracker %0d outside the build", core, what, slice, trk));
      return null;
    end
    t = slices[slice].trk[trk];
    if (t.state != KL_TS_WORK) begin
      fail($sformatf(
           "core %0d got %s from %s, which has no work in progress",
           core,
           what,
           where_text(
               slice, trk
           )
           ));
      return null;
    end
    return t;
  endfunction

  function void core_rsp_down(int core, longint cyc, int op, int rid, int slice, int trk);
    kl_sb_trk t;
    kl_sb_slice s;
    int index;
    tick(cyc);

    // WB_STALE of a tracker that has already retired
    if (op == int'(DRSP_WB_STALE)) begin
      foreach (stale_due[i]) begin
        if (stale_due[i].core == core && stale_due[i].rid == rid && stale_due[i].slice == slice &&
            stale_due[i].trk == trk) begin
          if (copy_of(core, stale_due[i].line) == KL_CS_WB)
            fail($sformatf(
                 "%s sent WB_STALE to core %0d, whose dirty line %h no snoop took",
                 where_text(
                     slice, trk
                 ),
                 core,
                 stale_due[i].line
                 ));
          set_copy(core, stale_due[i].line, KL_CS_I);
          stale_due.delete(i);
          return;
        end
      end
    end

    if (op == int'(DRSP_AT_GO)) begin
      at_go(core, cyc, rid, slice, trk);
      return;
    end

    t = answering(core, slice, trk, $sformatf("response %0d", op));
    if (t == null) return;
    s = slices[slice];
    if (t.core != core || t.rid != rid || t.op > int'(OP_EVICT)) begin
      fail($sformatf(
           "core %0d rid %0d got response %0d of %s, which serves core %0d rid %0d",
           core,
           rid,
           op,
           where_text(
               slice, trk
           ),
           t.core,
           t.rid
           ));
      return;
    end
    if (t.answer_sent) begin
      fail($sformatf("%s answers core %0d twice", where_text(slice, trk), core));
      return;
    end
    t.answer_sent = 1;
    grants_checked++;
    index = t.set * num_ways + t.way;

    case (op)
      int'(DRSP_COMP): begin
        if (t.answer != KL_ANS_COMP)
          fail($sformatf("%s sent COMP, expected answer %0d", where_text(slice, trk), t.answer));
        if (!t.snoops_done())
          fail($sformatf("%s sent COMP before every snoop was answered", where_text(slice, trk)));
        if (t.way >= 0) begin
          s.dir_cv[index]   = 1 << core;
          s.dir_excl[index] = 1;
          if (t.snp_dirty) s.dir_dirty[index] = 1;
        end
        set_copy(core, t.line, KL_CS_E);
        if (!copy_data.exists(key(core, t.line))) copy_data[key(core, t.line)] = value_of(t.line);
        t.ack_due = 1;
        acks_owed[key(core, t.line)] = acks_owed.exists(key(core, t.line)) ?
            acks_owed[key(core, t.line)] + 1 : 1;
        check_line(t.line);
      end
      int'(DRSP_WB_GO): begin
        if (t.answer != KL_ANS_WB)
          fail($sformatf("%s sent WB_GO, expected answer %0d", where_text(slice, trk), t.answer));
        t.wb_data_due = 1;
      end
      int'(DRSP_WB_STALE): begin
        if (t.answer != KL_ANS_STALE)
          fail($sformatf("%s sent WB_STALE, expected answer %0d", where_text(slice, trk), t.answer
               ));
        if (copy_of(core, t.line) == KL_CS_WB)
          fail($sformatf(
               "%s sent WB_STALE to core %0d, whose dirty line %h no snoop took",
               where_text(
                   slice, trk
               ),
               core,
               t.line
               ));
        set_copy(core, t.line, KL_CS_I);
      end
      default: fail($sformatf("%s sent response op %0d", where_text(slice, trk), op));
    endcase
  endfunction

  function void core_data_down(int core, longint cyc, int op, bit err, int rid, int slice, int trk,
                               bit [511:0] data);
    kl_sb_trk t;
    kl_sb_slice s;
    int index;
    int others;
    int expect_op;
    bit expect_err;
    tick(cyc);
    t = answering(core, slice, trk, "data");
    if (t == null) return;
    s = slices[slice];
    if (op == int'(DDAT_DATA_AT) || t.op == int'(OP_ATOMIC)) begin
      fail($sformatf(
           "core %0d rid %0d got data op %0d from %s, which serves op %0d",
           core,
           rid,
           op,
           where_text(
               slice, trk
           ),
           t.op
           ));
      return;
    end
    if (t.core != core || t.rid != rid || t.op > int'(OP_EVICT)) begin
      fail($sformatf(
           "core %0d rid %0d got data of %s, which serves core %0d rid %0d",
           core,
           rid,
           where_text(
               slice, trk
           ),
           t.core,
           t.rid
           ));
      return;
    end
    if (t.answer_sent) begin
      fail($sformatf("%s answers core %0d twice", where_text(slice, trk), core));
      return;
    end
    t.answer_sent = 1;
    grants_checked++;
    if (t.answer != KL_ANS_READ && t.answer != KL_ANS_DATAE) begin
      fail($sformatf("%s sent data, expected answer %0d", where_text(slice, trk), t.answer));
      return;
    end

    // Grants wait for the snoops of the line and for the fill
    if (!t.snp_victim && !t.snoops_done())
      fail($sformatf("%s sent data before every snoop was answered", where_text(slice, trk)));
    if (t.rd_expected && !t.rd_done)
      fail($sformatf("%s sent data before its memory read returned", where_text(slice, trk)));

    // DATA_E unless another holder is left
    index  = t.set * num_ways + t.way;
    others = 0;
    if (t.kind == int'(RES_HIT)) begin
      others = s.dir_cv[index] & ~(1 << core);
      others &= ~(t.snp_todo & ~t.snp_shared);
    end
    expect_op = (t.answer == KL_ANS_DATAE || others == 0) ? int'(DDAT_DATA_E) : int'(DDAT_DATA_S);
    if (op != expect_op)
      fail($sformatf(
           "%s sent data op %0d for op %0d line %h, expected %0d (vector %h, snooped %h, kept %h)",
           where_text(
               slice, trk
           ),
           op,
           t.op,
           t.line,
           expect_op,
           (t.kind == int'(RES_HIT)) ? s.dir_cv[index] : 0,
           t.snp_todo,
           t.snp_shared
           ));

    // Error flag both ways: a failed fill or an uncorrectable hit, and nothing else
    expect_err = (t.kind == int'(RES_MISS) && t.rd_error) ||
        (t.kind == int'(RES_HIT) && poisoned.exists(t.line));
    if (expect_err && !err)
      fail($sformatf(
           "%s sent data of line %h without the error flag after %s",
           where_text(
               slice, trk
           ),
           t.line,
           t.rd_error ? "a failed memory read" : "an uncorrectable array error"
           ));
    if (err && !expect_err)
      fail($sformatf(
           "%s sent data of line %h with the error flag, expected none",
           where_text(
               slice, trk
           ),
           t.line
           ));
    if (!err && t.kind == int'(RES_HIT) && refused.exists(t.line)) refused_hits++;
    if (!err && !unknown.exists(t.line)) begin
      if (t.kind == int'(RES_MISS))
        check_copy($sformatf("data to core %0d from %s", core, where_text(slice, trk)),
                   "memory copy", data, memory_of(t.line), '1);
      else
        check_copy($sformatf("data to core %0d from %s", core, where_text(slice, trk)),
                   "array copy", data, array_of(t.line), '1);
    end
    if (!err)
      check_data($sformatf("data to core %0d from %s", core, where_text(slice, trk)), t.line, data,
                 '1);

    // Directory and core copy after the grant
    if (t.way >= 0) begin
      if (t.kind == int'(RES_MISS) && t.rd_error) begin
        s.dir_state[index] = int'(ST_INVALID);
        s.where.delete(t.line);
        s.dir_cv[index] = 0;
        mnt_line_gone(slice, t.line);
      end else begin
        if (t.kind == int'(RES_MISS)) begin
          array_data[t.line] = memory_of(t.line);
          poisoned.delete(t.line);
        end
        s.dir_state[index] = int'(ST_VALID);
        s.dir_cv[index] = others | (err ? 0 : (1 << core));
        s.dir_excl[index] = !err && (op == int'(DDAT_DATA_E));
        if (t.kind == int'(RES_HIT) && t.snp_dirty) s.dir_dirty[index] = 1;
      end
    end
    if (!err) copy_data[key(core, t.line)] = data;
    set_copy(core, t.line, err ? KL_CS_I : ((op == int'(DDAT_DATA_E)) ? KL_CS_E : KL_CS_S));
    t.ack_due = 1;
    acks_owed[key(core, t.line)] = acks_owed.exists(key(core, t.line)) ?
        acks_owed[key(core, t.line)] + 1 : 1;
    check_line(t.line);
  endfunction

  function void core_snoop(int core, longint cyc, int op, int slice, int trk, longint line);
    kl_sb_trk t;
    tick(cyc);
    t = answering(core, slice, trk, "a snoop");
    if (t == null) return;
    if (line != t.snp_line || op != t.snp_op || !t.snp_todo[core] || t.snp_sent[core]) begin
      fail($sformatf(
           "%s snooped core %0d with op %0d line %h, expected op %0d line %h to cores %h (sent %h)",
           where_text(
               slice, trk
           ),
           core,
           op,
           line,
           t.snp_op,
           t.snp_line,
           t.snp_todo,
           t.snp_sent
           ));
      return;
    end
    if (acks_owed.exists(key(core, line)) && acks_owed[key(core, line)] > 0)
      fail($sformatf(
           "%s snooped core %0d for line %h while it owes COMP_ACK",
           where_text(
               slice, trk
           ),
           core,
           line
           ));
    t.snp_sent[core] = 1'b1;
    snoops_checked++;
  endfunction

  function void core_snoop_resp(int core, longint cyc, int slice, int trk, bit shared,
                                bit data_follows);
    kl_sb_trk t;
    kl_core_state_e state;
    tick(cyc);
    t = answering(core, slice, trk, "a snoop response");
    if (t == null) return;
    if (!t.snp_sent[core] || t.snp_answered[core]) begin
      fail($sformatf(
           "core %0d answers a snoop of %s that is not outstanding", core, where_text(slice, trk)));
      return;
    end
    t.snp_answered[core] = 1'b1;

    // The answer must match the copy the model holds
    state = copy_of(core, t.snp_line);
    if ((state == KL_CS_M || state == KL_CS_WB) && !data_follows)
      fail($sformatf("core %0d answers a snoop of dirty line %h without data", core, t.snp_line));
    if (data_follows && state != KL_CS_M && state != KL_CS_WB)
      fail($sformatf(
           "core %0d returns data for line %h that it holds in state %0d", core, t.snp_line, state
           ));
    // A core may answer from S and send EVICT in the same cycle, reported first
    if (shared && state == KL_CS_I && evict_cyc.exists(
            key(core, t.snp_line)
        ) && evict_cyc[key(
            core, t.snp_line
        )] == cyc && t.snp_op == int'(SNP_SHARED)) begin
      t.snp_shared[core] = 1'b1;
      shared = 0;
    end else if (shared && (t.snp_op == int'(SNP_INV) || state == KL_CS_WB || state == KL_CS_I))
      fail($sformatf(
           "core %0d keeps line %h after snoop op %0d in state %0d",
           core,
           t.snp_line,
           t.snp_op,
           state
           ));

    if (shared) begin
      t.snp_shared[core] = 1'b1;
      set_copy(core, t.snp_line, KL_CS_S);
    end else set_copy(core, t.snp_line, KL_CS_I);

    if (data_follows) begin
      t.snp_dirty = 1;
      if (t.snp_data_early[core]) t.snp_data_early[core] = 1'b0;
      else t.snp_data_due[core] = 1'b1;
    end
    if (t.snp_victim) resolve_victim(slices[slice], t, cyc);
    if (t.dev != null) stash.try_perform(slices[slice], t, cyc);
  endfunction

  function void core_data_up(int core, longint cyc, int slice, int trk, bit [511:0] data);
    kl_sb_trk t;
    kl_sb_slice s;
    int index;
    tick(cyc);
    t = answering(core, slice, trk, "data up");
    if (t == null) return;
    s = slices[slice];

    // Write-back data after WB_GO
    if (t.wb_data_due && core == t.core) begin
      t.wb_data_due = 0;
      check_data($sformatf("write-back data of core %0d", core), t.line, data, '1);
      if (copy_data.exists(key(core, t.line)))
        check_copy($sformatf("write-back data of core %0d", core), "core copy", data, copy_data[key(
                   core, t.line)], '1);
      array_data[t.line] = data;
      poisoned.delete(t.line);
      stash.clear_poison(t.line);
      copy_data.delete(key(core, t.line));
      index = t.set * num_ways + t.way;
      if (t.way >= 0) begin
        s.dir_dirty[index] = 1;
        s.dir_cv[index] &= ~(1 << core);
        s.dir_excl[index] = 0;
      end
      set_copy(core, t.line, KL_CS_I);
      return;
    end

    // Snoop data, before or after its response
    check_data($sformatf("snoop data of core %0d", core), t.snp_line, data, '1);
    if (copy_data.exists(key(core, t.snp_line)))
      check_copy($sformatf("snoop data of core %0d", core), "core copy", data, copy_data[key(
                 core, t.snp_line)], '1);
    t.snp_value = data;
    if (t.snp_victim || (t.vic_valid && t.snp_line == t.vic_line)) evb_data[t.snp_line] = data;
    else begin
      array_data[t.snp_line] = data;
      poisoned.delete(t.snp_line);
      stash.clear_poison(t.snp_line);
    end
    if (t.snp_data_due[core]) t.snp_data_due[core] = 1'b0;
    else if (t.snp_sent[core] && !t.snp_answered[core]) t.snp_data_early[core] = 1'b1;
    else
      fail($sformatf("core %0d sends data that %s did not ask for", core, where_text(slice, trk)));
    if (t.snp_victim) resolve_victim(s, t, cyc);
    if (t.dev != null) stash.try_perform(s, t, cyc);
  endfunction

  function void core_comp_ack(int core, longint cyc, int slice, int trk);
    kl_sb_trk t;
    tick(cyc);
    t = answering(core, slice, trk, "COMP_ACK");
    if (t == null) return;
    if (!t.ack_due || t.core != core) begin
      fail($sformatf("core %0d sends COMP_ACK that %s does not expect", core, where_text(slice, trk)
           ));
      return;
    end
    t.ack_due = 0;
    if (acks_owed.exists(key(core, t.line))) begin
      acks_owed[key(core, t.line)]--;
      if (acks_owed[key(core, t.line)] == 0) acks_owed.delete(key(core, t.line));
    end
  endfunction

  function void core_store(int core, longint cyc, longint line, bit [511:0] data);
    kl_core_state_e state;
    kl_sb_slice s;
    int index;
    tick(cyc);
    state = copy_of(core, line);
    if (state != KL_CS_E && state != KL_CS_M) begin
      fail($sformatf("core %0d stores to line %h that it holds in state %0d", core, line, state));
      return;
    end
    set_copy(core, line, KL_CS_M);
    copy_data[key(core, line)] = data;
    latest[line] = data;
    unknown.delete(line);

    // The directory must name this core as the exclusive holder
    s = slices[kl_line_slice(line, num_slices)];
    if (!s.where.exists(line)) begin
      if (!victim_in_flight(s, line, core))
        fail($sformatf("core %0d holds line %h in M, which the cache does not hold", core, line));
      return;
    end
    index = s.where[line];
    if (!s.dir_cv[index][core] || !s.dir_excl[index])
      fail($sformatf(
           "core %0d holds line %h in M, directory has vector %h exclusive %0d",
           core,
           line,
           s.dir_cv[index],
           s.dir_excl[index]
           ));
  endfunction

  // A victim whose back-invalidation has not reached the core yet
  function bit victim_in_flight(kl_sb_slice s, longint line, int core);
    foreach (s.trk[t]) begin
      if (s.trk[t].state == KL_TS_WORK && s.trk[t].vic_valid && s.trk[t].vic_line == line &&
          s.trk[t].vic_cv[core] && !s.trk[t].snp_answered[core])
        return 1;
    end
    return 0;
  endfunction

  // At most one core in E or M, and the vector covers every copy
  function void check_line(longint line);
    int owners;
    int copies;
    kl_sb_slice s;
    int cv;
    owners = 0;
    copies = 0;
    for (int core = 0; core < num_cores; core++) begin
      kl_core_state_e state;
      state = copy_of(core, line);
      if (state == KL_CS_E || state == KL_CS_M) owners++;
      if (state != KL_CS_I && state != KL_CS_WB) copies |= 1 << core;
    end
    if (owners > 1) fail($sformatf("line %h has %0d cores in E or M", line, owners));
    if (owners == 1 && copies != 0 && $countones(copies) > 1)
      fail($sformatf("line %h is exclusive in one core and shared by others (%h)", line, copies));
    s  = slices[kl_line_slice(line, num_slices)];
    cv = s.where.exists(line) ? s.dir_cv[s.where[line]] : 0;
    if ((copies & ~cv) != 0)
      fail($sformatf("line %h is held by cores %h outside its vector %h", line, copies, cv));
  endfunction

  // Memory

  function void mem_read(int slice, longint cyc, int id, longint addr);
    kl_sb_trk t;
    longint   line;
    tick(cyc);
    line = (addr >> 6) & ((longint'(1) << MSG_LINE_W) - 1);
    if (slice >= num_slices || id >= TRK_NUM) begin
      fail($sformatf("memory read on slice %0d ID %0d outside the build", slice, id));
      return;
    end
    t = slices[slice].trk[id];
    if (t.state != KL_TS_WORK || !t.rd_expected || t.rd_issued || t.line != line) begin
      fail($sformatf(
           "slice %0d reads line %h with ID %0d, which expects no such read", slice, line, id));
      return;
    end
    if (evb_busy(slices[slice], line, cyc, 0))
      fail($sformatf("slice %0d reads line %h while its write to memory is outstanding", slice, line
           ));
    t.rd_issued = 1;
  endfunction

  function void mem_read_done(int slice, longint cyc, int id, bit err);
    kl_sb_trk t;
    tick(cyc);
    if (slice >= num_slices || id >= TRK_NUM) return;
    t = slices[slice].trk[id];
    if (!t.rd_issued || t.rd_done) begin
      fail($sformatf("slice %0d gets read data for ID %0d, which has no read outstanding", slice, id
           ));
      return;
    end
    t.rd_done  = 1;
    t.rd_error = err;
    if (t.dev != null) stash.on_read_done(slices[slice], t, err, cyc);
  endfunction

  function void mem_write(int slice, longint cyc, int id, longint addr, bit [511:0] data,
                          bit [63:0] strb);
    kl_sb_slice s;
    longint line;
    bit [63:0] checked;
    tick(cyc);
    line = (addr >> 6) & ((longint'(1) << MSG_LINE_W) - 1);
    if (slice >= num_slices) begin
      fail($sformatf("memory write on slice %0d outside the build", slice));
      return;
    end
    s = slices[slice];
    if (s.wr_line.exists(id)) fail($sformatf("slice %0d reuses write ID %0d", slice, id));

    mbw_check_write(s, line, cyc);

    // Only dirty data owed to memory may be written
    if (s.evb_owed.exists(line) && s.evb_owed[line] > 0) s.evb_owed[line]--;
    else if (s.evb_maybe.exists(line) && s.evb_maybe[line] > 0) s.evb_maybe[line]--;
    else if (!unknown.exists(line))
      fail($sformatf("slice %0d writes line %h to memory, which owes no dirty data", slice, line));

    checked = stash.on_mem_write(slice, id, line, strb, data);
    check_data($sformatf("memory write of slice %0d", slice), line, data, checked);
    if (evb_data.exists(line))
      check_copy($sformatf("memory write of slice %0d line %h", slice, line),
                 "eviction buffer copy", data, evb_data[line], checked);
    for (int core = 0; core < num_cores; core++) begin
      kl_core_state_e state;
      state = copy_of(core, line);
      if (state == KL_CS_M || state == KL_CS_WB)
        fail($sformatf("line %h written to memory while core %0d holds it dirty", line, core));
    end
    s.wr_line[id] = line;
    writes_checked++;
    s.wr_data[id] = data;
    s.wr_strb[id] = strb;
  endfunction

  function void mem_write_resp(int slice, longint cyc, int id, bit err);
    kl_sb_slice s;
    longint line;
    bit [511:0] merged;
    tick(cyc);
    if (slice >= num_slices) return;
    s = slices[slice];
    if (!s.wr_line.exists(id)) begin
      fail($sformatf(
           "slice %0d gets a write response for ID %0d with no write outstanding", slice, id));
      return;
    end
    line = s.wr_line[id];
    note($sformatf(
         "%0d: write response slice %0d ID %0d line %h error %0d", cyc, slice, id, line, err));
    if (!err) begin
      merged = memory_of(line);
      for (int b = 0; b < 64; b++) if (s.wr_strb[id][b]) merged[b*8+:8] = s.wr_data[id][b*8+:8];
      memory[line] = merged;
      if (s.wr_strb[id] == '1) refused.delete(line);
    end else if (s.where.exists(line) && s.dir_state[s.where[line]] == int'(ST_VALID)) begin
      // A cleaned line stays in the array with the data memory refused
      refused[line] = 1;
      refused_kept++;
      lost_lines++;
    end else begin
      // The line has left the array, and reads return what memory still holds
      latest[line] = memory_of(line);
      lost_lines++;
    end
    stash.on_mem_write_resp(slice, id, err, cyc);
    mnt_write_resp(slice, line, cyc);
    if (!evb_busy(s, line, cyc, 0)) evb_data.delete(line);
    s.wr_line.delete(id);
    s.wr_data.delete(id);
    s.wr_strb.delete(id);
    s.evb_freed_cyc[line] = cyc;
    foreach (s.trk[t]) begin
      if (s.trk[t].state == KL_TS_WAIT && s.trk[t].wait_kind == int'(RES_EVB_WAIT) &&
          s.trk[t].line == line && !evb_busy(
              s, line, cyc, 0
          ))
        s.trk[t].woken = 1;
    end
  endfunction

  // End of test

  function void final_check();
    int busy;
    busy = 0;
    stash.final_check();
    foreach (slices[s]) begin
      foreach (slices[s].trk[t]) begin
        if (slices[s].trk[t].state != KL_TS_IDLE) begin
          busy++;
          fail($sformatf(
               "%s still active at the end (op %0d line %h state %0d)",
               where_text(
                   s, t
               ),
               slices[s].trk[t].op,
               slices[s].trk[t].line,
               slices[s].trk[t].state
               ));
        end
      end
      foreach (slices[s].wr_line[id])
      fail($sformatf(
           "slice %0d write ID %0d of line %h has no response", s, id, slices[s].wr_line[id]));
      foreach (slices[s].evb_owed[line]) begin
        if (slices[s].evb_owed[line] > 0)
          fail($sformatf("slice %0d never wrote dirty line %h to memory", s, line));
      end
    end
    foreach (requests[core]) begin
      for (int i = 0; i < requests[core].size(); i++)
      fail($sformatf(
           "core %0d request rid %0d op %0d line %h was never looked up",
           core,
           requests[core][i].rid,
           requests[core][i].op,
           requests[core][i].line
           ));
    end
    foreach (acks_owed[k]) fail($sformatf("COMP_ACK owed for key %h at the end", k));
    foreach (stale_due[i])
    fail($sformatf(
         "WB_STALE of slice %0d tracker %0d never reached core %0d",
         stale_due[i].slice,
         stale_due[i].trk,
         stale_due[i].core
         ));
    foreach (at_due[i])
    fail($sformatf(
         "DATA_AT of slice %0d tracker %0d never reached core %0d",
         at_due[i].slice,
         at_due[i].trk,
         at_due[i].core
         ));

    // Every clean line matches memory
    foreach (latest[line]) begin
      bit dirty;
      kl_sb_slice s;
      if (unknown.exists(line)) continue;
      s = slices[kl_line_slice(line, num_slices)];
      dirty = s.where.exists(line) && (s.dir_dirty[s.where[line]] || refused.exists(line));
      for (int core = 0; core < num_cores; core++) begin
        if (copy_of(core, line) == KL_CS_M || copy_of(core, line) == KL_CS_WB) dirty = 1;
      end
      if (!dirty && memory_of(line) != latest[line])
        fail($sformatf("memory holds a stale copy of clean line %h", line));
    end

    // Every copy a core holds is in its line's vector, and the array copy
    // of a line that no core holds in M is the latest value
    foreach (core_state[copy_key]) begin
      longint line;
      int core;
      kl_sb_slice s;
      line = copy_key & ((longint'(1) << 40) - 1);
      core = int'(copy_key >> 40);
      s = slices[kl_line_slice(line, num_slices)];
      if (core_state[copy_key] == int'(KL_CS_WB)) continue;
      if (!s.where.exists(line) || !s.dir_cv[s.where[line]][core])
        fail($sformatf(
             "core %0d holds line %h in state %0d outside its vector at the end",
             core,
             line,
             core_state[copy_key]
             ));
      else if (core_state[copy_key] != int'(KL_CS_M)) check_line(line);
    end
    foreach (array_data[line]) begin
      bit held_dirty;
      held_dirty = 0;
      for (int core = 0; core < num_cores; core++)
      if (copy_of(core, line) == KL_CS_M) held_dirty = 1;
      if (!held_dirty && !unknown.exists(line) && array_data[line] != value_of(line))
        fail($sformatf("array copy of line %h is not its latest value at the end", line));
    end

    $display(
        "[SB] final: %0d demand hits, %0d demand misses, %0d replays, %0d lines lost to write errors (%0d kept in the array and read %0d times there, %0d of them left since), %0d errors",
        hits, misses, replays, lost_lines, refused_kept, refused_hits, refused_left, errors);
    $display("[SB] checked %0d lookup results, %0d grants, %0d snoops and %0d memory writes",
             results_checked, grants_checked, snoops_checked, writes_checked);
    mbw_summary();
    if (vic_releases != 0)
      $display(
          "[SB] %0d victim lines released, waking %0d chained requests, shortest re-entry %0d cycles after a release and %0d after a retirement, %0d lookups of a victim line at P1 in its release cycle and %0d in the cycle before",
          vic_releases, vic_release_wakes, reentry_gap_release, reentry_gap_retire,
          release_edge_after, release_edge_before);
    if (atomics_seen)
      $display(
          "[SB] atomics: %0d AT_GO, %0d DATA_AT checked, %0d performed (%0d wrote), %0d with error, %0d hits, %0d misses, %0d fetched again, %0d stray AT_DATA",
          at_gos, data_at_checked, atomics_performed, atomics_written, atomic_errors, atomic_hits,
          atomic_misses, at_refetches, at_stray);
  endfunction

  function int error_count();
    return errors;
  endfunction

  function longint demand_misses();
    return misses;
  endfunction

  function longint demand_hits();
    return hits;
  endfunction
endclass

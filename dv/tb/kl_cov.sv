// Functional coverage of the test plan

package kl_cov_pkg;
  import kl_ref_pkg::*;
  import kl_tb_pkg::*;

  `include "kl_msg.vh"
  `include "kl_regmap.vh"
  `include "kl_err_defs.vh"

  // Directory state of a line as the model holds it when a lookup is judged
  typedef enum int {
    DIR_ABSENT       = 0,
    DIR_WRITING      = 1,
    DIR_BUSY         = 2,
    DIR_CLEAN        = 3,
    DIR_DIRTY        = 4,
    DIR_SHARED_OWN   = 5,
    DIR_SHARED_OTHER = 6,
    DIR_EXCL_OWN     = 7,
    DIR_EXCL_OTHER   = 8
  } kl_dir_class_e;

  // Same-address and same-resource cases that the specification resolves
  typedef enum int {
    RACE_SAME_LINE_CORES  = 0,
    RACE_SAME_SET         = 1,
    RACE_ANSWER_ORDER     = 2,
    RACE_SNOOP_ORDER      = 3,
    RACE_WB_SNOOP         = 4,
    RACE_EVICT_SNOOP      = 5,
    RACE_UPGRADE_LOST     = 6,
    RACE_BACKINV_UPGRADE  = 7,
    RACE_EVB_LINE         = 8,
    RACE_STASH_COPY       = 9,
    RACE_DEV_READ_OWNER   = 10,
    RACE_MNT_INFLIGHT     = 11,
    RACE_SETWAY_OWNED     = 12,
    RACE_OUTSIDE_MASK_HIT = 13,
    RACE_QUOTA_LOWERED    = 14,
    RACE_EPOCH_FILL       = 15,
    RACE_NO_WAY           = 16,
    RACE_COUNTER_READ     = 17,
    RACE_AT_CORES         = 18,
    RACE_AT_OWN_COPY      = 19,
    RACE_AT_OWNER         = 20,
    RACE_AT_READ          = 21,
    RACE_AT_WRITEBACK     = 22,
    RACE_AT_EVICT         = 23,
    RACE_AT_VICTIM        = 24,
    RACE_AT_OWNED_WAY     = 25,
    RACE_AT_STASH         = 26,
    RACE_AT_DEV_READ      = 27,
    RACE_AT_MNT           = 28,
    RACE_AT_DATA_CHAINED  = 29
  } kl_race_e;

  // Corner cases of the requirements
  typedef enum int {
    CORNER_BACKINV_UPGRADE = 0,
    CORNER_EPOCH_LEADER    = 1,
    CORNER_MASK_SHRINK     = 2,
    CORNER_DED_VICTIM      = 3,
    CORNER_RANGE_INFLIGHT  = 4
  } kl_corner_e;

  // Where an error was met
  typedef enum int {
    FOUND_FILL_READ   = 0,
    FOUND_MERGE_READ  = 1,
    FOUND_DEV_READ    = 2,
    FOUND_VICTIM_WR   = 3,
    FOUND_MNT_WR      = 4,
    FOUND_DEV_WR      = 5,
    FOUND_HIT_DATA    = 6,
    FOUND_DEV_HIT     = 7,
    FOUND_VICTIM_DATA = 8,
    FOUND_MNT_DATA    = 9,
    FOUND_TAG_REPLAY  = 10,
    FOUND_SCRUB       = 11,
    FOUND_TRAFFIC     = 12
  } kl_found_e;

  // Origin of a line written to memory
  typedef enum int {
    WRITE_VICTIM = 0,
    WRITE_MNT    = 1,
    WRITE_DEV    = 2
  } kl_write_origin_e;

  // Scrub outcomes
  typedef enum int {
    SCRUB_CLEAN     = 0,
    SCRUB_CORRECTED = 1,
    SCRUB_DED       = 2
  } kl_scrub_e;

  // Regulator events at the grant probes and on APB
  typedef enum int {
    MBW_HELD              = 0,
    MBW_REFILLED          = 1,
    MBW_CHARGE_RD         = 2,
    MBW_CHARGE_WR         = 3,
    MBW_CHARGE_RD_WR      = 4,
    MBW_EN_SET            = 5,
    MBW_EN_CLEARED        = 6,
    MBW_RATE_RAISED       = 7,
    MBW_RATE_LOWERED      = 8,
    MBW_BURST_BELOW       = 9,
    MBW_GRANT_AR          = 10,
    MBW_GRANT_CHARGE_ONLY = 11,
    MBW_EN_CLEARED_HELD   = 12
  } kl_mbw_event_e;

  class kl_cov;
    kl_env env;
    int num_slices;
    int num_sets;
    int num_ways;
    int num_cores;
    bit was_in_reset;

    // Trackers in use per slice and pool
    int pool_active[][3];

    // Registers seen on APB
    int quota[KL_NUM_CLASSES];
    int mnt_scope;
    bit scrub_on;
    bit scrub_ran[];
    longint err_seen[][SREG_ERR_CNT_NUM+1];

    // Walk probes between admission and decision, per slice
    int walk_op[][$];
    int walk_set[][$];

    // Memory reads with an error beat, writes by origin
    bit read_failed[][64];
    int write_origin[][longint];

    // Epochs seen per slice
    longint epochs[];

    // Regulator settings as written and as used by the slices, writes on
    // their way, and each class's balance and held state per slice
    int mbw_written[KL_NUM_CLASSES];
    int mbw_used[KL_NUM_CLASSES];
    int mbw_next_value[$];
    int mbw_next_cls[$];
    longint mbw_next_cyc[$];
    int mbw_balance[][KL_NUM_CLASSES];
    bit mbw_held[][KL_NUM_CLASSES];

    // Hits per bin, for the closing report
    longint counts[string];

    covergroup cg_dir with function sample (int op, int state);
      cp_op: coverpoint op {
        bins rd_shared = {OP_RD_SHARED};
        bins rd_unique = {OP_RD_UNIQUE};
        bins upgrade = {OP_UPGRADE};
        bins writeback = {OP_WRITEBACK};
        bins evict = {OP_EVICT};
      }
      cp_state: coverpoint state {
        bins absent = {DIR_ABSENT};
        bins writing = {DIR_WRITING};
        bins busy = {DIR_BUSY};
        bins clean = {DIR_CLEAN};
        bins dirty = {DIR_DIRTY};
        bins shared_own = {DIR_SHARED_OWN};
        bins shared_other = {DIR_SHARED_OTHER};
        bins excl_own = {DIR_EXCL_OWN};
        bins excl_other = {DIR_EXCL_OTHER};
      }

      // Pairs a core can reach under the rules for a core
      cp_op_state: coverpoint op * 16 + state {
        bins rd_shared_absent = {OP_RD_SHARED * 16 + DIR_ABSENT};
        bins rd_shared_writing = {OP_RD_SHARED * 16 + DIR_WRITING};
        bins rd_shared_busy = {OP_RD_SHARED * 16 + DIR_BUSY};
        bins rd_shared_clean = {OP_RD_SHARED * 16 + DIR_CLEAN};
        bins rd_shared_dirty = {OP_RD_SHARED * 16 + DIR_DIRTY};
        bins rd_shared_shared_own = {OP_RD_SHARED * 16 + DIR_SHARED_OWN};
        bins rd_shared_shared_other = {OP_RD_SHARED * 16 + DIR_SHARED_OTHER};
        bins rd_shared_excl_own = {OP_RD_SHARED * 16 + DIR_EXCL_OWN};
        bins rd_shared_excl_other = {OP_RD_SHARED * 16 + DIR_EXCL_OTHER};
        bins rd_unique_absent = {OP_RD_UNIQUE * 16 + DIR_ABSENT};
        bins rd_unique_writing = {OP_RD_UNIQUE * 16 + DIR_WRITING};
        bins rd_unique_busy = {OP_RD_UNIQUE * 16 + DIR_BUSY};
        bins rd_unique_clean = {OP_RD_UNIQUE * 16 + DIR_CLEAN};
        bins rd_unique_dirty = {OP_RD_UNIQUE * 16 + DIR_DIRTY};
        bins rd_unique_shared_own = {OP_RD_UNIQUE * 16 + DIR_SHARED_OWN};
        bins rd_unique_shared_other = {OP_RD_UNIQUE * 16 + DIR_SHARED_OTHER};
        bins rd_unique_excl_own = {OP_RD_UNIQUE * 16 + DIR_EXCL_OWN};
        bins rd_unique_excl_other = {OP_RD_UNIQUE * 16 + DIR_EXCL_OTHER};
        bins upgrade_absent = {OP_UPGRADE * 16 + DIR_ABSENT};
        bins upgrade_busy = {OP_UPGRADE * 16 + DIR_BUSY};
        bins upgrade_dirty = {OP_UPGRADE * 16 + DIR_DIRTY};
        bins upgrade_shared_own = {OP_UPGRADE * 16 + DIR_SHARED_OWN};
        bins upgrade_shared_other = {OP_UPGRADE * 16 + DIR_SHARED_OTHER};
        bins upgrade_excl_other = {OP_UPGRADE * 16 + DIR_EXCL_OTHER};
        bins writeback_absent = {OP_WRITEBACK * 16 + DIR_ABSENT};
        bins writeback_writing = {OP_WRITEBACK * 16 + DIR_WRITING};
        bins writeback_busy = {OP_WRITEBACK * 16 + DIR_BUSY};
        bins writeback_shared_other = {OP_WRITEBACK * 16 + DIR_SHARED_OTHER};
        bins writeback_excl_own = {OP_WRITEBACK * 16 + DIR_EXCL_OWN};
        bins writeback_excl_other = {OP_WRITEBACK * 16 + DIR_EXCL_OTHER};
        bins evict_absent = {OP_EVICT * 16 + DIR_ABSENT};
        bins evict_busy = {OP_EVICT * 16 + DIR_BUSY};
        bins evict_dirty = {OP_EVICT * 16 + DIR_DIRTY};
        bins evict_shared_own = {OP_EVICT * 16 + DIR_SHARED_OWN};
        bins evict_shared_other = {OP_EVICT * 16 + DIR_SHARED_OTHER};
        bins evict_excl_own = {OP_EVICT * 16 + DIR_EXCL_OWN};
        bins evict_excl_other = {OP_EVICT * 16 + DIR_EXCL_OTHER};
      }
    endgroup

    covergroup cg_race with function sample (int race);
      cp_race: coverpoint race {
        bins same_line_cores = {RACE_SAME_LINE_CORES};
        bins same_set = {RACE_SAME_SET};
        bins answer_order = {RACE_ANSWER_ORDER};
        bins snoop_order = {RACE_SNOOP_ORDER};
        bins writeback_snoop = {RACE_WB_SNOOP};
        bins evict_snoop = {RACE_EVICT_SNOOP};
        bins upgrade_lost = {RACE_UPGRADE_LOST};
        bins backinv_upgrade = {RACE_BACKINV_UPGRADE};
        bins line_in_evb = {RACE_EVB_LINE};
        bins stash_core_copy = {RACE_STASH_COPY};
        bins dev_read_owner = {RACE_DEV_READ_OWNER};
        bins mnt_inflight = {RACE_MNT_INFLIGHT};
        bins setway_owned = {RACE_SETWAY_OWNED};
        bins outside_mask_hit = {RACE_OUTSIDE_MASK_HIT};
        bins quota_lowered = {RACE_QUOTA_LOWERED};
        bins epoch_fill = {RACE_EPOCH_FILL};
        bins no_way = {RACE_NO_WAY};
        bins counter_read = {RACE_COUNTER_READ};
        bins atomic_cores = {RACE_AT_CORES};
        bins atomic_own_copy = {RACE_AT_OWN_COPY};
        bins atomic_owner = {RACE_AT_OWNER};
        bins atomic_read = {RACE_AT_READ};
        bins atomic_writeback = {RACE_AT_WRITEBACK};
        bins atomic_evict = {RACE_AT_EVICT};
        bins atomic_victim = {RACE_AT_VICTIM};
        bins atomic_owned_way = {RACE_AT_OWNED_WAY};
        bins atomic_stash = {RACE_AT_STASH};
        bins atomic_dev_read = {RACE_AT_DEV_READ};
        bins atomic_maintenance = {RACE_AT_MNT};
        bins atomic_data_chained = {RACE_AT_DATA_CHAINED};
      }
    endgroup

    covergroup cg_corner with function sample (int corner);
      cp_corner: coverpoint corner {
        bins backinv_upgrade = {CORNER_BACKINV_UPGRADE};
        bins epoch_leader_fill = {CORNER_EPOCH_LEADER};
        bins mask_shrink = {CORNER_MASK_SHRINK};
        bins ded_dirty_victim = {CORNER_DED_VICTIM};
        bins range_inflight = {CORNER_RANGE_INFLIGHT};
      }
    endgroup

    // Error kinds as the log counts them, and where errors were met
    covergroup cg_error with function sample (int kind, int found);
      cp_kind: coverpoint kind {
        bins tag_ce = {ERR_TAG_CE};
        bins tag_ue = {ERR_TAG_UE};
        bins tag_hard = {ERR_TAG_HARD};
        bins data_ce = {ERR_DATA_CE};
        bins data_ue = {ERR_DATA_UE};
        bins mem_rd = {ERR_MEM_RD};
        bins mem_wr = {ERR_MEM_WR};
        bins protocol = {ERR_PROTOCOL};
      }
      cp_found: coverpoint kind * 16 + found {
        bins mem_rd_fill = {ERR_MEM_RD * 16 + FOUND_FILL_READ};
        bins mem_rd_merge = {ERR_MEM_RD * 16 + FOUND_MERGE_READ};
        bins mem_rd_dev = {ERR_MEM_RD * 16 + FOUND_DEV_READ};
        bins mem_wr_victim = {ERR_MEM_WR * 16 + FOUND_VICTIM_WR};
        bins mem_wr_mnt = {ERR_MEM_WR * 16 + FOUND_MNT_WR};
        bins mem_wr_dev = {ERR_MEM_WR * 16 + FOUND_DEV_WR};
        bins data_ue_hit = {ERR_DATA_UE * 16 + FOUND_HIT_DATA};
        bins data_ue_dev_hit = {ERR_DATA_UE * 16 + FOUND_DEV_HIT};
        bins data_ue_victim = {ERR_DATA_UE * 16 + FOUND_VICTIM_DATA};
        bins data_ue_mnt = {ERR_DATA_UE * 16 + FOUND_MNT_DATA};
        bins tag_ce_replay = {ERR_TAG_CE * 16 + FOUND_TAG_REPLAY};
        bins data_ce_scrub = {ERR_DATA_CE * 16 + FOUND_SCRUB};
        bins data_ue_scrub = {ERR_DATA_UE * 16 + FOUND_SCRUB};
        bins tag_ce_scrub = {ERR_TAG_CE * 16 + FOUND_SCRUB};
        bins tag_ue_scrub = {ERR_TAG_UE * 16 + FOUND_SCRUB};
      }
    endgroup

    // Kinds of unexpected core messages, as the log records them
    covergroup cg_protocol with function sample (int kind);
      cp_kind: coverpoint kind {
        bins reserved_opcode = {PERR_REQ_OPCODE};
        bins comp_ack = {PERR_COMP_ACK};
        bins snoop_response = {PERR_SNP_RESP};
        bins data_beat = {PERR_DAT_UP};
        bins slice_id = {PERR_SLICE_ID};
      }
    endgroup

    covergroup cg_mnt with function sample (int op, int scope);
      cp_op: coverpoint op {
        bins clean = {MNT_OP_CLEAN};
        bins invalidate = {MNT_OP_INV};
        bins clean_invalidate = {MNT_OP_CLEAN_INV};
      }
      cp_scope: coverpoint scope {
        bins set_way = {MNT_SCOPE_SETWAY};
        bins all = {MNT_SCOPE_ALL};
        bins range = {MNT_SCOPE_RANGE};
      }
      cx_op_scope: cross cp_op, cp_scope;
    endgroup

    covergroup cg_scrub with function sample (int outcome);
      cp_outcome: coverpoint outcome {
        bins clean = {SCRUB_CLEAN};
        bins corrected = {SCRUB_CORRECTED};
        bins uncorrectable = {SCRUB_DED};
      }
    endgroup

    // Stash line operations as their home slice judges them
    covergroup cg_stash with function sample (bit hint, bit partial, bit resident, bit write);
      cp_hint: coverpoint hint iff (write) {bins plain = {0}; bins hint = {1};}
      cp_partial: coverpoint partial iff (write) {bins whole = {0}; bins partial = {1};}
      cp_resident: coverpoint resident iff (write) {bins missing = {0}; bins resident = {1};}
      cx_write: cross cp_hint, cp_partial, cp_resident;
      cp_read: coverpoint resident iff (!write) {bins missing = {0}; bins resident = {1};}
    endgroup

    covergroup cg_stash_class with function sample (int cls);
      cp_class: coverpoint cls {bins reset_class = {0}; bins other_class = {[1 : 15]};}
    endgroup

    // Tracker pools full and class quotas reached
    covergroup cg_pool with function sample (int pool);
      cp_pool: coverpoint pool {
        bins general = {POOL_GEN}; bins writeback = {POOL_WB}; bins snoop = {POOL_SNP};
      }
    endgroup

    covergroup cg_quota with function sample (int cls, bit lowered);
      cp_class: coverpoint cls {bins cls[] = {[0 : 15]};}
      cp_limit: coverpoint lowered {bins reset_quota = {0}; bins lowered_quota = {1};}
    endgroup

    // Far atomics as the model performs them
    covergroup cg_atomic with function sample (int func, int size, int outcome);
      cp_func: coverpoint func {bins func[] = {[AT_ADD : AT_FUNC_LAST]};}
      cp_size: coverpoint size {bins size[] = {[0 : 3]};}
      cp_outcome: coverpoint outcome {
        bins hit_no_holder = {KL_AT_HIT_NONE};
        bins hit_shared = {KL_AT_HIT_SHARED};
        bins hit_owner = {KL_AT_HIT_OWNER};
        bins hit_requester = {KL_AT_HIT_OWN};
        bins miss_empty = {KL_AT_MISS_EMPTY};
        bins miss_clean_victim = {KL_AT_MISS_CLEAN};
        bins miss_dirty_victim = {KL_AT_MISS_DIRTY};
      }
      cp_lookup: coverpoint outcome {
        bins hit_no_holder = {KL_AT_HIT_NONE};
        bins hit_holders = {KL_AT_HIT_SHARED, KL_AT_HIT_OWNER, KL_AT_HIT_OWN};
        bins miss = {KL_AT_MISS_EMPTY, KL_AT_MISS_CLEAN, KL_AT_MISS_DIRTY};
      }
      cx_func_size: cross cp_func, cp_size;
      cx_func_outcome: cross cp_func, cp_outcome;
      cx_func_size_lookup: cross cp_func, cp_size, cp_lookup;
    endgroup

    covergroup cg_at_cas with function sample (bit match);
      cp_match: coverpoint match {bins mismatch = {0}; bins match = {1};}
    endgroup

    covergroup cg_at_error with function sample (int error);
      cp_error: coverpoint error {
        bins undefined_func = {KL_AT_BAD_FUNC};
        bins misaligned = {KL_AT_MISALIGNED};
        bins target_word_ue = {KL_AT_TARGET_UE};
        bins other_word_ue = {KL_AT_OTHER_UE};
        bins clean_refetch = {KL_AT_REFETCH};
        bins refetch_ue_again = {KL_AT_REFETCH_UE};
        bins fill_error = {KL_AT_FILL_ERROR};
        bins stray_at_data = {KL_AT_STRAY_DATA};
        bins idle_at_data = {KL_AT_IDLE_DATA};
        bins second_at_data = {KL_AT_DATA_TWICE};
        bins beat1_at_data = {KL_AT_DATA_BEAT1};
      }
    endgroup

    covergroup cg_mbw with function sample (int event_kind);
      cp_event: coverpoint event_kind {
        bins held = {MBW_HELD};
        bins refilled_to_cap = {MBW_REFILLED};
        bins charge_rd = {MBW_CHARGE_RD};
        bins charge_wr = {MBW_CHARGE_WR};
        bins charge_rd_wr = {MBW_CHARGE_RD_WR};
        bins en_set = {MBW_EN_SET};
        bins en_cleared = {MBW_EN_CLEARED};
        bins rate_raised = {MBW_RATE_RAISED};
        bins rate_lowered = {MBW_RATE_LOWERED};
        bins burst_below_balance = {MBW_BURST_BELOW};
        bins grant_ar = {MBW_GRANT_AR};
        bins grant_charge_only = {MBW_GRANT_CHARGE_ONLY};
        bins en_cleared_held = {MBW_EN_CLEARED_HELD};
      }
    endgroup

    function new(kl_env env);
      this.env = env;
      num_slices = env.num_slices;
      num_sets = env.num_sets;
      num_ways = env.num_ways;
      num_cores = env.num_cores;
      pool_active = new[num_slices];
      scrub_ran = new[num_slices];
      err_seen = new[num_slices];
      walk_op = new[num_slices];
      walk_set = new[num_slices];
      read_failed = new[num_slices];
      write_origin = new[num_slices];
      epochs = new[num_slices];
      mbw_balance = new[num_slices];
      mbw_held = new[num_slices];
      cg_dir = new();
      cg_race = new();
      cg_corner = new();
      cg_error = new();
      cg_protocol = new();
      cg_mnt = new();
      cg_scrub = new();
      cg_stash = new();
      cg_stash_class = new();
      cg_pool = new();
      cg_quota = new();
      cg_atomic = new();
      cg_at_cas = new();
      cg_at_error = new();
      cg_mbw = new();
      clear();
    endfunction

    // Forget everything the block lost in a reset
    function void clear();
      foreach (pool_active[s]) for (int p = 0; p < 3; p++) pool_active[s][p] = 0;
      for (int c = 0; c < KL_NUM_CLASSES; c++) quota[c] = QUOTA_RESET;
      mnt_scope = -1;
      scrub_on  = 0;
      foreach (scrub_ran[s]) scrub_ran[s] = 0;
      foreach (err_seen[s]) for (int t = 0; t <= SREG_ERR_CNT_NUM; t++) err_seen[s][t] = 0;
      foreach (walk_op[s]) begin
        walk_op[s].delete();
        walk_set[s].delete();
      end
      foreach (read_failed[s]) for (int id = 0; id < 64; id++) read_failed[s][id] = 0;
      foreach (write_origin[s]) write_origin[s].delete();
      foreach (epochs[s]) epochs[s] = 0;
      for (int c = 0; c < KL_NUM_CLASSES; c++) begin
        mbw_written[c] = KL_MBW_RESET;
        mbw_used[c] = KL_MBW_RESET;
        foreach (mbw_balance[s]) begin
          mbw_balance[s][c] = mbw_cap(KL_MBW_RESET);
          mbw_held[s][c] = 0;
        end
      end
      mbw_next_value.delete();
      mbw_next_cls.delete();
      mbw_next_cyc.delete();
    endfunction

    function void count(string name);
      counts[name]++;
    endfunction

    function void hit_dir(int op, int state);
      kl_dir_class_e st;
      st = kl_dir_class_e'(state);
      cg_dir.sample(op, state);
      count($sformatf("dir %s %s", kl_req_name(op), st.name()));
    endfunction

    function void hit_mbw(kl_mbw_event_e event_kind);
      cg_mbw.sample(int'(event_kind));
      count({"regulator ", event_kind.name()});
    endfunction

    function void hit_race(kl_race_e race);
      cg_race.sample(int'(race));
      count({"race ", race.name()});
    endfunction

    function void hit_corner(kl_corner_e corner);
      cg_corner.sample(int'(corner));
      count({"corner ", corner.name()});
    endfunction

    function void hit_error(int kind, kl_found_e found);
      cg_error.sample(kind, int'(found));
      count($sformatf("error type %0d %s", kind, found.name()));
    endfunction

    function int pool_of(int trk);
      if (trk >= TRK_SNP_BASE) return POOL_SNP;
      if (trk >= TRK_WB_BASE) return POOL_WB;
      return POOL_GEN;
    endfunction

    function int pool_size(int pool);
      if (pool == POOL_SNP) return TRK_SNP_NUM;
      if (pool == POOL_WB) return TRK_WB_NUM;
      return TRK_GEN_NUM;
    endfunction

    function bit is_mnt_line_op(int op);
      return op == int'(OP_MNT_CLEAN) || op == int'(OP_MNT_INV) || op == int'(OP_MNT_CLEAN_INV);
    endfunction

    function bit is_set_way_op(int op);
      return op == int'(OP_SW_CLEAN) || op == int'(OP_SW_INV) || op == int'(OP_SW_CLEAN_INV) ||
          op == int'(OP_SCRUB);
    endfunction

    // A read whose fill is still on its way in the given set
    function bit fill_in_set(kl_sb_slice s, int set, int skip);
      foreach (s.trk[t]) begin
        if (t == skip || s.trk[t].state == KL_TS_IDLE) continue;
        if (s.trk[t].set == set && s.trk[t].rd_expected && !s.trk[t].rd_done) return 1;
      end
      return 0;
    endfunction

    // Per-cycle sample, taken before the probes and models update the scoreboard
    function void sample (longint cyc);
      kl_scoreboard sb;
      if (env.in_reset) begin
        was_in_reset = 1;
        return;
      end
      if (was_in_reset) begin
        clear();
        was_in_reset = 0;
      end
      sb = env.sb;
      mbw_settings(cyc);
      for (int s = 0; s < num_slices; s++) begin
        sample_mbw(s);
        sample_probe(sb, s);
        sample_memory(sb, s);
        sample_epoch(sb, s);
      end
      for (int c = 0; c < num_cores; c++) sample_core(sb, c);
      sample_apb(sb, cyc);
      sample_atomics(sb);
    endfunction

    // Atomics that read their line, whether they wrote it or not
    function bit at_read_line(kl_at_error_e error);
      case (error)
        KL_AT_OK, KL_AT_TARGET_UE, KL_AT_OTHER_UE, KL_AT_REFETCH: return 1;
        default: return 0;
      endcase
    endfunction

    // Atomics the model performed since the last cycle
    function void sample_atomics(kl_scoreboard sb);
      kl_sb_at_event e;
      while (sb.at_events.size() != 0) begin
        e = sb.at_events.pop_front();
        if (at_read_line(e.error)) begin
          cg_atomic.sample(e.func, e.size, int'(e.outcome));
          count($sformatf("atomic %s size %0d %s", kl_at_name(e.func), 1 << e.size, e.outcome.name()));
        end
        if (e.func == int'(AT_CAS) && e.error == KL_AT_OK) begin
          cg_at_cas.sample(e.cas_match);
          count(e.cas_match ? "atomic CAS match" : "atomic CAS mismatch");
        end
        if (e.error != KL_AT_OK) begin
          cg_at_error.sample(int'(e.error));
          count({"atomic error ", e.error.name()});
        end
      end
    endfunction

    // Directory state of the line of a core request
    function int dir_class(kl_sb_slice s, kl_sb_trk t, int kind);
      int index;
      int others;
      if (kind == int'(RES_CHAIN)) return DIR_BUSY;
      if (kind == int'(RES_EVB_WAIT)) return DIR_WRITING;
      if (!s.where.exists(t.line)) return DIR_ABSENT;
      index = s.where[t.line];
      if (s.dir_state[index] != int'(ST_VALID)) return DIR_BUSY;
      if (s.dir_cv[index] == 0) return s.dir_dirty[index] ? DIR_DIRTY : DIR_CLEAN;
      others = s.dir_cv[index] & ~(1 << t.core);
      if (s.dir_excl[index]) return (others != 0) ? DIR_EXCL_OTHER : DIR_EXCL_OWN;
      return (others != 0) ? DIR_SHARED_OTHER : DIR_SHARED_OWN;
    endfunction

    function void sample_probe(kl_scoreboard sb, int slice);
      virtual kl_probe_if vif;
      kl_sb_slice s;
      kl_sb_trk t;
      int trk;
      int kind;
      vif = env.probes[slice].vif;
      s   = sb.slices[slice];

      // Lookup results
      if (vif.res_valid === 1'b1) begin
        trk = vif.res_trk;
        kind = vif.res_kind;
        t = s.trk[trk];
        if (t.state == KL_TS_LOOKUP && kind != int'(RES_REPLAY)) judge(sb, s, t, kind, vif.res_way);
        if (kind == int'(RES_REPLAY) && t.op <= int'(OP_EVICT))
          hit_error(ERR_TAG_CE, FOUND_TAG_REPLAY);
      end

      // New lookups
      if (vif.adm_valid === 1'b1 && vif.adm_reent !== 1'b1) begin
        trk = vif.adm_trk;
        admit(sb, s, trk, vif.adm_op, vif.adm_line, vif.adm_cls);
      end

      // Walk probes of maintenance and scrub
      if (vif.walk_res_valid === 1'b1 && walk_op[slice].size() != 0) begin
        int op;
        int set;
        int index;
        op = walk_op[slice].pop_front();
        set = walk_set[slice].pop_front();
        index = set * num_ways + vif.walk_res_way;
        if (vif.walk_res_act == 2'd2 && op != int'(OP_SCRUB) && (is_mnt_line_op(
                op
            ) || mnt_scope == MNT_SCOPE_RANGE))
          hit_race(RACE_MNT_INFLIGHT);
        else if (vif.walk_res_act == 2'd2) hit_race(RACE_SETWAY_OWNED);
        else if (op == int'(OP_SCRUB) && s.dir_state[index] == int'(ST_VALID) &&
                 !sb.poisoned.exists(
                s.dir_line[index]
            )) begin
          cg_scrub.sample(SCRUB_CLEAN);
          count("scrub SCRUB_CLEAN");
        end
        if (vif.walk_res_act != 2'd2 && s.dir_state[index] == int'(ST_VALID) &&
            s.dir_dirty[index] && sb.poisoned.exists(
                s.dir_line[index]
            ) && op != int'(OP_SCRUB))
          hit_error(ERR_DATA_UE, FOUND_MNT_DATA);
      end
      if (vif.walk_adm_valid === 1'b1) begin
        int set;
        set = kl_line_set(vif.walk_adm_line, num_slices, num_sets);
        walk_op[slice].push_back(vif.walk_adm_op);
        walk_set[slice].push_back(set);
        if (vif.walk_adm_op == OP_SCRUB) scrub_ran[slice] = 1;
        else if (mnt_scope == MNT_SCOPE_RANGE && fill_in_set(s, set, -1))
          hit_corner(CORNER_RANGE_INFLIGHT);
      end

      // Retirements
      if (vif.retire_valid === 1'b1) begin
        int pool;
        pool = pool_of(vif.retire_trk);
        if (pool_active[slice][pool] > 0) pool_active[slice][pool]--;
      end
    endfunction

    // Judge one lookup result against the model's state
    function void judge(kl_scoreboard sb, kl_sb_slice s, kl_sb_trk t, int kind, int way);
      int index;

      // Core requests against the directory
      if (t.op <= int'(OP_EVICT)) begin
        hit_dir(t.op, dir_class(s, t, kind));
        if (kind == int'(RES_CHAIN)) begin
          foreach (t.chain_with[i]) begin
            kl_sb_trk other;
            other = s.trk[t.chain_with[i]];
            if (other.state != KL_TS_IDLE && other.op <= int'(OP_EVICT) &&
                other.core != t.core && other.line == t.line)
              hit_race(RACE_SAME_LINE_CORES);
          end
        end
        if (t.op == int'(OP_UPGRADE) && kind == int'(RES_HIT) && s.where.exists(
                t.line
            ) && !s.dir_cv[s.where[t.line]][t.core])
          hit_race(RACE_UPGRADE_LOST);
        if (kind == int'(RES_HIT) && t.op <= int'(OP_UPGRADE) && way >= 0 && way < num_ways &&
            !sb.way_mask[t.cls][way])
          hit_race(RACE_OUTSIDE_MASK_HIT);
        if (kind == int'(RES_HIT) && t.op <= int'(OP_UPGRADE) && sb.poisoned.exists(t.line))
          hit_error(ERR_DATA_UE, FOUND_HIT_DATA);
      end
      judge_atomic(sb, s, t, kind, way);
      if (kind == int'(RES_EVB_WAIT)) hit_race(RACE_EVB_LINE);
      if (kind == int'(RES_NO_WAY)) hit_race(RACE_NO_WAY);
      if (kind == int'(RES_CHAIN) && (is_mnt_line_op(t.op) || t.op == int'(OP_SCRUB)))
        hit_race(RACE_MNT_INFLIGHT);

      // A dirty victim, with or without an uncorrectable word
      if (kind == int'(RES_MISS) && way >= 0 && way < num_ways) begin
        index = t.set * num_ways + way;
        if (s.dir_state[index] == int'(ST_VALID) && s.dir_dirty[index]) begin
          write_origin[s.id][s.dir_line[index]] = WRITE_VICTIM;
          if (sb.poisoned.exists(s.dir_line[index])) begin
            hit_corner(CORNER_DED_VICTIM);
            hit_error(ERR_DATA_UE, FOUND_VICTIM_DATA);
          end
        end
      end

      // Maintenance acting on a line it writes back
      if ((is_mnt_line_op(
              t.op
          ) || is_set_way_op(
              t.op
          )) && t.op != int'(OP_SCRUB) && way >= 0 && way < num_ways) begin
        index = t.set * num_ways + way;
        if (s.dir_state[index] == int'(ST_VALID)) begin
          write_origin[s.id][s.dir_line[index]] = WRITE_MNT;
          if (s.dir_dirty[index] && sb.poisoned.exists(s.dir_line[index]))
            hit_error(ERR_DATA_UE, FOUND_MNT_DATA);
        end
      end

      // Stash line operations
      if (t.dev != null && kind != int'(RES_CHAIN) && kind != int'(RES_EVB_WAIT) &&
          kind != int'(RES_NO_WAY)) begin
        bit resident;
        resident = (kind == int'(RES_HIT));
        cg_stash.sample(t.dev.hint, !t.dev.full(), resident, t.dev.write);
        if (t.dev.write)
          count($sformatf(
                "stash write hint %0d partial %0d resident %0d", t.dev.hint, !t.dev.full(), resident
                ));
        else count($sformatf("stash read resident %0d", resident));
        if (t.dev.write) write_origin[s.id][t.line] = WRITE_DEV;
        if (t.dev.write && kind == int'(RES_MISS)) begin
          cg_stash_class.sample(t.cls);
          count($sformatf("stash class %s", (t.cls == 0) ? "reset" : "other"));
        end
        if (!t.dev.write && resident && sb.poisoned.exists(t.line))
          hit_error(ERR_DATA_UE, FOUND_DEV_HIT);
      end
    endfunction

    // Same-line cases of an atomic that the specification resolves
    function void judge_atomic(kl_scoreboard sb, kl_sb_slice s, kl_sb_trk t, int kind, int way);
      int index;
      if (kind == int'(RES_CHAIN)) begin
        foreach (t.chain_with[i]) begin
          kl_sb_trk other;
          kl_sb_trk atomic;
          kl_sb_trk peer;
          other = s.trk[t.chain_with[i]];
          if (other.state == KL_TS_IDLE) continue;
          if (t.op == int'(OP_ATOMIC) && other.vic_valid && other.vic_line == t.line)
            hit_race(RACE_AT_VICTIM);
          if (other.line != t.line) continue;
          if (t.op == int'(OP_ATOMIC)) begin
            atomic = t;
            peer = other;
          end else if (other.op == int'(OP_ATOMIC)) begin
            atomic = other;
            peer = t;
          end else continue;
          if (peer.op == int'(OP_ATOMIC) && peer.core != atomic.core) hit_race(RACE_AT_CORES);
          else if (peer.op <= int'(OP_UPGRADE) && peer.core != atomic.core) hit_race(RACE_AT_READ);
          else if (peer.op == int'(OP_WRITEBACK)) hit_race(RACE_AT_WRITEBACK);
          else if (peer.op == int'(OP_EVICT)) hit_race(RACE_AT_EVICT);
          else if (peer.dev != null && peer.dev.write) hit_race(RACE_AT_STASH);
          else if (peer.dev != null) hit_race(RACE_AT_DEV_READ);
          else if (is_mnt_line_op(peer.op)) hit_race(RACE_AT_MNT);
        end
      end
      if (t.op == int'(OP_ATOMIC) && kind == int'(RES_HIT) && s.where.exists(t.line)) begin
        index = s.where[t.line];
        if (s.dir_cv[index][t.core]) hit_race(RACE_AT_OWN_COPY);
        else if (s.dir_excl[index] && s.dir_cv[index] != 0) hit_race(RACE_AT_OWNER);
      end

      // A miss whose set holds a way under an atomic
      if (t.op != int'(OP_ATOMIC) && (kind == int'(RES_MISS) || kind == int'(RES_NO_WAY))) begin
        foreach (s.trk[o])
          if (s.trk[o].state != KL_TS_IDLE && s.trk[o].op == int'(OP_ATOMIC) &&
              s.trk[o].owns_way && s.trk[o].set == t.set) begin
            hit_race(RACE_AT_OWNED_WAY);
            break;
          end
      end
    endfunction

    // A new tracker: pools, quotas and lookups that meet a fill
    function void admit(kl_scoreboard sb, kl_sb_slice s, int trk, int op, longint line, int cls);
      int pool;
      int set;
      int in_use;
      pool = pool_of(trk);
      pool_active[s.id][pool]++;
      if (pool_active[s.id][pool] == pool_size(pool)) begin
        cg_pool.sample(pool);
        count($sformatf("pool %0d full", pool));
      end

      // Class quota, counted with this tracker
      if (pool == POOL_GEN) begin
        in_use = 1;
        foreach (s.trk[o])
        if (o != trk && o < TRK_GEN_NUM && s.trk[o].state != KL_TS_IDLE && s.trk[o].cls == cls)
          in_use++;
        if (in_use == quota[cls]) begin
          cg_quota.sample(cls, quota[cls] < QUOTA_RESET);
          count($sformatf(
                "quota class %0d %s", cls, (quota[cls] < QUOTA_RESET) ? "lowered" : "reset"));
        end
      end

      // Another line of the set in flight
      set = kl_line_set(line, num_slices, num_sets);
      if (op <= int'(OP_UPGRADE)) begin
        foreach (s.trk[o])
        if (o != trk && s.trk[o].state != KL_TS_IDLE && s.trk[o].set == set &&
            s.trk[o].line != line && s.trk[o].op <= int'(OP_EVICT)) begin
          hit_race(RACE_SAME_SET);
          break;
        end
      end
      if (mnt_scope == MNT_SCOPE_RANGE && (is_mnt_line_op(
              op
          ) || is_set_way_op(
              op
          )) && op != int'(OP_SCRUB) && fill_in_set(
              s, set, trk
          ))
        hit_corner(CORNER_RANGE_INFLIGHT);
    endfunction

    // An epoch that ends while a leader set waits for its fill
    function void sample_epoch(kl_scoreboard sb, int slice);
      kl_sb_slice s;
      s = sb.slices[slice];
      if (s.repl.epochs_done == epochs[slice]) return;
      if (s.repl.epochs_done > epochs[slice]) begin
        foreach (s.trk[t]) begin
          if (s.trk[t].state == KL_TS_IDLE || !s.trk[t].rd_expected || s.trk[t].rd_done) continue;
          if (s.repl.leader_policy(s.trk[t].set) >= 0) begin
            hit_corner(CORNER_EPOCH_LEADER);
            hit_race(RACE_EPOCH_FILL);
            break;
          end
        end
      end
      epochs[slice] = s.repl.epochs_done;
    endfunction

    function void sample_memory(kl_scoreboard sb, int slice);
      virtual kl_mem_if vif;
      kl_sb_trk t;
      vif = env.mems[slice].vif;

      // Read errors, one per burst
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        if (vif.rresp != 2'd0) read_failed[slice][vif.rid] = 1;
        if (vif.rlast === 1'b1) begin
          if (read_failed[slice][vif.rid]) begin
            t = sb.slices[slice].trk[vif.rid];
            if (t.dev != null && t.dev.write) hit_error(ERR_MEM_RD, FOUND_MERGE_READ);
            else if (t.dev != null) hit_error(ERR_MEM_RD, FOUND_DEV_READ);
            else hit_error(ERR_MEM_RD, FOUND_FILL_READ);
          end
          read_failed[slice][vif.rid] = 0;
        end
      end

      // Write errors by the origin of the line
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && vif.bresp != 2'd0 &&
          sb.slices[slice].wr_line.exists(
              vif.bid
          )) begin
        longint line;
        line = sb.slices[slice].wr_line[vif.bid];
        if (!write_origin[slice].exists(line)) hit_error(ERR_MEM_WR, FOUND_VICTIM_WR);
        else if (write_origin[slice][line] == WRITE_MNT) hit_error(ERR_MEM_WR, FOUND_MNT_WR);
        else if (write_origin[slice][line] == WRITE_DEV) hit_error(ERR_MEM_WR, FOUND_DEV_WR);
        else hit_error(ERR_MEM_WR, FOUND_VICTIM_WR);
      end
    endfunction

    function void sample_core(kl_scoreboard sb, int core);
      virtual kl_core_if vif;
      kl_core_model model;
      model = env.cores[core];
      vif   = model.vif;

      // Snoops as they reach the core, before it answers
      if (vif.snp_valid === 1'b1) begin
        kl_snp_msg_t m;
        kl_sb_trk t;
        m = kl_unpack_snp(vif.snp_flit);
        t = null;
        if (m.slice < num_slices && m.trk < TRK_NUM) t = sb.slices[m.slice].trk[m.trk];
        foreach (model.by_rid[r]) begin
          if (model.by_rid[r].sent && model.by_rid[r].line == m.line &&
              model.by_rid[r].op == REQ_UPGRADE && t != null && t.snp_victim) begin
            hit_corner(CORNER_BACKINV_UPGRADE);
            hit_race(RACE_BACKINV_UPGRADE);
          end
        end
        if (model.wb_data.exists(m.line)) hit_race(RACE_WB_SNOOP);
        if (t != null && t.op == int'(OP_ATOMIC) && model.wb_data.exists(m.line))
          hit_race(RACE_AT_WRITEBACK);
        if (t != null && t.op == int'(OP_ATOMIC))
          for (int i = 0; i < sb.requests[core].size(); i++)
            if (sb.requests[core][i].op == int'(REQ_EVICT) && sb.requests[core][i].line == m.line)
              hit_race(RACE_AT_EVICT);
        for (int i = 0; i < sb.requests[core].size(); i++) begin
          if (sb.requests[core][i].op == int'(REQ_EVICT) && sb.requests[core][i].line == m.line)
            hit_race(RACE_EVICT_SNOOP);
        end
        foreach (model.snoop_pending[line]) begin
          if (line != m.line) begin
            hit_race(RACE_SNOOP_ORDER);
            break;
          end
        end
        if (t != null && t.dev != null && t.dev.write) hit_race(RACE_STASH_COPY);
        if (t != null && t.dev != null && !t.dev.write && m.op == SNP_SHARED)
          hit_race(RACE_DEV_READ_OWNER);
      end

      // Operands that arrive while their atomic waits in a chain
      if (vif.udat_valid === 1'b1) begin
        bit [UDAT_W-1:0] flit;
        int slice;
        int trk;
        flit = vif.udat_flit;
        slice = flit[UDAT_SLICE_LSB+:MSG_SLICE_W];
        trk = flit[UDAT_TRK_LSB+:MSG_TRK_W];
        if (flit[UDAT_KIND_BIT] == UDAT_KIND_AT && slice < num_slices && trk < TRK_NUM &&
            sb.slices[slice].trk[trk].op == int'(OP_ATOMIC) &&
            sb.slices[slice].trk[trk].state == KL_TS_WAIT)
          hit_race(RACE_AT_DATA_CHAINED);
      end

      // Answers that overtake an older request of the core
      if (vif.drsp_valid === 1'b1) begin
        kl_drsp_msg_t r;
        r = kl_unpack_drsp(vif.drsp_flit);
        answer_order(model, r.rid);
      end
      if (vif.ddat_valid === 1'b1) begin
        kl_ddat_msg_t d;
        d = kl_unpack_ddat(vif.ddat_flit);
        if (d.beat == 0) answer_order(model, d.rid);
      end
    endfunction

    function void answer_order(kl_core_model model, int rid);
      if (!model.by_rid.exists(rid)) return;
      foreach (model.by_rid[r]) begin
        if (r != rid && model.by_rid[r].sent &&
            model.by_rid[r].sent_cyc < model.by_rid[rid].sent_cyc) begin
          hit_race(RACE_ANSWER_ORDER);
          return;
        end
      end
    endfunction

    function int mbw_cap(int value);
      return 256 * (((value >> KL_MBW_BURST_LSB) & 'h3F) + 1);
    endfunction

    function int mbw_rate(int value);
      return (value >> KL_MBW_RATE_LSB) & 'hFF;
    endfunction

    // A settings write, used by every slice two cycles after it completes
    function void mbw_write(int cls, int value, longint cyc);
      int old;
      old = mbw_written[cls];
      if (!old[KL_MBW_EN_BIT] && value[KL_MBW_EN_BIT]) hit_mbw(MBW_EN_SET);
      if (old[KL_MBW_EN_BIT] && !value[KL_MBW_EN_BIT]) hit_mbw(MBW_EN_CLEARED);
      if (old[KL_MBW_EN_BIT] && value[KL_MBW_EN_BIT] && mbw_rate(value) > mbw_rate(old))
        hit_mbw(MBW_RATE_RAISED);
      if (old[KL_MBW_EN_BIT] && value[KL_MBW_EN_BIT] && mbw_rate(value) < mbw_rate(old))
        hit_mbw(MBW_RATE_LOWERED);
      mbw_written[cls] = value;
      mbw_next_cls.push_back(cls);
      mbw_next_value.push_back(value);
      mbw_next_cyc.push_back(cyc + 2);
    endfunction

    // Settings that the slices use from this cycle, against the balances
    // and held states of the cycle before
    function void mbw_settings(longint cyc);
      while (mbw_next_cyc.size() != 0 && mbw_next_cyc[0] <= cyc) begin
        int cls;
        int value;
        int old;
        cls = mbw_next_cls.pop_front();
        value = mbw_next_value.pop_front();
        void'(mbw_next_cyc.pop_front());
        old = mbw_used[cls];
        foreach (mbw_balance[s]) begin
          if (value[KL_MBW_EN_BIT] && old[KL_MBW_EN_BIT] && mbw_cap(value) < mbw_cap(old) &&
              mbw_balance[s][cls] > mbw_cap(value))
            hit_mbw(MBW_BURST_BELOW);
          if (old[KL_MBW_EN_BIT] && !value[KL_MBW_EN_BIT] && mbw_held[s][cls])
            hit_mbw(MBW_EN_CLEARED_HELD);
        end
        mbw_used[cls] = value;
      end
    endfunction

    // Held classes, grants and the balance each slice keeps
    function void sample_mbw(int slice);
      virtual kl_probe_if vif;
      int granted;
      int charge;
      vif = env.probes[slice].vif;
      granted = -1;
      charge = 0;
      if (vif.mbw_gnt_valid === 1'b1) begin
        granted = vif.mbw_gnt_cls;
        charge  = vif.mbw_gnt_rd + vif.mbw_gnt_wr;
        if (vif.mbw_gnt_rd === 1'b1 && vif.mbw_gnt_wr === 1'b1) hit_mbw(MBW_CHARGE_RD_WR);
        else if (vif.mbw_gnt_rd === 1'b1) hit_mbw(MBW_CHARGE_RD);
        else if (vif.mbw_gnt_wr === 1'b1) hit_mbw(MBW_CHARGE_WR);
        if (vif.mbw_gnt_rd === 1'b1) hit_mbw(MBW_GRANT_AR);
        else hit_mbw(MBW_GRANT_CHARGE_ONLY);
      end
      for (int c = 0; c < KL_NUM_CLASSES; c++) begin
        bit held;
        int value;
        int next;
        held = vif.mbw_ask_cls[c] === 1'b1 && vif.mbw_allow[c] === 1'b0;
        if (held && !mbw_held[slice][c]) hit_mbw(MBW_HELD);
        mbw_held[slice][c] = held;
        value = mbw_used[c];
        if (!value[KL_MBW_EN_BIT]) next = mbw_cap(value);
        else begin
          next = mbw_balance[slice][c] + mbw_rate(value) + 1 - ((c == granted) ? 256 * charge : 0);
          if (next > mbw_cap(value)) next = mbw_cap(value);
          if (c != granted && mbw_balance[slice][c] < mbw_cap(value) && next == mbw_cap(value))
            hit_mbw(MBW_REFILLED);
        end
        mbw_balance[slice][c] = next;
      end
    endfunction

    // Register transfers as they complete
    function void sample_apb(kl_scoreboard sb, longint cyc);
      virtual kl_apb_if vif;
      bit [15:0] addr;
      bit [31:0] wdata;
      bit [31:0] rdata;
      vif = env.apb.vif;
      if (vif.psel !== 1'b1 || vif.penable !== 1'b1 || vif.pready !== 1'b1 || vif.pslverr === 1'b1)
        return;
      addr  = vif.paddr & 16'hFFFC;
      wdata = vif.pwdata;
      rdata = vif.prdata;
      if (vif.pwrite === 1'b1) apb_write(sb, addr, wdata, cyc);
      else apb_read(sb, addr, rdata);
    endfunction

    function void apb_write(kl_scoreboard sb, bit [15:0] addr, bit [31:0] wdata, longint cyc);
      int cls;
      int slice;
      int word;
      if (addr >= KL_REG_MBW_BASE && addr < KL_REG_MBW_BASE + 4 * KL_NUM_CLASSES) begin
        cls = (addr - KL_REG_MBW_BASE) / 4;
        mbw_write(cls, int'(wdata) & ((1 << (KL_MBW_EN_BIT + 1)) - 1) & ~'hC000, cyc);
      end else if (addr >= REG_WAY_MASK_BASE && addr < REG_WAY_MASK_BASE + 4 * KL_NUM_CLASSES) begin
        cls = (addr - REG_WAY_MASK_BASE) / 4;
        if (lines_outside(sb, cls, int'(wdata) & ((1 << num_ways) - 1)))
          hit_corner(CORNER_MASK_SHRINK);
      end else if (addr >= REG_QUOTA_BASE && addr < REG_QUOTA_BASE + 4 * KL_NUM_CLASSES) begin
        cls = (addr - REG_QUOTA_BASE) / 4;
        if (general_in_use(sb, cls) > int'(wdata[6:0])) hit_race(RACE_QUOTA_LOWERED);
        quota[cls] = wdata[6:0];
      end else if (addr == REG_MNT_CTRL && wdata[MNT_START_BIT]) begin
        mnt_scope = wdata[MNT_SCOPE_LSB+:MNT_SCOPE_W];
        cg_mnt.sample(wdata[MNT_OP_LSB+:MNT_OP_W], mnt_scope);
        count($sformatf("maintenance op %0d scope %0d", wdata[MNT_OP_LSB+:MNT_OP_W], mnt_scope));
      end else if (addr == REG_SCRUB_CTRL) begin
        scrub_on = wdata[0];
      end else if (addr >= REG_SLICE_BASE) begin
        slice = (addr - REG_SLICE_BASE) / REG_SLICE_STRIDE;
        word  = ((addr - REG_SLICE_BASE) % REG_SLICE_STRIDE) / 4;
        if (slice < num_slices && word == SREG_ERR_CLEAR && wdata[0])
          for (int t = 0; t <= SREG_ERR_CNT_NUM; t++) err_seen[slice][t] = 0;
      end
    endfunction

    function void apb_read(kl_scoreboard sb, bit [15:0] addr, bit [31:0] rdata);
      int slice;
      int word;
      int kind;
      if (addr < REG_SLICE_BASE) return;
      slice = (addr - REG_SLICE_BASE) / REG_SLICE_STRIDE;
      word  = ((addr - REG_SLICE_BASE) % REG_SLICE_STRIDE) / 4;
      if (slice >= num_slices) return;

      // Event counters read while trackers work
      if ((word <= SREG_BACKINV || (word >= SREG_CLS_HITS_BASE && word < SREG_ERR_INFO)) &&
          env.active_trackers() != 0)
        hit_race(RACE_COUNTER_READ);

      // Kind of a logged protocol error
      if (word == SREG_ERR_INFO && rdata[SREG_ERR_TYPE_LSB+:4] == ERR_PROTOCOL) begin
        kind = rdata[SREG_ERR_SYN_LSB+PERR_KIND_LSB+:4];
        cg_protocol.sample(kind);
        count($sformatf("protocol error kind %0d", kind));
      end

      // Error counters that rose since the last read
      if (word >= SREG_ERR_CNT_BASE && word < SREG_ERR_CNT_BASE + SREG_ERR_CNT_NUM) begin
        kind = word - SREG_ERR_CNT_BASE + 1;
        if (longint'(rdata) > err_seen[slice][kind]) begin
          if (scrub_ran[slice] && kind <= ERR_DATA_UE) begin
            hit_error(kind, FOUND_SCRUB);
            if (kind == ERR_DATA_CE) begin
              cg_scrub.sample(SCRUB_CORRECTED);
              count("scrub SCRUB_CORRECTED");
            end else if (kind == ERR_DATA_UE) begin
              cg_scrub.sample(SCRUB_DED);
              count("scrub SCRUB_DED");
            end
          end else hit_error(kind, FOUND_TRAFFIC);
        end
        err_seen[slice][kind] = rdata;
      end
    endfunction

    // Lines of a class in ways that a new mask leaves out
    function bit lines_outside(kl_scoreboard sb, int cls, int mask);
      foreach (sb.slices[s]) begin
        for (int index = 0; index < num_sets * num_ways; index++) begin
          if (sb.slices[s].dir_state[index] != int'(ST_INVALID) &&
              sb.slices[s].dir_cls[index] == cls && !mask[index%num_ways])
            return 1;
        end
      end
      return 0;
    endfunction

    function int general_in_use(kl_scoreboard sb, int cls);
      int most;
      most = 0;
      foreach (sb.slices[s]) begin
        int n;
        n = 0;
        for (int t = 0; t < TRK_GEN_NUM; t++)
        if (sb.slices[s].trk[t].state != KL_TS_IDLE && sb.slices[s].trk[t].cls == cls) n++;
        if (n > most) most = n;
      end
      return most;
    endfunction

    // Bins hit in this run, for the log
    function void report();
      foreach (counts[name]) $display("[CG] %s: %0d", name, counts[name]);
    endfunction
  endclass
endpackage

// Scoreboard state of trackers and slices

// Core copy states as the model sees them
typedef enum int {
  KL_CS_I  = 0,
  KL_CS_S  = 1,
  KL_CS_E  = 2,
  KL_CS_M  = 3,
  KL_CS_WB = 4
} kl_core_state_e;

// Tracker progress
typedef enum int {
  KL_TS_IDLE   = 0,
  KL_TS_LOOKUP = 1,
  KL_TS_WAIT   = 2,
  KL_TS_WORK   = 3
} kl_trk_state_e;

// Answer a tracker owes its requester
typedef enum int {
  KL_ANS_NONE  = 0,
  KL_ANS_READ  = 1,
  KL_ANS_DATAE = 2,
  KL_ANS_COMP  = 3,
  KL_ANS_WB    = 4,
  KL_ANS_STALE = 5,
  KL_ANS_AT    = 6
} kl_answer_e;

// One request seen on REQ up
class kl_sb_req;
  int op;
  int rid;
  int cls;
  longint line;
  int slice;
  longint cyc;
endclass

// WB_STALE sent by a tracker that may retire before the core takes it
class kl_sb_stale;
  int core;
  int rid;
  int slice;
  int trk;
  longint line;
endclass

// Lookup outcome of an atomic, for cover
typedef enum int {
  KL_AT_HIT_NONE   = 0,
  KL_AT_HIT_SHARED = 1,
  KL_AT_HIT_OWNER  = 2,
  KL_AT_HIT_OWN    = 3,
  KL_AT_MISS_EMPTY = 4,
  KL_AT_MISS_CLEAN = 5,
  KL_AT_MISS_DIRTY = 6
} kl_at_outcome_e;

// Atomic error kinds, for cover
typedef enum int {
  KL_AT_OK          = 0,
  KL_AT_BAD_FUNC    = 1,
  KL_AT_MISALIGNED  = 2,
  KL_AT_TARGET_UE   = 3,
  KL_AT_OTHER_UE    = 4,
  KL_AT_REFETCH     = 5,
  KL_AT_FILL_ERROR  = 6,
  KL_AT_STRAY_DATA  = 7,
  KL_AT_IDLE_DATA   = 8,
  KL_AT_DATA_TWICE  = 9,
  KL_AT_DATA_BEAT1  = 10,
  KL_AT_REFETCH_UE  = 11
} kl_at_error_e;

// One atomic as the model performed it
class kl_sb_at_event;
  int func;
  int size;
  int offset;
  kl_at_outcome_e outcome;
  kl_at_error_e error;
  bit cas_match;
endclass

// DATA_AT of a tracker that retired before the core took it
class kl_sb_at_due;
  int core;
  int rid;
  int slice;
  int trk;
  longint line;
  bit err;
  bit [63:0] old_value;
  bit known;
endclass

// One tracker of one slice
class kl_sb_trk;
  int index;
  kl_trk_state_e state;
  longint alloc_cyc;
  longint adm_cyc;
  longint serial;

  // Request
  int op;
  longint line;
  int set;
  int cls;
  int core;
  int rid;
  bit reentry;

  // Snapshot taken when the lookup entered P1
  int chain_with[$];
  longint chain_serial[$];
  bit chain_same[$];
  int busy_ways;
  int busy_maybe;
  int hit_way_at_admit;

  // Waiting
  int wait_kind;
  longint chain_pred;
  bit woken;
  longint woken_cyc;
  bit woken_by_release;
  bit replayed;
  bit saw_no_way;

  // Result
  int kind;
  int way;
  bit owns_way;
  bit vic_valid;
  longint vic_line;
  int vic_cv;
  bit vic_dirty;
  bit vic_exclusive;

  // Victim line released, as the slice probe shows, and the cycle of the release
  bit vic_gone;
  longint vic_gone_cyc;

  // Maintenance type acted on at the lookup, 0 for none
  int mnt_op;

  // A set and way operation has taken the line of its way
  bit line_taken;

  // Snoops of the request line or of the victim line
  longint snp_line;
  int snp_op;
  bit snp_victim;
  int snp_todo;
  int snp_sent;
  int snp_answered;
  int snp_data_due;
  int snp_data_early;
  int snp_shared;
  bit snp_dirty;
  bit [511:0] snp_value;

  // Answer to the requester
  kl_answer_e answer;
  bit answer_sent;
  bit ack_due;
  bit wb_data_due;
  bit ack_after_error;

  // Line operation of the stash port
  kl_dev_op dev;

  // Atomic: AT_GO sent, operand taken, operation performed, and its result
  bit at_go;
  bit at_in;
  kl_at_op_t at_op;
  bit at_done;
  bit at_err;
  bit at_wrote;
  bit at_known;
  bit [63:0] at_old;
  int at_refetches;
  kl_at_outcome_e at_outcome;

  // Regulator ask: its charge in lines, whether its grant is still to come,
  // and a read grant not yet followed by the memory read
  bit mbw_due;
  int mbw_rd_line;
  int mbw_wr_line;
  int mbw_asks;
  longint mbw_ask_cyc;
  bit mbw_rd_granted;

  // Memory read of a fill
  bit rd_expected;
  bit rd_issued;
  bit rd_done;
  bit rd_error;

  function new(int index);
    this.index = index;
    clear();
  endfunction

  function void clear();
    state = KL_TS_IDLE;
    chain_with.delete();
    chain_serial.delete();
    chain_same.delete();
    busy_ways = 0;
    busy_maybe = 0;
    wait_kind = -1;
    chain_pred = -1;
    woken = 0;
    woken_cyc = -1;
    woken_by_release = 0;
    replayed = 0;
    saw_no_way = 0;
    kind = -1;
    way = -1;
    owns_way = 0;
    line_taken = 0;
    vic_valid = 0;
    vic_line = 0;
    vic_cv = 0;
    vic_dirty = 0;
    vic_exclusive = 0;
    vic_gone = 0;
    vic_gone_cyc = -1;
    mnt_op = 0;
    snp_line = 0;
    snp_op = 0;
    snp_victim = 0;
    snp_todo = 0;
    snp_sent = 0;
    snp_answered = 0;
    snp_data_due = 0;
    snp_data_early = 0;
    snp_shared = 0;
    snp_dirty = 0;
    snp_value = '0;
    answer = KL_ANS_NONE;
    answer_sent = 0;
    ack_due = 0;
    wb_data_due = 0;
    mbw_due = 0;
    mbw_rd_line = 0;
    mbw_wr_line = 0;
    mbw_asks = 0;
    mbw_ask_cyc = 0;
    mbw_rd_granted = 0;
    rd_expected = 0;
    rd_issued = 0;
    rd_done = 0;
    rd_error = 0;
    dev = null;
    at_go = 0;
    at_in = 0;
    at_done = 0;
    at_err = 0;
    at_wrote = 0;
    at_known = 0;
    at_old = '0;
    at_refetches = 0;
  endfunction

  function bit snoops_done();
    return snp_sent == snp_todo && snp_answered == snp_todo && snp_data_due == 0;
  endfunction

  function bit work_done();
    return snoops_done() && (answer == KL_ANS_NONE || answer_sent) && !ack_due && !wb_data_due &&
        (!rd_expected || rd_done);
  endfunction
endclass

// A recent retirement, kept for lookups whose P1 met it in the same cycle
typedef struct {
  int index;
  longint serial;
  longint cyc;
  longint line;
  bit vic_valid;
  longint vic_line;
  int set;
  int way;
  bit owned;
} kl_sb_retired_t;

// One slice: directory, replacement state, trackers and eviction buffer
class kl_sb_slice;
  int id;
  int num_sets;
  int num_ways;

  int dir_state[];
  longint dir_line[];
  bit dir_dirty[];
  bit dir_excl[];
  int dir_cls[];
  int dir_cv[];
  int where[longint];

  kl_repl_model repl;
  kl_sb_trk trk[TRK_NUM];
  kl_sb_retired_t recent[$];

  // Eviction buffer: writes owed per line, and writes sent per AWID
  int evb_owed[longint];
  int evb_maybe[longint];
  longint evb_freed_cyc[longint];
  longint evb_drop_cyc[longint];
  longint wr_line[int];
  bit [511:0] wr_data[int];
  bit [63:0] wr_strb[int];

  longint last_same_set_retire[int];

  // Victim-release probe as last sampled, and the cycle in which the model
  // last ended a tracker's release, which the probe shows a cycle later
  bit [63:0] vic_gone_seen;
  longint vic_gone_end[TRK_NUM];

  // Recent regulator grants, for a counter clear that meets them
  longint mbw_recent_cyc[$];
  int mbw_recent_cls[$];
  int mbw_recent_rd[$];
  int mbw_recent_wr[$];

  function new(int id, int num_sets, int num_ways);
    this.id = id;
    this.num_sets = num_sets;
    this.num_ways = num_ways;
    dir_state = new[num_sets * num_ways];
    dir_line = new[num_sets * num_ways];
    dir_dirty = new[num_sets * num_ways];
    dir_excl = new[num_sets * num_ways];
    dir_cls = new[num_sets * num_ways];
    dir_cv = new[num_sets * num_ways];
    foreach (dir_state[i]) begin
      dir_state[i] = int'(ST_INVALID);
      dir_line[i] = 0;
      dir_dirty[i] = 0;
      dir_excl[i] = 0;
      dir_cls[i] = 0;
      dir_cv[i] = 0;
    end
    repl = new(num_sets, num_ways);
    foreach (trk[t]) trk[t] = new(t);
    vic_gone_seen = '0;
    foreach (vic_gone_end[t]) vic_gone_end[t] = -10;
  endfunction

  function int valid_mask(int set);
    int mask;
    mask = 0;
    for (int way = 0; way < num_ways; way++) begin
      if (dir_state[set*num_ways+way] != int'(ST_INVALID)) mask[way] = 1'b1;
    end
    return mask;
  endfunction

  // Ways of a set owned by active trackers
  function int owned_ways(int set);
    int mask;
    mask = 0;
    foreach (trk[t]) begin
      if (trk[t].state != KL_TS_IDLE && trk[t].owns_way && trk[t].set == set)
        mask[trk[t].way] = 1'b1;
    end
    return mask;
  endfunction
endclass

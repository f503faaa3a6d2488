// Stand-ins for the tag array, trackers, eviction buffer and return buffer

// Tag entry fields
function automatic int e_state(entry_t e);
  return int'(e[TE_STATE_LSB+:ST_W]);
endfunction

function automatic logic [TAG_W-1:0] e_tag(entry_t e);
  return e[TE_TAG_LSB+:TAG_W];
endfunction

function automatic cv_t e_cv(entry_t e);
  return e[TE_CV_LSB+:NUM_CORES];
endfunction

function automatic int e_cls(entry_t e);
  return int'(e[TE_CLS_LSB+:CLS_W]);
endfunction

function automatic entry_t mk_entry(logic [TAG_W-1:0] tag, int state, bit dirty, bit excl, int cls,
                                    cv_t cv);
  entry_t e;
  e = '0;
  e[TE_TAG_LSB+:TAG_W] = tag;
  e[TE_STATE_LSB+:ST_W] = state[ST_W-1:0];
  e[TE_DIRTY_BIT] = dirty;
  e[TE_EXCL_BIT] = excl;
  e[TE_CLS_LSB+:CLS_W] = cls[CLS_W-1:0];
  e[TE_CV_LSB+:NUM_CORES] = cv;
  return e;
endfunction

// Address hash written from the interface specification
function automatic void hash_pa(logic [43:0] pa, int sb, int xb, output int slice, output int set,
                                output logic [63:0] tag);
  logic [63:0] upper;
  int fold;
  upper = 64'(pa >> (6 + sb));
  fold  = 0;
  for (int pos = 0; pos < 38 - sb; pos += (sb > 0 ? sb : 38)) begin
    if (sb > 0) fold ^= int'((upper >> pos) & ((64'd1 << sb) - 1));
  end
  slice = (sb > 0) ? (int'((pa >> 6) & ((44'd1 << sb) - 1)) ^ fold) : 0;
  set   = int'((pa >> (6 + sb)) & ((44'd1 << xb) - 1));
  tag   = 64'(pa >> (6 + sb + xb));
endfunction

// Line address of this slice for a set and tag
function automatic line_t make_line(int set, logic [63:0] tag);
  logic [43:0] pa;
  int slice;
  int s;
  logic [63:0] t;
  pa = 44'((tag << (6 + SLICE_BITS + SET_W)) | (64'(set) << (6 + SLICE_BITS)));
  hash_pa(pa, SLICE_BITS, SET_W, slice, s, t);
  pa = pa | 44'((64'(slice ^ (SLICE_ID % NUM_SLICES)) & ((64'd1 << SLICE_BITS) - 1)) << 6);
  return line_t'(pa >> 6);
endfunction

function automatic int line_set(line_t line);
  return int'(line[SLICE_BITS+:SET_W]);
endfunction

function automatic logic [TAG_W-1:0] line_tag(line_t line);
  return line[SLICE_BITS+SET_W+:TAG_W];
endfunction

function automatic bit op_read(int op);
  return (op == OP_RD_SHARED) || (op == OP_RD_UNIQUE) || (op == OP_UPGRADE);
endfunction

// Core lookups that reserve a return-buffer entry and count as demand
function automatic bit op_demand(int op);
  return op_read(op) || (op == OP_ATOMIC);
endfunction

// Lookup operation of a core request
function automatic int req_op(int op);
  return (op == REQ_ATOMIC) ? OP_ATOMIC : op;
endfunction

// Set/way operations name their way and carry only their set as line
function automatic bit op_set_way(int op);
  return (op == OP_SW_CLEAN) || (op == OP_SW_INV) || (op == OP_SW_CLEAN_INV) || (op == OP_SCRUB);
endfunction

function automatic line_t set_line(int set);
  return line_t'(set) << SLICE_BITS;
endfunction

// Core reads, atomics and device reads reserve a return-buffer entry
function automatic bit takes_rb(int src, int op);
  return ((src == SRC_CORE) && op_demand(op)) || ((src == SRC_STASH) && (op == OP_DEV_RD));
endfunction

// Tag and replacement-state array with per-bank write queues
class tag_model;
  entry_t data[NUM_SETS][NUM_WAYS];
  logic [TE_W-1:0] flip[NUM_SETS][NUM_WAYS];
  bit sticky[NUM_SETS][NUM_WAYS];
  line_t lines[NUM_SETS][NUM_WAYS];
  logic [RS_SET_W-1:0] rs[NUM_SETS];
  int queued[TAG_BANKS];
  int reserved[TAG_BANKS];
  int max_queued;

  function new();
    for (int s = 0; s < NUM_SETS; s++) begin
      rs[s] = {RS_SET_W{1'b0}};
      for (int w = 0; w < NUM_WAYS; w++) begin
        data[s][w]   = '0;
        flip[s][w]   = '0;
        sticky[s][w] = 0;
        lines[s][w]  = '0;
      end
      for (int k = 0; k < RS_SET_W; k += 16) rs[s] = (rs[s] << 16) | RS_SET_W'($urandom & 16'hffff);
    end
    for (int b = 0; b < TAG_BANKS; b++) begin
      queued[b]   = 0;
      reserved[b] = 0;
    end
    max_queued = 0;
  endfunction

  function void write(int set, int way, entry_t e, line_t line);
    data[set][way]  = e;
    lines[set][way] = line;
    if (!sticky[set][way]) flip[set][way] = '0;
  endfunction

  function bit bank_ok(int b);
    return queued[b] + reserved[b] + 2 <= BANK_DEPTH;
  endfunction

  function bit bank_room(int b);
    return queued[b] + reserved[b] + 1 <= BANK_DEPTH;
  endfunction

  function void enqueue(int b);
    queued[b]++;
    if (queued[b] > max_queued) max_queued = queued[b];
  endfunction
endclass

// Trackers, eviction buffer and return buffer
class trk_model;
  trk_t t[TRK_NUM];
  int quota[NUM_CLASSES];
  longint seq;
  int reent_q[$];
  bit replay_q[$];
  bit evb_v[EVB_NUM];
  line_t evb_line[EVB_NUM];
  longint evb_free_at[EVB_NUM];
  int rb_count;
  longint rb_free_at[$];
  int rb_limit;
  bit block_v;
  int block_set;
  int block_trk;
  int min_work;
  int max_work;
  int fill_fail_pct;
  bit flood;
  bit hold_work;
  int occ_dec_q[$];

  function new();
    for (int i = 0; i < TRK_NUM; i++) begin
      t[i].st = T_IDLE;
      t[i].line = '0;
      t[i].vic_line = '0;
      t[i].own = 0;
      t[i].has_vic = 0;
      t[i].holds_rb = 0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) quota[c] = TRK_GEN_NUM;
    for (int e = 0; e < EVB_NUM; e++) evb_v[e] = 0;
    seq = 0;
    rb_count = 0;
    rb_limit = RB_NUM;
    block_v = 0;
    min_work = 2;
    max_work = 12;
    fill_fail_pct = 0;
    flood = 0;
    hold_work = 0;
  endfunction

  function bit active(int i);
    return t[i].st != T_IDLE;
  endfunction

  function int pool_of(int i);
    if (i < TRK_WB_BASE) return POOL_GEN;
    if (i < TRK_SNP_BASE) return POOL_WB;
    return POOL_SNP;
  endfunction

  // Lowest free tracker of a pool
  function void free_idx(int pool, output bit valid, output int idx);
    valid = 0;
    idx   = 0;
    for (int i = 0; i < TRK_NUM; i++) begin
      if (!valid && pool_of(i) == pool && !active(i)) begin
        valid = 1;
        idx   = i;
      end
    end
  endfunction

  function bit cls_full(int c);
    int used = 0;
    for (int i = 0; i < TRK_NUM; i++) begin
      if (active(i) && pool_of(i) == POOL_GEN && t[i].cls == c) used++;
    end
    return used >= quota[c];
  endfunction

  // Youngest active tracker holding a line as request or victim
  function void compare(line_t line, int self, output bit hit, output int pred);
    longint best = -1;
    hit  = 0;
    pred = 0;
    for (int i = 0; i < TRK_NUM; i++) begin
      if (i != self && active(
              i
          ) && ((t[i].line == line) || (t[i].has_vic && t[i].vic_line == line))) begin
        if (t[i].seq > best) begin
          best = t[i].seq;
          hit  = 1;
          pred = i;
        end
      end
    end
  endfunction

  function void evb_compare(line_t line, output bit hit, output int idx);
    hit = 0;
    idx = 0;
    for (int e = 0; e < EVB_NUM; e++) begin
      if (!hit && evb_v[e] && evb_line[e] == line) begin
        hit = 1;
        idx = e;
      end
    end
  endfunction

  function int evb_alloc(line_t line, longint free_at);
    for (int e = 0; e < EVB_NUM; e++) begin
      if (!evb_v[e]) begin
        evb_v[e] = 1;
        evb_line[e] = line;
        evb_free_at[e] = free_at;
        return e;
      end
    end
    return -1;
  endfunction

  function void queue_reent(int i, bit replay);
    t[i].st = T_QUEUED;
    reent_q.push_back(i);
    replay_q.push_back(replay);
  endfunction

  function bit set_active(int set, int self);
    for (int i = 0; i < TRK_NUM; i++) begin
      if (i != self && active(i) && line_set(t[i].line) == set) return 1;
    end
    return 0;
  endfunction
endclass

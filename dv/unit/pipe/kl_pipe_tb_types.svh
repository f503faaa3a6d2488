// Pipeline testbench records

typedef logic [TE_DATA_W-1:0] entry_t;
typedef logic [LINE_W-1:0] line_t;
typedef logic [NUM_CORES-1:0] cv_t;

// One line operation offered to the aux slot of ingress
typedef struct {
  int src;
  int op;
  line_t line;
  int cls;
  int way;
  bit probe;
} aux_t;

// One request as a core sends it
typedef struct {
  int op;
  int rid;
  int cls;
  line_t line;
} req_t;

// A lookup as seen at P1, with everything it reads
typedef struct {
  int trk;
  int op;
  int src;
  line_t line;
  int cls;
  int core;
  int rid;
  bit reent;
  bit replay;
  int way;
  bit probe;
  bit sw;
  int set;
  entry_t data[NUM_WAYS];
  logic [TE_W-1:0] flip[NUM_WAYS];
  line_t lines[NUM_WAYS];
  logic [RS_SET_W-1:0] rs;
  logic [NUM_WAYS-1:0] busy;
  logic [NUM_WAYS-1:0] mask;
  bit chain;
  int pred;
  bit evb;
  int evb_idx;
  bit vic_valid;
  int vic_way;
} look_t;

// Expected outcome of a lookup
typedef struct {
  int kind;
  int act;
  bit chk_way;
  int way;
  bit chk_entry;
  entry_t entry;
  bit chk_data_op;
  int data_op;
  cv_t snp;
  bit vic_valid;
  line_t vic_line;
  bit vic_dirty;
  bit vic_evb;
  cv_t vic_mask;
  int vic_cls;
  bit rb_release;
  bit commit;
  bit wr;
  int wr_way;
  entry_t wr_entry;
  bit rd;
  bit occ_inc;
  bit occ_dec;
  int occ_dec_cls;
  bit err;
  int err_type;
  int err_way;
  bit err_dirty;
  bit ev_hit;
  bit ev_miss;
  bit ev_fill;
  bit ev_evict;
  bit chk_snp;
  bit chk_vic_mask;
  bit probe;
  bit retry;
  bit chk_p3;
  bit hit;
  int hit_way;
  logic [NUM_WAYS-1:0] valid_ways;
} exp_t;

// Tracker as the stand-in keeps it
typedef enum int {
  T_IDLE,
  T_LOOKUP,
  T_CHAIN,
  T_EVB,
  T_WAY,
  T_QUEUED,
  T_WORK
} tstate_t;

typedef struct {
  tstate_t st;
  int pool;
  int op;
  int src;
  line_t line;
  int cls;
  int core;
  int rid;
  int way;
  longint seq;
  int pred;
  int evb_idx;
  int tries;
  bit own;
  int own_set;
  int own_way;
  longint retire_at;
  bit has_vic;
  line_t vic_line;
  int act;
  int kind;
  cv_t snp;
  bit holds_rb;
  bit fill_fails;
} trk_t;

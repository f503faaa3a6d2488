// Stimulus sequences

// Choices of a core item that send no request
localparam int ACT_KEEP = 8;
localparam int ACT_DROP = 9;

// One core action, taken from a drawn batch
class kl_core_item;
  longint line;
  int cls;
  int on_i;
  int on_s;
  int on_e;
  int on_m;
  bit store;
  int gap;
  kl_at_op_t at;
  bit at_use_copy;
endclass

// Core requests over address pools, drawn a batch at a time. Every rand
// field is an array of one batch and is sized once in new(), because each
// randomize() call is slow in the Verilator build and array size constraints
// are unreliable there.
class kl_core_seq;
  kl_addr_map amap;
  int num_slices;
  int batch;
  int next_index;
  longint draws;

  // Opcode mix, by the state of the chosen line
  int w_rd_shared = 4;
  int w_rd_unique = 2;
  int w_upgrade = 2;
  int w_writeback = 2;
  int w_evict = 1;
  int w_drop = 0;
  int w_atomic = 1;
  int store_pct = 20;

  // Atomics: shares in percent of undefined operations, misaligned offsets,
  // operands at a sign or carry boundary, and CAS compares taken from the
  // value the core last saw
  int at_bad_func_pct = 0;
  int at_misalign_pct = 0;
  int at_edge_pct = 30;
  int at_seen_pct = 50;

  // Shared pool and the core's own. Line i of a pool goes to slice i modulo
  // the slice count and to the sets from its base onward, so that a pool
  // fills every slice and a span of sets evenly and adds tags only when
  // those are full.
  int shared_lines = 0;
  int shared_span = 1;
  int shared_set_base = 0;
  longint shared_tag_base = 0;
  int own_lines = 0;
  int own_span = 1;
  int own_set_base = 0;
  longint own_tag_base = 0;

  // Class of service and cycles between two items
  int cls_lo = 0;
  int cls_hi = 0;
  int gap_min = 0;
  int gap_max = 4;

  rand bit [3:0] on_i[];
  rand bit [3:0] on_s[];
  rand bit [3:0] on_e[];
  rand bit [3:0] on_m[];
  rand bit store[];
  rand bit shared[];
  rand bit [9:0] slot[];
  rand bit [3:0] cls[];
  rand bit [7:0] gap[];
  rand bit [3:0] at_func[];
  rand bit [1:0] at_size[];

  // Lines, store payloads and atomic operands, filled after each draw
  longint line[];
  int store_word[];
  bit [63:0] store_value[];
  int next_store_index;
  kl_at_op_t at_op[];
  bit at_use_copy[];

  constraint c_op_mix {
    foreach (on_i[i])
    on_i[i] dist {
      REQ_RD_SHARED := w_rd_shared,
      REQ_RD_UNIQUE := w_rd_unique,
      REQ_ATOMIC := w_atomic,
      ACT_KEEP := (w_rd_shared + w_rd_unique + w_atomic == 0)
    };
    foreach (on_s[i])
    on_s[i] dist {
      REQ_UPGRADE := w_upgrade,
      REQ_EVICT := w_evict,
      REQ_ATOMIC := w_atomic,
      ACT_DROP := w_drop,
      ACT_KEEP := (w_upgrade + w_evict + w_drop + w_atomic == 0)
    };
    foreach (on_e[i])
    on_e[i] dist {
      REQ_EVICT := w_evict,
      REQ_ATOMIC := w_atomic,
      ACT_KEEP  := w_drop + (w_evict + w_drop + w_atomic == 0)
    };
    foreach (on_m[i])
    on_m[i] dist {
      REQ_WRITEBACK := w_writeback,
      REQ_ATOMIC := w_atomic,
      ACT_KEEP := (w_writeback + w_atomic == 0)
    };
  }

  constraint c_atomic {
    foreach (at_func[i])
    at_func[i] dist {
      [AT_ADD : AT_FUNC_LAST] :/ 100 - at_bad_func_pct,
      [AT_FUNC_LAST + 1 : 15] :/ at_bad_func_pct
    };
  }

  constraint c_store {
    foreach (store[i])
    store[i] dist {
      1 := store_pct,
      0 := 100 - store_pct
    };
  }

  constraint c_pool {
    foreach (shared[i])
    shared[i] dist {
      1 := shared_lines,
      0 := own_lines
    };
    foreach (slot[i]) {
      shared[i] -> slot[i] < shared_lines;
      !shared[i] -> slot[i] < own_lines;
    }
  }

  constraint c_class {
    foreach (cls[i])
    cls[i] inside {[cls_lo : cls_hi]};
  }

  constraint c_spacing {
    foreach (gap[i])
    gap[i] inside {[gap_min : gap_max]};
  }

  function new(kl_addr_map amap, int batch = 64);
    this.amap = amap;
    this.batch = batch;
    num_slices = amap.num_slices;
    on_i = new[batch];
    on_s = new[batch];
    on_e = new[batch];
    on_m = new[batch];
    store = new[batch];
    shared = new[batch];
    slot = new[batch];
    cls = new[batch];
    gap = new[batch];
    line = new[batch];
    store_word = new[batch];
    store_value = new[batch];
    at_func = new[batch];
    at_size = new[batch];
    at_op = new[batch];
    at_use_copy = new[batch];
    next_index = batch;
    next_store_index = batch;
    draws = 0;
  endfunction

  // Line of a pool by its index
  function longint pool_line(int index, int span, int set_base, longint tag_base);
    int set;
    set = (set_base + (index / num_slices) % span) % amap.num_sets;
    return amap.make_line(index % num_slices, set, tag_base + index / (num_slices * span));
  endfunction

  // Lines of the core's own pool
  function void own_pool(ref longint lines[$]);
    for (int i = 0; i < own_lines; i++)
    lines.push_back(pool_line(i, own_span, own_set_base, own_tag_base));
  endfunction

  // Override to narrow a draw with an inline constraint
  virtual function bit draw();
    return randomize();
  endfunction

  function void post_randomize();
    for (int i = 0; i < batch; i++) begin
      if (shared[i]) line[i] = pool_line(slot[i], shared_span, shared_set_base, shared_tag_base);
      else line[i] = pool_line(slot[i], own_span, own_set_base, own_tag_base);
    end
    fill_stores();
    fill_atomics();
  endfunction

  // Operand at a boundary of its width: 0, 1, all ones, the sign bit alone
  // or the largest positive value
  function bit [63:0] edge_value(int size);
    int bits;
    bit [63:0] sign;
    bits = 8 << size;
    sign = 64'd1 << (bits - 1);
    case ($urandom_range(4))
      0: return 64'd0;
      1: return 64'd1;
      2: return '1;
      3: return sign;
      default: return sign - 1;
    endcase
  endfunction

  // Offsets, operands and compares of the drawn atomics
  function void fill_atomics();
    foreach (at_op[i]) begin
      int size;
      size = at_size[i];
      at_op[i].func = at_func[i];
      at_op[i].size = size;
      at_op[i].offset = ($urandom_range(63) >> size) << size;
      if (size > 0 && $urandom_range(99) < at_misalign_pct)
        at_op[i].offset = at_op[i].offset | (1 + $urandom_range((1 << size) - 2));
      if ($urandom_range(99) < at_edge_pct) at_op[i].operand = edge_value(size);
      else at_op[i].operand = {$urandom(), $urandom()};
      if ($urandom_range(99) < at_edge_pct) at_op[i].compare = edge_value(size);
      else at_op[i].compare = {$urandom(), $urandom()};
      at_use_copy[i] = $urandom_range(99) < at_seen_pct;
    end
  endfunction

  function void fill_stores();
    foreach (store_word[i]) begin
      store_word[i]  = $urandom_range(7);
      store_value[i] = {$urandom(), $urandom()};
    end
    next_store_index = 0;
  endfunction

  // Check a drawn item against the constraints, since a solver can miss one
  virtual function string check(int i);
    if (cls[i] < cls_lo || cls[i] > cls_hi) return $sformatf("class %0d out of range", cls[i]);
    if (gap[i] < gap_min || gap[i] > gap_max) return $sformatf("gap %0d out of range", gap[i]);
    if (shared[i] && slot[i] >= shared_lines) return "shared pool slot out of range";
    if (!shared[i] && slot[i] >= own_lines) return "own pool slot out of range";
    if (at_bad_func_pct == 0 && at_func[i] > AT_FUNC_LAST)
      return $sformatf("undefined atomic operation %0d drawn", at_func[i]);
    return "";
  endfunction

  // Next item; an empty string in problem means it is good
  function kl_core_item next(output string problem);
    kl_core_item item;
    problem = "";
    if (next_index >= batch) begin
      if (!draw()) problem = "randomize() failed on a core sequence";
      next_index = 0;
      draws++;
    end
    if (problem == "") problem = check(next_index);
    item = new();
    item.line = line[next_index];
    item.cls = cls[next_index];
    item.on_i = on_i[next_index];
    item.on_s = on_s[next_index];
    item.on_e = on_e[next_index];
    item.on_m = on_m[next_index];
    item.store = store[next_index];
    item.gap = gap[next_index];
    item.at = at_op[next_index];
    item.at_use_copy = at_use_copy[next_index];
    next_index++;
    return item;
  endfunction

  // Word and value of the next store
  function void next_store(output int word, output bit [63:0] value);
    if (next_store_index >= batch) fill_stores();
    word  = store_word[next_store_index];
    value = store_value[next_store_index];
    next_store_index++;
  endfunction
endclass

// Reads that hit over the core's own pool, as fast as credits allow
class kl_hit_seq extends kl_core_seq;
  constraint c_op_mix {
    foreach (on_i[i]) on_i[i] == REQ_RD_SHARED;
    foreach (on_s[i]) on_s[i] == ACT_KEEP;
    foreach (on_e[i]) on_e[i] == ACT_KEEP;
    foreach (on_m[i]) on_m[i] == ACT_KEEP;
  }

  constraint c_store {foreach (store[i]) store[i] == 0;}

  constraint c_spacing {foreach (gap[i]) gap[i] == 0;}

  function new(kl_addr_map amap, int batch = 64);
    super.new(amap, batch);
    gap_max   = 0;
    store_pct = 0;
  endfunction
endclass

// Reads over consecutive lines never used before
class kl_stream_seq extends kl_core_seq;
  longint stream_next   = 0;
  longint stream_stride = 1;

  constraint c_pool {
    foreach (shared[i]) shared[i] == 0;
    foreach (slot[i]) slot[i] == 0;
  }

  constraint c_store {foreach (store[i]) store[i] == 0;}

  function new(kl_addr_map amap, int batch = 64);
    super.new(amap, batch);
    store_pct = 0;
    w_atomic  = 0;
  endfunction

  function void post_randomize();
    super.post_randomize();
    foreach (line[i]) begin
      line[i] = stream_next;
      stream_next += stream_stride;
    end
  endfunction

  virtual function string check(int i);
    if (cls[i] < cls_lo || cls[i] > cls_hi) return $sformatf("class %0d out of range", cls[i]);
    if (gap[i] < gap_min || gap[i] > gap_max) return $sformatf("gap %0d out of range", gap[i]);
    if (store[i]) return "store drawn in a stream";
    return "";
  endfunction
endclass

// Delays of credit returns, in cycles
class kl_delay_seq;
  int batch;
  int next_index;
  int delay_pct = 0;
  int delay_max = 0;
  longint draws;

  rand bit [7:0] delay[];

  constraint c_credit_delay {
    foreach (delay[i])
    delay[i] dist {
      0 := 100 - delay_pct,
      [1 : delay_max] :/ delay_pct
    };
  }

  function new(int batch = 64);
    this.batch = batch;
    delay = new[batch];
    next_index = batch;
    draws = 0;
  endfunction

  // Next delay; nothing is drawn while delays are off
  function int next(output string problem);
    problem = "";
    if (delay_pct == 0 || delay_max == 0) return 0;
    if (next_index >= batch) begin
      if (!randomize()) problem = "randomize() failed on a credit delay sequence";
      next_index = 0;
      draws++;
    end
    if (delay[next_index] > delay_max)
      problem = $sformatf("credit delay %0d out of range", delay[next_index]);
    return delay[next_index++];
  endfunction
endclass

// Memory channel index for kl_axi_seq
typedef enum int {
  AXI_AR,
  AXI_AW,
  AXI_W,
  AXI_R,
  AXI_B
} kl_axi_chan_e;

// Ready and valid delays of a memory port, and its error responses
class kl_axi_seq;
  int batch;
  int next_index[5];
  int next_resp;
  longint draws;

  // Share in percent of handshakes offered without delay, per channel
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int r_valid_pct = 100;
  int b_valid_pct = 100;
  int wait_max = 4;

  // Error responses in percent of bursts
  int rd_err_pct = 0;
  int wr_err_pct = 0;
  int err_resp = AXI_SLVERR;

  rand bit [3:0] ar_wait[];
  rand bit [3:0] aw_wait[];
  rand bit [3:0] w_wait[];
  rand bit [3:0] r_wait[];
  rand bit [3:0] b_wait[];
  rand bit rd_err[];
  rand bit wr_err[];

  // Data of a failed read, filled after each draw
  bit [LINE_BITS-1:0] junk;

  constraint c_ready_delay {
    foreach (ar_wait[i])
    ar_wait[i] dist {
      0 := ar_ready_pct,
      [1 : wait_max] :/ 100 - ar_ready_pct
    };
    foreach (aw_wait[i])
    aw_wait[i] dist {
      0 := aw_ready_pct,
      [1 : wait_max] :/ 100 - aw_ready_pct
    };
    foreach (w_wait[i])
    w_wait[i] dist {
      0 := w_ready_pct,
      [1 : wait_max] :/ 100 - w_ready_pct
    };
    foreach (r_wait[i])
    r_wait[i] dist {
      0 := r_valid_pct,
      [1 : wait_max] :/ 100 - r_valid_pct
    };
    foreach (b_wait[i])
    b_wait[i] dist {
      0 := b_valid_pct,
      [1 : wait_max] :/ 100 - b_valid_pct
    };
  }

  constraint c_error {
    foreach (rd_err[i])
    rd_err[i] dist {
      1 := rd_err_pct,
      0 := 100 - rd_err_pct
    };
    foreach (wr_err[i])
    wr_err[i] dist {
      1 := wr_err_pct,
      0 := 100 - wr_err_pct
    };
  }

  function new(int batch = 64);
    this.batch = batch;
    ar_wait = new[batch];
    aw_wait = new[batch];
    w_wait = new[batch];
    r_wait = new[batch];
    b_wait = new[batch];
    rd_err = new[batch];
    wr_err = new[batch];
    foreach (next_index[c]) next_index[c] = batch;
    next_resp = batch;
    draws = 0;
    fill_junk();
  endfunction

  function void set_backpressure(int pct);
    ar_ready_pct = pct;
    aw_ready_pct = pct;
    w_ready_pct  = pct;
    r_valid_pct  = pct;
    b_valid_pct  = pct;
  endfunction

  // Without delays or errors every draw would give zeros, so none is made
  function bit active();
    return ar_ready_pct < 100 || aw_ready_pct < 100 || w_ready_pct < 100 || r_valid_pct < 100 ||
        b_valid_pct < 100 || rd_err_pct > 0 || wr_err_pct > 0;
  endfunction

  function void fill_junk();
    for (int w = 0; w < LINE_BITS / 32; w++) junk[w*32+:32] = $urandom();
  endfunction

  function void post_randomize();
    fill_junk();
  endfunction

  function void refill(output string problem);
    problem = "";
    if (!randomize()) problem = "randomize() failed on a memory sequence";
    foreach (next_index[c]) next_index[c] = 0;
    next_resp = 0;
    draws++;
  endfunction

  // Cycles to withhold the next handshake of a channel
  function int next_wait(kl_axi_chan_e chan, output string problem);
    int value;
    problem = "";
    if (!active()) return 0;
    if (next_index[chan] >= batch) refill(problem);
    case (chan)
      AXI_AR:  value = ar_wait[next_index[chan]];
      AXI_AW:  value = aw_wait[next_index[chan]];
      AXI_W:   value = w_wait[next_index[chan]];
      AXI_R:   value = r_wait[next_index[chan]];
      default: value = b_wait[next_index[chan]];
    endcase
    next_index[chan]++;
    if (value > wait_max) problem = $sformatf("wait %0d out of range", value);
    return value;
  endfunction

  // Response of the next burst
  function int next_resp_code(bit is_write, output string problem);
    bit err;
    problem = "";
    if (!active()) return AXI_OKAY;
    if (next_resp >= batch) refill(problem);
    err = is_write ? wr_err[next_resp] : rd_err[next_resp];
    next_resp++;
    return err ? err_resp : AXI_OKAY;
  endfunction
endclass

// Regulator settings of a class, drawn with $urandom so that they follow the
// run's seed. Most rates are moderate, because a class held at a very low
// rate drains its misses slowly and would stretch the run.
class kl_mbw_seq;
  int en_pct = 50;
  int slow_pct = 10;
  int mid_pct = 30;

  // Settings drawn so far, for the run's summary
  longint draws;
  longint enabled;
  int lowest_rate;

  function new();
    draws = 0;
    enabled = 0;
    lowest_rate = 256;
  endfunction

  function void draw(output bit en, output int rate, output int burst);
    int pick;
    en = $urandom_range(99) < en_pct;
    pick = $urandom_range(99);
    if (pick < slow_pct) rate = $urandom_range(7, 1);
    else if (pick < slow_pct + mid_pct) rate = $urandom_range(63, 8);
    else rate = $urandom_range(255, 64);
    burst = ($urandom_range(3) == 0) ? $urandom_range(3) : $urandom_range(63);
    draws++;
    if (en) begin
      enabled++;
      if (rate < lowest_rate) lowest_rate = rate;
    end
  endfunction
endclass

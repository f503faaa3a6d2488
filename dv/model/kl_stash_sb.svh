// Stash port model

class kl_stash_sb;
  kl_scoreboard sb;

  // Accepted bursts per ID, oldest first
  kl_dev_txn wr_q[int][$];
  kl_dev_txn rd_q[int][$];
  kl_dev_txn rd_order[$];
  longint serial;
  int stash_class;

  // Earlier values of REG_STASH_CLASS and the cycle each was replaced
  int old_class[$];
  longint old_class_end[$];

  // Words of the array copy that decode as uncorrectable, per line, and
  // those of dirty victims on their way to memory. The scoreboard's own
  // poisoned set names the lines; a line it names without words counts as
  // poisoned in every word.
  bit [7:0] poison[longint];
  bit [7:0] evb_poison[longint];

  // Strobes owed by a device write to memory, and the failed merge reads
  // whose write to memory decides their BRESP
  bit [63:0] strb_owed[longint];
  kl_dev_op write_wait[longint];
  kl_dev_op write_sent[longint];

  longint ops_admitted;
  longint ops_performed;
  longint bresps_checked;
  longint rbeats_checked;
  longint merge_failures;
  longint poisoned_words;
  int in_flight;
  int max_in_flight;
  longint perform_latency;
  int max_ids_in_flight;
  int max_slices_in_flight;
  longint shared_line_writes;
  longint shared_line_reads;
  longint read_swaps;

  function new(kl_scoreboard sb);
    this.sb = sb;
    serial = 0;
    stash_class = 0;
    ops_admitted = 0;
    ops_performed = 0;
    bresps_checked = 0;
    rbeats_checked = 0;
    merge_failures = 0;
    poisoned_words = 0;
    in_flight = 0;
    max_in_flight = 0;
    perform_latency = 0;
    max_ids_in_flight = 0;
    max_slices_in_flight = 0;
    shared_line_writes = 0;
    shared_line_reads = 0;
    read_swaps = 0;
  endfunction

  function void fail(string msg);
    sb.fail({"stash: ", msg});
  endfunction

  function void set_stash_class(int cls, longint cyc = -1);
    old_class.push_back(stash_class);
    old_class_end.push_back((cyc < 0) ? sb.now : cyc);
    stash_class = cls;
  endfunction

  // The class is read when the operation is issued, which the ports do not
  // show, so any value held between the burst's acceptance and the
  // admission counts
  function bit class_in_force(int cls, kl_dev_op op);
    longint accepted;
    if (cls == stash_class) return 1;
    accepted = (op.txn == null) ? 0 : op.txn.accept_cyc;
    foreach (old_class[i]) if (old_class[i] == cls && old_class_end[i] >= accepted) return 1;
    return 0;
  endfunction

  function longint key(int slice, longint value);
    return (longint'(slice) << 40) | value;
  endfunction

  function bit [511:0] merge(bit [511:0] base, bit [511:0] data, bit [63:0] strb);
    for (int b = 0; b < 64; b++) if (strb[b]) base[b*8+:8] = data[b*8+:8];
    return base;
  endfunction

  // Port side

  // Split a burst into line operations; one ends after a beat in the second
  // half of a line
  function kl_dev_txn make_txn(bit write, longint cyc, int id, longint addr, int len, int kind,
                               int size, bit hint);
    kl_dev_txn t;
    longint window;
    longint base;
    t = new();
    t.write = write;
    t.id = id;
    t.addr = addr & ~longint'(31);
    t.len = len;
    t.kind = kind;
    t.size = size;
    t.hint = hint;
    t.accept_cyc = cyc;
    serial++;
    t.serial = serial;
    t.next_beat = 0;
    t.legal = size == 5 && (kind == 1 || (kind == 2 && (len == 1 || len == 3 || len == 7 ||
                                                        len == 15)));
    if (!t.legal) return t;
    window = 32 * (longint'(len) + 1);
    base   = t.addr - (t.addr % window);
    for (int beat = 0; beat <= len; beat++) begin
      longint beat_addr;
      longint line;
      if (kind == 1) beat_addr = t.addr + 32 * beat;
      else beat_addr = base + ((t.addr - base + 32 * beat) % window);
      line = (beat_addr >> 6) & ((longint'(1) << MSG_LINE_W) - 1);
      if (t.ops.size() == 0 || t.ops[$].line != line || t.beat_half[$] == 1) begin
        kl_dev_op op;
        op = new();
        op.txn = t;
        op.index = t.ops.size();
        op.line = line;
        op.write = write;
        op.hint = hint;
        op.data = '0;
        op.strb = '0;
        t.ops.push_back(op);
      end
      t.beat_op.push_back(t.ops.size() - 1);
      t.beat_half.push_back(int'(beat_addr[5]));
    end
    return t;
  endfunction

  function void dev_write_accepted(longint cyc, int id, longint addr, int len, int kind, int size,
                                   bit hint, bit [255:0] wdata[$], bit [31:0] wstrb[$]);
    kl_dev_txn t;
    t = make_txn(1, cyc, id, addr, len, kind, size, hint);
    if (t.legal) begin
      foreach (t.beat_op[beat]) begin
        kl_dev_op op;
        int half;
        op = t.ops[t.beat_op[beat]];
        half = t.beat_half[beat];
        op.data[half*256+:256] = wdata[beat];
        op.strb[half*32+:32] = wstrb[beat];
      end
    end
    wr_q[id].push_back(t);
    sb.note($sformatf("%0d: device %s accepted, %0d line operations", cyc, t.describe(),
                      t.ops.size()));
  endfunction

  function void dev_read_accepted(longint cyc, int id, longint addr, int len, int kind, int size);
    kl_dev_txn t;
    t = make_txn(0, cyc, id, addr, len, kind, size, 0);
    rd_q[id].push_back(t);
    rd_order.push_back(t);
    sb.note($sformatf("%0d: device %s accepted, %0d line operations", cyc, t.describe(),
                      t.ops.size()));
  endfunction

  function void dev_bresp(longint cyc, int id, int resp);
    kl_dev_txn t;
    int expect_resp;
    sb.tick(cyc);
    if (!wr_q.exists(id) || wr_q[id].size() == 0) begin
      fail($sformatf("BRESP %0d for ID %0d, which has no write outstanding", resp, id));
      return;
    end
    void'(head_op(id, cyc));
    t = wr_q[id].pop_front();
    if (wr_q[id].size() == 0) wr_q.delete(id);
    bresps_checked++;
    expect_resp = 0;
    if (!t.legal) expect_resp = 2;
    foreach (t.ops[i]) begin
      if (!t.ops[i].performed)
        fail($sformatf("BRESP of %s before %s was performed", t.describe(), t.ops[i].describe()));
      if (t.ops[i].mem_error) expect_resp = 2;
    end
    if (resp != expect_resp)
      fail($sformatf("BRESP %0d for %s, expected %0d", resp, t.describe(), expect_resp));
    sb.note($sformatf("%0d: BRESP %0d for %s", cyc, resp, t.describe()));
  endfunction

  function void dev_rbeat(longint cyc, int id, bit [255:0] data, int resp, bit last);
    kl_dev_txn t;
    kl_dev_op op;
    int beat;
    int half;
    int expect_resp;
    sb.tick(cyc);
    if (!rd_q.exists(id) || rd_q[id].size() == 0) begin
      fail($sformatf("R beat for ID %0d, which has no read outstanding", id));
      return;
    end
    t = rd_q[id][0];
    if (rd_order.size() != 0 && rd_order[0] != t)
      fail($sformatf("R beat of %s ahead of the older %s", t.describe(), rd_order[0].describe()));
    beat = t.next_beat;
    t.next_beat++;
    rbeats_checked++;
    if (last != (beat == t.len))
      fail($sformatf("RLAST %0d on beat %0d of %s", last, beat, t.describe()));
    if (last || beat >= t.len) begin
      void'(rd_q[id].pop_front());
      if (rd_q[id].size() == 0) rd_q.delete(id);
      foreach (rd_order[i]) begin
        if (rd_order[i] == t) begin
          rd_order.delete(i);
          break;
        end
      end
    end
    if (!t.legal) begin
      if (resp != 2 || data != '0)
        fail($sformatf("RRESP %0d data %h on beat %0d of refused %s, expected 2 and zero", resp,
                       data, beat, t.describe()));
      return;
    end
    if (beat >= t.beat_op.size()) return;
    op   = t.ops[t.beat_op[beat]];
    half = t.beat_half[beat];
    if (!read_matches(op, half, data, resp)) try_swap(op, half, data, resp);
    op.beats_returned++;
    op.returned[half] = 1'b1;
    op.returned_data[half] = data;
    op.returned_resp[half] = resp;
    if (!op.performed) begin
      fail($sformatf("beat %0d of %s returned before %s was performed", beat, t.describe(),
                     op.describe()));
      return;
    end
    expect_resp = op.beat_err[half] ? 2 : 0;
    if (resp != expect_resp) begin
      fail($sformatf("RRESP %0d on beat %0d of %s, expected %0d", resp, beat, t.describe(),
                     expect_resp));
      return;
    end
    if (resp == 0 && op.known && data != op.value[half*256+:256])
      fail($sformatf("read data of beat %0d of %s line %h half %0d is %h, expected %h", beat,
                     t.describe(), op.line, half, data, op.value[half*256+:256]));
  endfunction

  function bit read_matches(kl_dev_op op, int half, bit [255:0] data, int resp);
    if (!op.performed || resp != (op.beat_err[half] ? 2 : 0)) return 0;
    return resp != 0 || !op.known || data == op.value[half*256+:256];
  endfunction

  // Reads of one line look alike at admission, so the slice may have served
  // them the other way round. Take over the result of such a read when it
  // matches this beat and the beats of this operation already returned, and
  // this operation's result matches the beats the other read has returned,
  // so that each result is still used once. Two results can differ in one
  // half alone, so every beat that does not match tries the swap, not only
  // the first. The other read may have returned beats already, because the
  // two operations of a WRAP burst on one line reach the slice in either
  // order. Its last beat has taken this burst off its queue, so the burst
  // is added back for the search.
  function void try_swap(kl_dev_op op, int half, bit [255:0] data, int resp);
    kl_dev_txn bursts[$];
    bit own_queued;

    // Gather the bursts still waiting for R beats
    own_queued = 0;
    foreach (rd_q[id]) begin
      for (int b = 0; b < rd_q[id].size(); b++) begin
        bursts.push_back(rd_q[id][b]);
        if (rd_q[id][b] == op.txn) own_queued = 1;
      end
    end
    if (!own_queued) bursts.push_back(op.txn);

    // Swap with the first read that fits both ways
    foreach (bursts[b]) begin
      foreach (bursts[b].ops[o]) begin
        kl_dev_op other;
        other = bursts[b].ops[o];
        if (other == op || other.line != op.line || !other.admitted || !op.admitted) continue;
        if (!other.performed) continue;
        if (other.txn.accept_cyc > op.adm_cyc || op.txn.accept_cyc > other.adm_cyc) continue;
        if (!read_matches(other, half, data, resp)) continue;
        if (!matches_returned(other, op) || !matches_returned(op, other)) continue;
        swap_results(op, other);
        read_swaps++;
        sb.note($sformatf("%s takes the result of %s", op.describe(), other.describe()));
        return;
      end
    end
  endfunction

  // Whether a result would have given the beats that op has returned
  function bit matches_returned(kl_dev_op other, kl_dev_op op);
    for (int h = 0; h < 2; h++)
    if (op.returned[h] && !read_matches(other, h, op.returned_data[h], op.returned_resp[h]))
      return 0;
    return 1;
  endfunction

  function void swap_results(kl_dev_op a, kl_dev_op b);
    kl_dev_op saved;
    kl_sb_trk trk_a;
    kl_sb_trk trk_b;
    bit a_live;
    bit b_live;
    trk_a  = sb.slices[a.slice].trk[a.trk];
    trk_b  = sb.slices[b.slice].trk[b.trk];
    a_live = trk_a.dev == a;
    b_live = trk_b.dev == b;
    if (a_live) trk_a.dev = b;
    if (b_live) trk_b.dev = a;
    saved = new();
    copy_result(saved, a);
    copy_result(a, b);
    copy_result(b, saved);
  endfunction

  function void copy_result(kl_dev_op to, kl_dev_op from);
    to.slice = from.slice;
    to.trk = from.trk;
    to.adm_cyc = from.adm_cyc;
    to.applied = from.applied;
    to.performed = from.performed;
    to.perform_cyc = from.perform_cyc;
    to.mem_error = from.mem_error;
    to.known = from.known;
    to.value = from.value;
    to.beat_err = from.beat_err;
  endfunction

  // Slice side

  // Match an admitted line operation with the operation its ID may issue
  function void admit(kl_sb_slice s, kl_sb_trk t, longint cyc);
    kl_dev_op found;
    bit write;
    write = t.op != int'(OP_DEV_RD);
    found = null;
    if (write) begin
      foreach (wr_q[id]) begin
        kl_dev_op head;
        head = head_op(id, cyc);
        if (head == null || head.admitted) continue;
        if (head.line == t.line && head.hint == (t.op == int'(OP_STASH_WR))) begin
          if (found != null)
            fail($sformatf("%s and %s are both next for line %h with one opcode, and the model cannot tell which one slice %0d admitted",
                           found.describe(), head.describe(), t.line, s.id));
          else found = head;
        end
      end
      if (found == null) begin
        foreach (wr_q[id]) begin
          for (int b = 0; b < wr_q[id].size(); b++) begin
            foreach (wr_q[id][b].ops[o]) begin
              kl_dev_op op;
              op = wr_q[id][b].ops[o];
              if (!op.admitted && op.strb != '0 && op.line == t.line &&
                  op.hint == (t.op == int'(OP_STASH_WR))) begin
                fail($sformatf("%s issued at cycle %0d before the previous operation of ID %0d was performed",
                               op.describe(), cyc, id));
                found = op;
                break;
              end
            end
            if (found != null) break;
          end
          if (found != null) break;
        end
      end
    end else begin
      longint oldest;
      oldest = -1;
      foreach (rd_q[id]) begin
        for (int b = 0; b < rd_q[id].size(); b++) begin
          foreach (rd_q[id][b].ops[o]) begin
            kl_dev_op op;
            op = rd_q[id][b].ops[o];
            if (!op.admitted && op.line == t.line && (oldest < 0 || rd_q[id][b].serial < oldest)) begin
              found  = op;
              oldest = rd_q[id][b].serial;
            end
          end
        end
      end
    end
    if (found == null) begin
      fail($sformatf("slice %0d tracker %0d admitted device op %0d for line %h, which no accepted burst holds",
                     s.id, t.index, t.op, t.line));
      return;
    end
    // Every device line operation takes the stash class, hinted or not
    if (!class_in_force(t.cls, found))
      fail($sformatf("device op %0d of line %h admitted in class %0d, REG_STASH_CLASS is %0d",
                     t.op, t.line, t.cls, stash_class));
    count_shared_line(found);
    found.admitted = 1;
    found.slice = s.id;
    found.trk = t.index;
    found.adm_cyc = cyc;
    t.dev = found;
    ops_admitted++;
    in_flight++;
    count_in_flight();
  endfunction

  // First operation of an ID that is not yet performed. The stash unit
  // completes an operation with no strobe set itself, in its place.
  function kl_dev_op head_op(int id, longint cyc);
    if (!wr_q.exists(id)) return null;
    for (int b = 0; b < wr_q[id].size(); b++) begin
      foreach (wr_q[id][b].ops[o]) begin
        kl_dev_op op;
        op = wr_q[id][b].ops[o];
        if (op.performed) continue;
        if (op.strb == '0 && !op.admitted) begin
          op.performed = 1;
          op.applied = 1;
          op.perform_cyc = cyc;
          continue;
        end
        return op;
      end
    end
    return null;
  endfunction

  // Another ID writing the line, or another read of it, in the slices
  function void count_shared_line(kl_dev_op op);
    if (op.write) begin
      foreach (wr_q[id]) begin
        kl_dev_op head;
        if (id == op.txn_id()) continue;
        head = head_op(id, 0);
        if (head != null && head.admitted && head.line == op.line) begin
          shared_line_writes++;
          return;
        end
      end
    end else begin
      foreach (rd_q[id]) begin
        for (int b = 0; b < rd_q[id].size(); b++) begin
          foreach (rd_q[id][b].ops[o]) begin
            kl_dev_op other;
            other = rd_q[id][b].ops[o];
            if (other.txn != op.txn && other.line == op.line && other.admitted && !other.performed) begin
              shared_line_reads++;
              return;
            end
          end
        end
      end
    end
  endfunction

  // IDs and slices with line operations in flight at once
  function void count_in_flight();
    bit ids[int];
    bit slices[int];
    if (in_flight > max_in_flight) max_in_flight = in_flight;
    foreach (wr_q[id]) begin
      kl_dev_op head;
      head = head_op(id, 0);
      if (head != null && head.admitted) begin
        ids[id] = 1;
        slices[head.slice] = 1;
      end
    end
    if (ids.num() > max_ids_in_flight) max_ids_in_flight = ids.num();
    if (slices.num() > max_slices_in_flight) max_slices_in_flight = slices.num();
  endfunction

  // Lookup results

  function void on_hit(kl_sb_slice s, kl_sb_trk t, int index, longint cyc);
    t.snp_line = t.line;
    if (t.dev.write) begin
      t.snp_op   = int'(SNP_INV);
      t.snp_todo = s.dir_cv[index];
    end else if (s.dir_excl[index] && s.dir_cv[index] != 0) begin
      t.snp_op   = int'(SNP_SHARED);
      t.snp_todo = s.dir_cv[index];
    end
    try_perform(s, t, cyc);
  endfunction

  function void on_alloc(kl_sb_slice s, kl_sb_trk t, int index, longint cyc);
    if (!t.dev.full()) t.rd_expected = 1;
    else fill_line(s, t, index, sb.memory_of(t.line));
    try_perform(s, t, cyc);
  endfunction

  function void on_noalloc(kl_sb_slice s, kl_sb_trk t, longint cyc);
    if (!t.dev.write) t.rd_expected = 1;
    else begin
      // The device's bytes go to memory without allocating
      write_memory(s, t.dev, sb.memory_of(t.line));
      t.dev.applied = 1;
    end
    try_perform(s, t, cyc);
  endfunction

  function void on_read_done(kl_sb_slice s, kl_sb_trk t, bit err, longint cyc);
    int index;
    if (!t.dev.write) begin
      t.dev.known = !sb.unknown.exists(t.line);
      t.dev.value = sb.memory_of(t.line);
      t.dev.beat_err = err ? 2'b11 : 2'b00;
      if (err) t.dev.mem_error = 1;
      t.dev.applied = 1;
    end else if (!err && !(t.dev.refetches != 0 && sb.stuck.exists(t.line))) begin
      fill_line(s, t, t.set * sb.num_ways + t.way, sb.memory_of(t.line));
    end else begin
      // The way returns to invalid and the device's bytes go to memory. A
      // re-run that finds an uncorrectable word again does the same.
      index = t.set * sb.num_ways + t.way;
      if (t.way >= 0 && s.dir_line[index] == t.line) begin
        s.dir_state[index] = int'(ST_INVALID);
        s.dir_cv[index] = 0;
        s.where.delete(t.line);
      end
      merge_failures++;
      write_memory(s, t.dev, sb.memory_of(t.line));
      t.dev.wait_write = 1;
      write_wait[key(s.id, t.line)] = t.dev;
      t.dev.applied = 1;
    end
    try_perform(s, t, cyc);
  endfunction

  // Allocated line: the device's bytes over the old value, dirty in the array
  function void fill_line(kl_sb_slice s, kl_sb_trk t, int index, bit [511:0] old);
    bit [511:0] value;
    value = merge(old, t.dev.data, t.dev.strb);
    poison.delete(t.line);
    sb.poisoned.delete(t.line);
    sb.latest[t.line] = value;
    sb.array_data[t.line] = value;
    sb.unknown.delete(t.line);
    s.dir_state[index] = int'(ST_VALID);
    s.dir_dirty[index] = 1;
    s.dir_excl[index] = 0;
    s.dir_cv[index] = 0;
    t.dev.applied = 1;
  endfunction

  function void write_memory(kl_sb_slice s, kl_dev_op op, bit [511:0] old);
    bit [511:0] value;
    value = merge(old, op.data, op.strb);
    sb.latest[op.line] = value;
    sb.unknown.delete(op.line);
    sb.evb_data[op.line] = value;
    s.evb_owed[op.line] = s.evb_owed.exists(op.line) ? s.evb_owed[op.line] + 1 : 1;
    strb_owed[key(s.id, op.line)] = op.strb;
  endfunction

  // Apply a hit once no core holds an old copy, and mark the operation
  // performed when its tracker has nothing left to wait for
  function void try_perform(kl_sb_slice s, kl_sb_trk t, longint cyc);
    kl_dev_op op;
    int index;
    op = t.dev;
    if (op == null || op.performed) return;
    if (!t.snoops_done()) return;
    if (t.mbw_due && t.kind == int'(RES_NOALLOC_MISS) && op.write) return;
    if (op.refetch_due) return;
    if (!op.applied && t.kind == int'(RES_HIT)) begin
      index = t.set * sb.num_ways + t.way;
      // Memory holds a good copy of a clean line, so a merge that finds an
      // uncorrectable word fetches the line again instead of poisoning it
      if (op.write && !op.full() && sb.poisoned.exists(t.line) && !s.dir_dirty[index] &&
          !t.snp_dirty) begin
        op.refetch_due = 1;
        sb.note($sformatf("%0d: %s expects the line fetched again", cyc, op.describe()));
        return;
      end
      if (op.write) apply_write_hit(s, t, index);
      else begin
        op.known = !sb.unknown.exists(t.line);
        op.value = sb.value_of(t.line);
        op.beat_err = sb.poisoned.exists(t.line) ? 2'b11 : 2'b00;
        if (t.snp_todo != 0) begin
          if (t.snp_dirty) s.dir_dirty[index] = 1;
          s.dir_excl[index] = 0;
          s.dir_cv[index]   = (s.dir_cv[index] & ~t.snp_todo) | t.snp_shared;
        end
        op.applied = 1;
      end
    end
    if (!op.applied || (t.rd_expected && !t.rd_done) || op.wait_write) return;
    op.performed = 1;
    op.perform_cyc = cyc;
    ops_performed++;
    in_flight--;
    perform_latency += cyc - op.adm_cyc;
    sb.note($sformatf("%0d: %s performed", cyc, op.describe()));
  endfunction

  // A word that was uncorrectable stays poisoned unless fully overwritten
  function void apply_write_hit(kl_sb_slice s, kl_sb_trk t, int index);
    bit [511:0] value;
    kl_dev_op op;
    op = t.dev;
    value = merge(sb.value_of(t.line), op.data, op.strb);
    if (sb.poisoned.exists(t.line)) begin
      if (!poison.exists(t.line)) poison[t.line] = 8'hFF;
      for (int w = 0; w < 8; w++) begin
        if (poison[t.line][w] && op.strb[w*8+:8] == 8'hFF) poison[t.line][w] = 1'b0;
        else if (poison[t.line][w]) poisoned_words++;
      end
      if (poison[t.line] == 0) begin
        poison.delete(t.line);
        sb.poisoned.delete(t.line);
      end
    end
    sb.latest[t.line] = value;
    sb.array_data[t.line] = value;
    sb.unknown.delete(t.line);
    s.dir_dirty[index] = 1;
    s.dir_excl[index] = 0;
    s.dir_cv[index] = 0;
    op.applied = 1;
  endfunction

  function void on_retire(kl_sb_slice s, kl_sb_trk t, longint cyc);
    if (t.dev.refetch_due)
      fail($sformatf("slice %0d tracker %0d retired without fetching clean line %h again for %s",
                     s.id, t.index, t.line, t.dev.describe()));
    else if (!t.dev.performed && !t.dev.wait_write)
      fail($sformatf("slice %0d tracker %0d retired before %s was performed", s.id, t.index,
                     t.dev.describe()));
  endfunction

  // Memory side

  // Strobes a check of a memory write may use, and the device's strobes
  function bit [63:0] on_mem_write(int slice, int id, longint line, bit [63:0] strb,
                                   bit [511:0] data);
    bit [63:0] checked;
    checked = strb;
    if (strb_owed.exists(key(slice, line))) begin
      if (strb != strb_owed[key(slice, line)])
        fail($sformatf("slice %0d writes device line %h with strobes %h, expected %h", slice, line,
                       strb, strb_owed[key(slice, line)]));
      strb_owed.delete(key(slice, line));
    end
    if (write_wait.exists(key(slice, line))) begin
      write_sent[key(slice, id)] = write_wait[key(slice, line)];
      write_wait.delete(key(slice, line));
    end

    // A poisoned word leaves unchanged, so its bytes are learned here
    if (evb_poison.exists(line)) begin
      for (int w = 0; w < 8; w++) begin
        if (evb_poison[line][w]) begin
          checked[w*8+:8] = 8'h00;
          sb.latest[line][w*64+:64] = data[w*64+:64];
          if (sb.evb_data.exists(line)) sb.evb_data[line][w*64+:64] = data[w*64+:64];
        end
      end
      evb_poison.delete(line);
    end
    return checked;
  endfunction

  function void on_mem_write_resp(int slice, int id, bit err, longint cyc);
    kl_dev_op op;
    if (!write_sent.exists(key(slice, id))) return;
    op = write_sent[key(slice, id)];
    write_sent.delete(key(slice, id));
    op.wait_write = 0;
    op.mem_error = err;
    if (!op.performed) begin
      op.performed = 1;
      op.perform_cyc = cyc;
      ops_performed++;
      in_flight--;
      perform_latency += cyc - op.adm_cyc;
    end
  endfunction

  // Poison bookkeeping

  function void mark_ue(longint line, int word);
    if (!poison.exists(line)) poison[line] = 0;
    poison[line][word] = 1'b1;
    sb.poisoned[line] = 1;
  endfunction

  function void on_victim(longint line, bit dirty);
    if (poison.exists(line) && dirty) evb_poison[line] = poison[line];
    poison.delete(line);
  endfunction

  // A whole line written into the array carries fresh codes
  function void clear_poison(longint line);
    poison.delete(line);
  endfunction

  function void final_check();
    foreach (wr_q[id])
    for (int b = 0; b < wr_q[id].size(); b++) fail($sformatf("%s never got BRESP", wr_q[id][b].describe()));
    foreach (rd_q[id])
    for (int b = 0; b < rd_q[id].size(); b++)
    fail($sformatf("%s got %0d of %0d beats", rd_q[id][b].describe(), rd_q[id][b].next_beat,
                   rd_q[id][b].len + 1));
    foreach (write_wait[k]) fail($sformatf("device bytes of line %h never written to memory", k));
    if (ops_admitted != 0 || bresps_checked != 0 || rbeats_checked != 0)
      $display(
          "[SB] stash: %0d line operations, %0d BRESP and %0d R beats checked, %0d failed merge reads, at most %0d operations of %0d IDs in %0d slices at once, %0d writes and %0d reads admitted beside another of their line, %0d read results swapped",
          ops_admitted, bresps_checked, rbeats_checked, merge_failures, max_in_flight,
          max_ids_in_flight, max_slices_in_flight, shared_line_writes, shared_line_reads,
          read_swaps);
  endfunction
endclass

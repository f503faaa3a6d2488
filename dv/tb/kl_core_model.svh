// MESI core model

class kl_core_cfg;
  int cls = 0;

  // Random schedule from the core's sequence
  bit random_on = 0;
  int max_outstanding = 8;

  // Drop a clean line silently once its read is acknowledged
  bit drop_after_read = 0;

  // Store into a line as soon as write permission arrives
  bit store_on_grant = 0;

  // Write a stored line back at once
  bit writeback_on_store = 0;

  // Credits this core grants the block
  int credits_snp = 4;
  int credits_drsp = 4;
  int credits_ddat = 8;

  // Share in percent of snoops whose answer is held back, and the longest hold
  int snoop_delay_pct = 0;
  int snoop_delay_max = 0;

  // Cycles to hold the answer to a snoop of one line, set by directed tests
  int snoop_hold[longint];

  // AT_DATA after AT_GO: share in percent sent late and the longest delay,
  // cycles added to every AT_DATA, and cycles added for one line
  int at_delay_pct = 50;
  int at_delay_max = 8;
  int at_hold = 0;
  int at_hold_line[longint];
endclass

// AT_DATA waiting for its cycle
class kl_core_at_data;
  longint due;
  int slice;
  int trk;
  bit [MSG_DATA_W-1:0] payload;
  bit injected;
  int beat;
endclass

// A snoop answer held back until its cycle comes
class kl_core_snoop_answer;
  longint due;
  longint line;
  kl_ursp_msg_t rsp;
  bit send_data;
  bit [LINE_BITS-1:0] line_data;
endclass

// One request from issue to completion
class kl_core_req;
  int op;
  int rid;
  int cls;
  longint line;
  longint sent_cyc;
  bit sent;
  bit have_beat0;
  bit err0;
  bit [MSG_DATA_W-1:0] beat0;

  // Atomic: its operation, AT_GO taken, AT_DATA sent, DATA_AT taken
  kl_at_op_t at;
  bit at_use_copy;
  bit at_go;
  longint at_go_cyc;
  bit at_sent;
  bit at_answered;
  bit at_err;
  bit [63:0] at_old;
endclass

class kl_core_model;
  int id;
  virtual kl_core_if vif;
  kl_scoreboard sb;
  kl_stats stats;
  kl_core_cfg cfg;
  kl_core_seq seq;
  kl_delay_seq credit_seq;
  kl_delay_seq snoop_seq;
  kl_delay_seq at_seq;
  longint cyc;
  int errors;
  bit verbose;

  // Credits held toward the block
  int req_credits;
  int ursp_credits;
  int udat_credits;

  // Credits owed to the block, as the cycle each one falls due
  longint snp_due[$];
  longint drsp_due[$];
  longint ddat_due[$];

  // Private cache
  kl_line_state_e state[longint];
  bit [LINE_BITS-1:0] data[longint];

  // Write-back buffer
  bit [LINE_BITS-1:0] wb_data[longint];
  bit wb_given[longint];

  // Requests in flight
  kl_core_req by_rid[int];
  bit line_busy[longint];
  int free_rids[$];
  kl_core_req directed_q[$];
  kl_core_req req_q[$];

  // Outgoing responses and data
  kl_ursp_msg_t ursp_q[$];
  kl_udat_msg_t udat_q[$];
  kl_core_req udat_req_q[$];
  bit udat_injected_q[$];
  bit [LINE_BITS-1:0] udat_line_q[$];
  longint ursp_addr_q[$];
  longint udat_addr_q[$];

  // Lines whose snoop response or snoop data has not left yet
  int snoop_pending[longint];

  // Snoop answers waiting for their drawn delay, and the lines whose
  // delayed answer has not left yet
  kl_core_snoop_answer held_answers[$];
  bit delayed_lines[longint];

  // AT_DATA beats waiting for their cycle, and the last value of each line
  // the core has seen, from which CAS compares are drawn
  kl_core_at_data at_waiting[$];
  kl_core_req at_req_waiting[$];
  bit [LINE_BITS-1:0] seen[longint];
  bit [63:0] last_at_old[longint];
  bit last_at_err[longint];

  // Slice and tracker of the last AT_GO of each line, for tests
  int at_go_slice[longint];
  int at_go_trk[longint];

  // Cycles left before the next random item
  int gap_left;

  // Flits driven for the coming edge
  bit out_req_valid;
  kl_core_req out_req;
  bit out_ursp_valid;
  kl_ursp_msg_t out_ursp;
  bit out_udat_valid;
  kl_udat_msg_t out_udat;
  kl_core_req out_udat_req;
  bit out_udat_injected;
  bit [LINE_BITS-1:0] out_udat_line;
  longint out_ursp_addr;
  longint out_udat_addr;
  bit out_snp_credit;
  bit out_drsp_credit;
  bit out_ddat_credit;

  // Counters and cover points
  longint covered[string];
  longint reqs_sent;
  longint reads_done;
  longint snoops_seen;
  longint stores_done;
  longint data_errors;
  longint comps;
  longint atomics_done;
  longint atomic_errors;
  longint at_data_sent;
  longint upgrade_snoops;
  longint snoops_delayed;
  longint first_req_credit_cyc;
  longint first_req_cyc;
  longint last_activity;

  function new(int id, virtual kl_core_if vif, kl_scoreboard sb, kl_stats stats, kl_addr_map amap);
    this.id = id;
    this.vif = vif;
    this.sb = sb;
    this.stats = stats;
    cfg = new();
    seq = new(amap);
    credit_seq = new();
    snoop_seq = new();
    at_seq = new();
    errors = 0;
    verbose = 0;
    reset();
  endfunction

  // Put the model in its reset state
  function void reset();
    req_credits  = 0;
    ursp_credits = 0;
    udat_credits = 0;
    snp_due.delete();
    drsp_due.delete();
    ddat_due.delete();
    state.delete();
    data.delete();
    wb_data.delete();
    wb_given.delete();
    by_rid.delete();
    line_busy.delete();
    free_rids.delete();
    for (int r = 0; r < 32; r++) free_rids.push_back(r);
    directed_q.delete();
    req_q.delete();
    ursp_q.delete();
    udat_q.delete();
    udat_req_q.delete();
    udat_injected_q.delete();
    udat_line_q.delete();
    ursp_addr_q.delete();
    udat_addr_q.delete();
    snoop_pending.delete();
    held_answers.delete();
    delayed_lines.delete();
    at_waiting.delete();
    at_req_waiting.delete();
    seen.delete();
    last_at_old.delete();
    last_at_err.delete();
    at_go_slice.delete();
    at_go_trk.delete();
    gap_left = 0;
    out_req_valid = 0;
    out_ursp_valid = 0;
    out_udat_valid = 0;
    out_snp_credit = 0;
    out_drsp_credit = 0;
    out_ddat_credit = 0;
    covered.delete();
    reqs_sent = 0;
    reads_done = 0;
    snoops_seen = 0;
    stores_done = 0;
    data_errors = 0;
    comps = 0;
    atomics_done = 0;
    atomic_errors = 0;
    at_data_sent = 0;
    upgrade_snoops = 0;
    snoops_delayed = 0;
    first_req_credit_cyc = -1;
    first_req_cyc = -1;
    last_activity = 0;
    cyc = 0;
    drive();
  endfunction

  // Grant the block its initial credits, given the cycle in which rst_n
  // rose. A pulse due in cycle n is sampled at edge n + 1, and the block
  // counts none before the third edge at which rst_n is sampled high.
  function void start(longint now);
    for (int i = 0; i < cfg.credits_snp; i++) snp_due.push_back(now + 2);
    for (int i = 0; i < cfg.credits_drsp; i++) drsp_due.push_back(now + 2);
    for (int i = 0; i < cfg.credits_ddat; i++) ddat_due.push_back(now + 2);
  endfunction

  function void set_scoreboard(kl_scoreboard sb);
    this.sb = sb;
  endfunction

  // Class of directed and random requests
  function void set_class(int cls);
    cfg.cls = cls;
    seq.cls_lo = cls;
    seq.cls_hi = cls;
  endfunction

  // Queue a directed request; it waits while the line is busy
  function void issue(int op, longint line, int cls = -1);
    kl_core_req r;
    if ((line >> MSG_LINE_W) != 0) fail($sformatf("line %h does not fit the line field", line));
    r = new();
    r.op = op;
    r.line = line;
    r.cls = (cls < 0) ? cfg.cls : cls;
    directed_q.push_back(r);
  endfunction

  function kl_line_state_e get_state(longint line);
    if (!state.exists(line)) return LINE_I;
    return state[line];
  endfunction

  function bit [LINE_BITS-1:0] get_data(longint line);
    return data[line];
  endfunction

  // Queue a directed atomic; it waits while the line is busy
  function void issue_atomic(longint line, int func, int size, int offset, bit [63:0] operand,
                             bit [63:0] compare = '0, int cls = -1);
    kl_core_req r;
    r = new();
    r.op = REQ_ATOMIC;
    r.line = line;
    r.cls = (cls < 0) ? cfg.cls : cls;
    r.at.func = func;
    r.at.size = size;
    r.at.offset = offset;
    r.at.operand = operand;
    r.at.compare = compare;
    r.at_use_copy = 0;
    directed_q.push_back(r);
  endfunction

  // Send an AT_DATA beat that no AT_GO asked this core for
  function void inject_at_data(int slice, int trk, kl_at_op_t op, int beat_number = 0);
    kl_core_at_data beat;
    beat = new();
    beat.beat = beat_number;
    beat.due = cyc;
    beat.slice = slice;
    beat.trk = trk;
    beat.payload = kl_pack_at(op);
    beat.injected = 1;
    at_waiting.push_back(beat);
    at_req_waiting.push_back(null);
  endfunction

  // Old value and error flag of the last DATA_AT of a line
  function bit last_atomic(longint line, output bit [63:0] old_value, output bit err);
    old_value = '0;
    err = 0;
    if (!last_at_old.exists(line)) return 0;
    old_value = last_at_old[line];
    err = last_at_err[line];
    return 1;
  endfunction

  // Drop a clean line without telling the block
  function void drop(longint line);
    kl_line_state_e st;
    st = get_state(line);
    if (st == LINE_M) fail($sformatf("test asked to drop dirty line %h", line));
    else if (!line_busy.exists(line)) begin
      state.delete(line);
      data.delete(line);
    end
  endfunction

  // Requests holding a request ID, queued or sent. The ID pool allows 32.
  function int outstanding();
    return by_rid.size();
  endfunction

  function bit idle();
    return by_rid.size() == 0 && req_q.size() == 0 && directed_q.size() == 0 &&
        wb_data.size() == 0 && ursp_q.size() == 0 && udat_q.size() == 0 &&
        held_answers.size() == 0 && at_waiting.size() == 0 && !out_req_valid &&
        !out_ursp_valid && !out_udat_valid;
  endfunction

  function void fail(string msg);
    errors++;
    $error("[CORE%0d] cycle %0d: %s", id, cyc, msg);
  endfunction

  function void count(string name);
    covered[name]++;
  endfunction

  // Pre-edge sample and decision for the edge that closes cycle now
  function void sample (longint now);
    cyc = now;
    report_sent();
    take_credits();
    if (vif.snp_valid === 1'b1) take_snoop(kl_unpack_snp(vif.snp_flit));
    if (vif.drsp_valid === 1'b1) take_drsp(kl_unpack_drsp(vif.drsp_flit));
    if (vif.ddat_valid === 1'b1) take_ddat(kl_unpack_ddat(vif.ddat_flit));
    release_answers();
    release_at_data();
    if (cfg.random_on) random_request();
    pick_directed();
    choose_outputs();
  endfunction

  // Report the flits that the block takes at this edge, answers first
  function void report_sent();
    if (out_ursp_valid) begin
      last_activity = cyc;
      if (out_ursp.op == URSP_COMP_ACK) sb.core_comp_ack(id, cyc, out_ursp.slice, out_ursp.trk);
      else begin
        sb.core_snoop_resp(id, cyc, out_ursp.slice, out_ursp.trk, out_ursp.shared, out_ursp.data);
        snoop_done(out_ursp_addr);
      end
    end
    if (out_udat_valid && out_udat.kind == UDAT_KIND_AT) begin
      last_activity = cyc;
      at_data_sent++;
      sb.core_at_data(id, cyc, out_udat.slice, out_udat.trk, kl_unpack_at(out_udat.data),
                      out_udat_injected, out_udat.beat);
      if (out_udat_req != null) begin
        if (sb.core_limit > 0 && cyc - out_udat_req.at_go_cyc > sb.core_limit)
          fail($sformatf("AT_DATA of line %h left %0d cycles after its AT_GO, past the core limit of %0d",
                         out_udat_req.line, cyc - out_udat_req.at_go_cyc, sb.core_limit));
        out_udat_req.at_sent = 1;
        if (out_udat_req.at_answered) finish_atomic(out_udat_req);
      end
    end else if (out_udat_valid) begin
      last_activity = cyc;
      if (out_udat.beat == 1) begin
        sb.core_data_up(id, cyc, out_udat.slice, out_udat.trk, out_udat_line);
        if (out_udat_addr >= 0) snoop_done(out_udat_addr);
      end
    end
    if (out_req_valid) begin
      if (first_req_cyc < 0) first_req_cyc = cyc;
      out_req.sent = 1;
      out_req.sent_cyc = cyc;
      reqs_sent++;
      count(kl_req_name(out_req.op));
      last_activity = cyc;
      if (verbose)
        $display(
            "[CORE%0d] %0d: %s line %h rid %0d",
            id,
            cyc,
            kl_req_name(
                out_req.op
            ),
            out_req.line,
            out_req.rid
        );
      sb.core_req(id, cyc, out_req.op, out_req.rid, out_req.cls, out_req.line);
      if (out_req.op == REQ_EVICT) release_req(out_req);
    end
  endfunction

  function void snoop_done(longint line);
    if (!snoop_pending.exists(line)) return;
    snoop_pending[line]--;
    if (snoop_pending[line] <= 0) begin
      snoop_pending.delete(line);
      delayed_lines.delete(line);
    end
  endfunction

  function void take_credits();
    if (vif.req_credit === 1'b1) begin
      if (first_req_credit_cyc < 0) first_req_credit_cyc = cyc;
      req_credits++;
    end
    if (vif.ursp_credit === 1'b1) ursp_credits++;
    if (vif.udat_credit === 1'b1) udat_credits++;
  endfunction

  // Free a flit buffer, after a drawn delay when backpressure is on
  function longint credit_due();
    string problem;
    int delay;
    delay = credit_seq.next(problem);
    if (problem != "") fail(problem);
    return cyc + delay;
  endfunction

  function void release_req(kl_core_req r);
    by_rid.delete(r.rid);
    free_rids.push_back(r.rid);
    if (line_busy.exists(r.line)) line_busy.delete(r.line);
  endfunction

  // Answer a snoop from the cache or the write-back buffer
  function void take_snoop(kl_snp_msg_t m);
    kl_ursp_msg_t rsp;
    kl_line_state_e st;
    bit [LINE_BITS-1:0] line_data;
    bit send_data;
    snoops_seen++;
    last_activity = cyc;
    snp_due.push_back(credit_due());
    sb.core_snoop(id, cyc, m.op, m.slice, m.trk, m.line);
    st = get_state(m.line);
    send_data = 0;
    foreach (by_rid[r]) begin
      if (by_rid[r].line == m.line && by_rid[r].op == REQ_ATOMIC) begin
        count("snoop meets own ATOMIC");
      end else if (by_rid[r].line == m.line && by_rid[r].op == REQ_UPGRADE) begin
        upgrade_snoops++;
        count("snoop meets own UPGRADE");
      end else if (by_rid[r].line == m.line &&
                   (by_rid[r].op == REQ_RD_SHARED || by_rid[r].op == REQ_RD_UNIQUE)) begin
        count("snoop meets own read");
      end
    end
    if (wb_data.exists(m.line)) count("snoop meets write-back buffer");
    else count({kl_snp_name(m.op), " in ", st.name().substr(5, 5)});
    rsp.op = URSP_SNP_RESP;
    rsp.slice = m.slice;
    rsp.trk = m.trk;
    rsp.shared = 0;

    if (wb_data.exists(m.line)) begin
      if (!wb_given[m.line]) begin
        send_data = 1;
        line_data = wb_data[m.line];
        wb_given[m.line] = 1;
      end
    end else begin
      case (st)
        LINE_M: begin
          send_data = 1;
          line_data = data[m.line];
        end
        default: ;
      endcase
      if (m.op == SNP_SHARED && st != LINE_I) begin
        state[m.line] = LINE_S;
        rsp.shared = 1;
      end else if (st != LINE_I) begin
        state.delete(m.line);
        data.delete(m.line);
      end
    end

    if (verbose)
      $display(
          "[CORE%0d] %0d: snoop %s line %h in %s, keep %0d data %0d",
          id,
          cyc,
          kl_snp_name(
              m.op
          ),
          m.line,
          st.name(),
          rsp.shared,
          send_data
      );
    rsp.data = send_data;
    snoop_pending[m.line] += send_data ? 2 : 1;
    hold_answer(m.line, rsp, send_data, line_data);
  endfunction

  // Queue a snoop answer at once or after a drawn delay. The line state has
  // already changed, so the core acts as a cache whose answer path is slow.
  function void hold_answer(longint line, kl_ursp_msg_t rsp, bit send_data,
                            bit [LINE_BITS-1:0] line_data);
    kl_core_snoop_answer answer;
    string problem;
    int delay;
    delay = 0;
    if (cfg.snoop_hold.exists(line)) delay = cfg.snoop_hold[line];
    else if (cfg.snoop_delay_pct > 0 && cfg.snoop_delay_max > 0) begin
      snoop_seq.delay_pct = cfg.snoop_delay_pct;
      snoop_seq.delay_max = cfg.snoop_delay_max;
      delay = snoop_seq.next(problem);
      if (problem != "") fail(problem);
    end
    if (delay == 0) begin
      send_answer(line, rsp, send_data, line_data);
      return;
    end
    snoops_delayed++;
    delayed_lines[line] = 1;
    answer = new();
    answer.due = cyc + delay;
    answer.line = line;
    answer.rsp = rsp;
    answer.send_data = send_data;
    answer.line_data = line_data;
    held_answers.push_back(answer);
  endfunction

  function void send_answer(longint line, kl_ursp_msg_t rsp, bit send_data,
                            bit [LINE_BITS-1:0] line_data);
    ursp_q.push_back(rsp);
    ursp_addr_q.push_back(line);
    if (send_data) queue_line_up(rsp.slice, rsp.trk, line_data, line);
  endfunction

  function bit held_line(longint line);
    return delayed_lines.exists(line);
  endfunction

  // Send the held answers whose delay has run out
  function void release_answers();
    int i;
    i = 0;
    while (i < held_answers.size()) begin
      if (held_answers[i].due <= cyc) begin
        send_answer(held_answers[i].line, held_answers[i].rsp, held_answers[i].send_data,
                    held_answers[i].line_data);
        held_answers.delete(i);
      end else i++;
    end
  endfunction

  function void queue_line_up(int slice, int trk, bit [LINE_BITS-1:0] line_data, longint addr);
    kl_udat_msg_t beat;
    beat.slice = slice;
    beat.trk   = trk;
    beat.kind  = UDAT_KIND_LINE;
    for (int b = 0; b < 2; b++) begin
      beat.beat = b;
      beat.data = line_data[b*MSG_DATA_W+:MSG_DATA_W];
      udat_q.push_back(beat);
      udat_req_q.push_back(null);
      udat_injected_q.push_back(0);
      udat_line_q.push_back(line_data);
      udat_addr_q.push_back(addr);
    end
  endfunction

  // Move AT_DATA beats whose cycle has come behind any line already queued,
  // so that they never split the two beats of a line
  function void release_at_data();
    int i;
    kl_udat_msg_t beat;
    i = 0;
    while (i < at_waiting.size()) begin
      if (at_waiting[i].due <= cyc) begin
        beat.beat = at_waiting[i].beat;
        beat.kind = UDAT_KIND_AT;
        beat.slice = at_waiting[i].slice;
        beat.trk = at_waiting[i].trk;
        beat.data = at_waiting[i].payload;
        udat_q.push_back(beat);
        udat_req_q.push_back(at_req_waiting[i]);
        udat_injected_q.push_back(at_waiting[i].injected);
        udat_line_q.push_back('0);
        udat_addr_q.push_back(-1);
        at_waiting.delete(i);
        at_req_waiting.delete(i);
      end else i++;
    end
  endfunction

  // AT_DATA for an atomic, after the drawn delay and any hold of the test
  function void schedule_at_data(kl_core_req r, int slice, int trk);
    kl_core_at_data beat;
    string problem;
    int delay;
    at_seq.delay_pct = cfg.at_delay_pct;
    at_seq.delay_max = cfg.at_delay_max;
    delay = at_seq.next(problem);
    if (problem != "") fail(problem);
    delay += cfg.at_hold;
    if (cfg.at_hold_line.exists(r.line)) delay += cfg.at_hold_line[r.line];

    // Draw the compare from the value this core saw last, when asked to
    if (r.at_use_copy && r.at.size <= 3 && r.at.offset < 64) begin
      bit [LINE_BITS-1:0] value;
      bit have;
      have = 1;
      if (state.exists(r.line)) value = data[r.line];
      else if (seen.exists(r.line)) value = seen[r.line];
      else have = 0;
      if (have) begin
        r.at.compare = '0;
        for (int b = 0; b < (1 << r.at.size) && r.at.offset + b < 64; b++)
          r.at.compare[b*8+:8] = value[(r.at.offset+b)*8+:8];
      end
    end
    beat = new();
    beat.due = cyc + delay;
    beat.slice = slice;
    beat.trk = trk;
    beat.payload = kl_pack_at(r.at);
    beat.injected = 0;
    beat.beat = 0;
    at_waiting.push_back(beat);
    at_req_waiting.push_back(r);
  endfunction

  // An atomic ends once its DATA_AT is in and its AT_DATA has left
  function void finish_atomic(kl_core_req r);
    atomics_done++;
    release_req(r);
  endfunction

  // Upgrade grants and write-back replies
  function void take_drsp(kl_drsp_msg_t m);
    kl_core_req   r;
    kl_ursp_msg_t ack;
    last_activity = cyc;
    drsp_due.push_back(credit_due());
    sb.core_rsp_down(id, cyc, m.op, m.rid, m.slice, m.trk);
    if (!by_rid.exists(m.rid) || !by_rid[m.rid].sent) begin
      fail($sformatf("response op %0d for request ID %0d that is not outstanding", m.op, m.rid));
      return;
    end
    r = by_rid[m.rid];
    case (m.op)
      DRSP_COMP: begin
        if (r.op != REQ_UPGRADE) begin
          fail($sformatf("COMP for %s line %h", kl_req_name(r.op), r.line));
          return;
        end
        if (get_state(r.line) != LINE_S) begin
          fail($sformatf("COMP for line %h whose copy was invalidated", r.line));
          return;
        end
        state[r.line] = LINE_E;
        comps++;
        count("COMP");
        if (cfg.store_on_grant) store(r.line);
        ack.op = URSP_COMP_ACK;
        ack.slice = m.slice;
        ack.trk = m.trk;
        ack.shared = 0;
        ack.data = 0;
        ursp_q.push_back(ack);
        ursp_addr_q.push_back(-1);
        release_req(r);
      end
      DRSP_AT_GO: begin
        if (r.op != REQ_ATOMIC) begin
          fail($sformatf("AT_GO for %s line %h", kl_req_name(r.op), r.line));
          return;
        end
        if (r.at_go) begin
          fail($sformatf("second AT_GO for request ID %0d", m.rid));
          return;
        end
        r.at_go = 1;
        r.at_go_cyc = cyc;
        at_go_slice[r.line] = m.slice;
        at_go_trk[r.line] = m.trk;
        count("AT_GO");
        schedule_at_data(r, m.slice, m.trk);
      end
      DRSP_WB_GO, DRSP_WB_STALE: begin
        if (r.op != REQ_WRITEBACK) begin
          fail($sformatf("write-back reply for %s line %h", kl_req_name(r.op), r.line));
          return;
        end
        count(kl_drsp_name(m.op));
        if (m.op == DRSP_WB_GO) queue_line_up(m.slice, m.trk, wb_data[r.line], -1);
        wb_data.delete(r.line);
        wb_given.delete(r.line);
        release_req(r);
      end
      default: fail($sformatf("unknown response op %0d", m.op));
    endcase
  endfunction

  // Read data; the second beat completes the line
  function void take_ddat(kl_ddat_msg_t m);
    kl_core_req r;
    kl_ursp_msg_t ack;
    bit [LINE_BITS-1:0] line_data;
    last_activity = cyc;
    ddat_due.push_back(credit_due());
    stats.beat(m.slice);
    if (!by_rid.exists(m.rid) || !by_rid[m.rid].sent) begin
      fail($sformatf("data beat %0d for request ID %0d that is not outstanding", m.beat, m.rid));
      return;
    end
    r = by_rid[m.rid];
    if (r.op == REQ_ATOMIC) begin
      take_data_at(r, m);
      return;
    end
    if (m.op == DDAT_DATA_AT) begin
      fail($sformatf("DATA_AT for %s line %h", kl_req_name(r.op), r.line));
      return;
    end
    if (r.op != REQ_RD_SHARED && r.op != REQ_RD_UNIQUE && r.op != REQ_UPGRADE) begin
      fail($sformatf("data for %s line %h", kl_req_name(r.op), r.line));
      return;
    end
    if (m.beat == 0) begin
      if (r.have_beat0) fail($sformatf("two first beats for request ID %0d", m.rid));
      stats.first_beat(id, m.slice, m.trk, cyc);
      r.have_beat0 = 1;
      r.err0 = m.err;
      r.beat0 = m.data;
      return;
    end
    if (!r.have_beat0) begin
      fail($sformatf("second beat without a first for request ID %0d", m.rid));
      return;
    end
    line_data = {m.data, r.beat0};
    if (m.err != r.err0) fail($sformatf("error flag differs between the beats of line %h", r.line));
    m.err = m.err | r.err0;
    if (m.err) data_errors++;
    if (m.err) count({kl_ddat_name(m.op), " for ", kl_req_name(r.op), " with error"});
    else count({kl_ddat_name(m.op), " for ", kl_req_name(r.op)});
    if (verbose)
      $display(
          "[CORE%0d] %0d: %s line %h rid %0d err %0d",
          id,
          cyc,
          kl_ddat_name(
              m.op
          ),
          r.line,
          m.rid,
          m.err
      );
    sb.core_data_down(id, cyc, m.op, m.err, m.rid, m.slice, m.trk, line_data);
    reads_done++;
    if (r.op != REQ_RD_SHARED && m.op != DDAT_DATA_E)
      fail($sformatf("DATA_S for %s line %h", kl_req_name(r.op), r.line));

    // Install, or stay in I on an error
    if (m.err) begin
      state.delete(r.line);
      data.delete(r.line);
    end else if (cfg.drop_after_read && r.op == REQ_RD_SHARED) begin
      state.delete(r.line);
      data.delete(r.line);
    end else begin
      state[r.line] = (m.op == DDAT_DATA_E) ? LINE_E : LINE_S;
      data[r.line]  = line_data;
      seen[r.line]  = line_data;
      if (cfg.store_on_grant && m.op == DDAT_DATA_E && r.op != REQ_RD_SHARED) store(r.line);
    end

    ack.op = URSP_COMP_ACK;
    ack.slice = m.slice;
    ack.trk = m.trk;
    ack.shared = 0;
    ack.data = 0;
    ursp_q.push_back(ack);
    ursp_addr_q.push_back(-1);
    release_req(r);
  endfunction

  // DATA_AT: two beats, no COMP_ACK, and the copy the core held is already
  // gone through the snoop of its own atomic
  function void take_data_at(kl_core_req r, kl_ddat_msg_t m);
    bit [LINE_BITS-1:0] line_data;
    if (m.op != DDAT_DATA_AT) begin
      fail($sformatf("%s for ATOMIC line %h", kl_ddat_name(m.op), r.line));
      return;
    end
    if (m.beat == 0) begin
      if (r.have_beat0) fail($sformatf("two first beats for request ID %0d", m.rid));
      stats.first_beat(id, m.slice, m.trk, cyc);
      r.have_beat0 = 1;
      r.err0 = m.err;
      r.beat0 = m.data;
      return;
    end
    if (!r.have_beat0) begin
      fail($sformatf("second beat without a first for request ID %0d", m.rid));
      return;
    end
    line_data = {m.data, r.beat0};
    if (m.err != r.err0) fail($sformatf("error flag differs between the beats of DATA_AT of line %h", r.line));
    m.err = m.err | r.err0;
    if (r.at_answered) fail($sformatf("second DATA_AT for request ID %0d", m.rid));
    r.at_answered = 1;
    r.at_err = m.err;
    r.at_old = line_data[63:0];
    if (m.err) atomic_errors++;
    count(m.err ? "DATA_AT with error" : "DATA_AT");
    if (verbose)
      $display("[CORE%0d] %0d: DATA_AT line %h rid %0d old %h err %0d", id, cyc, r.line, m.rid,
               r.at_old, m.err);
    sb.core_data_at(id, cyc, m.err, m.rid, m.slice, m.trk, line_data);
    if (state.exists(r.line))
      fail($sformatf("core still holds line %h in %s when its DATA_AT arrives", r.line,
                     state[r.line].name()));
    last_at_old[r.line] = r.at_old;
    last_at_err[r.line] = m.err;
    if (!m.err && kl_at_legal(r.at.func, r.at.size, r.at.offset)) begin
      kl_at_result_t result;
      bit [LINE_BITS-1:0] value;
      value = seen.exists(r.line) ? seen[r.line] : '0;
      for (int b = 0; b < (1 << r.at.size); b++) value[(r.at.offset+b)*8+:8] = r.at_old[b*8+:8];
      result = kl_at_apply(value, r.at.func, r.at.size, r.at.offset, r.at.operand, r.at.compare);
      seen[r.line] = kl_at_merge(value, r.at.size, r.at.offset, result.new_value);
    end
    if (r.at_sent) finish_atomic(r);
  endfunction

  // Store into a line held exclusively
  function void store(longint line);
    int word;
    bit [63:0] value;
    seq.next_store(word, value);
    data[line][word*64+:64] = value;
    state[line] = LINE_M;
    stores_done++;
    count("store");
    sb.core_store(id, cyc, line, data[line]);
    if (cfg.writeback_on_store) issue(REQ_WRITEBACK, line);
  endfunction

  // Act on the next item of the sequence by the state of its line
  function void random_request();
    kl_core_item item;
    kl_line_state_e st;
    string problem;
    int op;
    kl_core_req r;
    if (gap_left > 0) begin
      gap_left--;
      return;
    end
    if (outstanding() >= cfg.max_outstanding || free_rids.size() == 0) return;
    if (req_q.size() > 1 || directed_q.size() != 0) return;
    item = seq.next(problem);
    if (problem != "") fail(problem);
    gap_left = item.gap;
    if (line_busy.exists(item.line) || wb_data.exists(item.line) || snoop_pending.exists(item.line))
      return;
    st = get_state(item.line);

    // Store into a line held in E or M
    if (item.store && (st == LINE_E || st == LINE_M)) begin
      store(item.line);
      return;
    end

    case (st)
      LINE_I:  op = item.on_i;
      LINE_S:  op = item.on_s;
      LINE_E:  op = item.on_e;
      default: op = item.on_m;
    endcase
    if (op == ACT_KEEP) return;
    if (op == ACT_DROP) begin
      state.delete(item.line);
      data.delete(item.line);
      return;
    end
    r = new();
    r.op = op;
    r.line = item.line;
    r.cls = item.cls;
    r.at = item.at;
    r.at_use_copy = item.at_use_copy;
    launch(r);
  endfunction

  // Take the head of the directed queue once its line is free
  function void pick_directed();
    kl_core_req r;
    kl_line_state_e st;
    if (directed_q.size() == 0 || free_rids.size() == 0) return;
    r = directed_q[0];
    if (line_busy.exists(r.line) || wb_data.exists(r.line) || snoop_pending.exists(r.line)) return;
    void'(directed_q.pop_front());
    st = get_state(r.line);

    // Adjust an op that no longer fits the line state
    case (r.op)
      REQ_RD_SHARED, REQ_RD_UNIQUE:
      if (st != LINE_I) begin
        if (verbose)
          $display(
              "[CORE%0d] %0d: %s of line %h held in %s skipped",
              id,
              cyc,
              kl_req_name(
                  r.op
              ),
              r.line,
              st.name()
          );
        return;
      end
      REQ_UPGRADE:
      if (st == LINE_I) r.op = REQ_RD_UNIQUE;
      else if (st != LINE_S) return;
      REQ_WRITEBACK: if (st != LINE_M) return;
      REQ_EVICT: if (st != LINE_S && st != LINE_E) return;
      REQ_ATOMIC: ;
      default: ;
    endcase
    launch(r);
  endfunction

  // Queue a request; its state change happens when it is sent
  function void launch(kl_core_req r);
    r.rid = free_rids.pop_front();
    r.sent = 0;
    r.have_beat0 = 0;
    r.at_go = 0;
    r.at_sent = 0;
    r.at_answered = 0;
    by_rid[r.rid] = r;
    line_busy[r.line] = 1;
    req_q.push_back(r);
  endfunction

  // Check the line state as the request leaves and apply its change
  function bit commit(kl_core_req r);
    kl_line_state_e st;
    st = get_state(r.line);
    case (r.op)
      REQ_RD_SHARED, REQ_RD_UNIQUE: if (st == LINE_I) return 1;
      REQ_UPGRADE: begin
        if (st == LINE_S) return 1;
        if (st == LINE_I) begin
          r.op = REQ_RD_UNIQUE;
          return 1;
        end
      end
      REQ_WRITEBACK:
      if (st == LINE_M) begin
        wb_data[r.line]  = data[r.line];
        wb_given[r.line] = 0;
        state.delete(r.line);
        data.delete(r.line);
        return 1;
      end
      REQ_EVICT:
      if (st == LINE_E || st == LINE_S) begin
        state.delete(r.line);
        data.delete(r.line);
        return 1;
      end
      REQ_ATOMIC: return 1;
      default: ;
    endcase

    // A snoop or a store changed the line while the request waited
    if (verbose)
      $display(
          "[CORE%0d] %0d: %s of line %h dropped, line now %s",
          id,
          cyc,
          kl_req_name(
              r.op
          ),
          r.line,
          st.name()
      );
    count("request dropped before it left");
    release_req(r);
    return 0;
  endfunction

  function bit take_due(ref longint due[$]);
    foreach (due[i]) begin
      if (due[i] <= cyc) begin
        due.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // Decide the flits and credit pulses for the next cycle
  function void choose_outputs();
    out_req_valid  = 0;
    out_ursp_valid = 0;
    out_udat_valid = 0;
    while (req_q.size() != 0 && req_credits > 0 && !out_req_valid) begin
      // Keep an EVICT behind a delayed snoop answer of its line, as a
      // cache sends its snoop answer ahead of a later eviction
      if (req_q[0].op == REQ_EVICT && held_line(req_q[0].line)) break;
      out_req = req_q.pop_front();
      if (commit(out_req)) begin
        out_req_valid = 1;
        req_credits--;
      end
    end
    if (ursp_q.size() != 0 && ursp_credits > 0) begin
      out_ursp = ursp_q.pop_front();
      out_ursp_addr = ursp_addr_q.pop_front();
      out_ursp_valid = 1;
      ursp_credits--;
    end
    if (udat_q.size() != 0 && udat_credits > 0) begin
      out_udat = udat_q.pop_front();
      out_udat_req = udat_req_q.pop_front();
      out_udat_injected = udat_injected_q.pop_front();
      out_udat_line = udat_line_q.pop_front();
      out_udat_addr = udat_addr_q.pop_front();
      out_udat_valid = 1;
      udat_credits--;
    end
    out_snp_credit  = take_due(snp_due);
    out_drsp_credit = take_due(drsp_due);
    out_ddat_credit = take_due(ddat_due);
  endfunction

  // Drive the chosen values after the edge
  function void drive();
    kl_req_msg_t req;
    vif.req_valid = out_req_valid;
    if (out_req_valid) begin
      req.op = out_req.op;
      req.rid = out_req.rid;
      req.cls = out_req.cls;
      req.line = out_req.line;
      vif.req_flit = kl_pack_req(req);
    end else vif.req_flit = '0;
    vif.ursp_valid  = out_ursp_valid;
    vif.ursp_flit   = out_ursp_valid ? kl_pack_ursp(out_ursp) : '0;
    vif.udat_valid  = out_udat_valid;
    vif.udat_flit   = out_udat_valid ? kl_pack_udat(out_udat) : '0;
    vif.snp_credit  = out_snp_credit;
    vif.drsp_credit = out_drsp_credit;
    vif.ddat_credit = out_ddat_credit;
  endfunction
endclass

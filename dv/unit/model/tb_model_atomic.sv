// Reference model atomic cases

module tb_model_atomic;
  import kl_ref_pkg::*;

  // One slice of 64 sets, 8 ways, 4 cores
  localparam int SETS = 64;
  localparam int WAYS = 8;
  localparam int CORES = 4;

  typedef enum int {
    FAULT_NONE,
    FAULT_OLD_VALUE,
    FAULT_NO_ERROR,
    FAULT_SPARE_BITS,
    FAULT_EARLY_RETIRE,
    FAULT_NO_SNOOP,
    FAULT_LOST_UPDATE,
    FAULT_SECOND_AT_GO,
    FAULT_NO_REFETCH
  } fault_e;

  int failures;
  int checks;
  int rid;

  function void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("[MODEL] %s", what);
    end
  endfunction

  function longint line_of(int set, int tag);
    return (longint'(tag) << 6) | set;
  endfunction

  // The worked examples of the operation table
  task automatic examples();
    kl_at_result_t r;
    bit [511:0] value;
    value = '0;
    value[5*8+:8] = 8'h80;
    r = kl_at_apply(value, AT_SMAX, 0, 5, 64'h17F, 0);
    check(r.old_value == 64'h80 && r.new_value == 64'h7F && r.writes, "SMAX example");
    r = kl_at_apply(value, AT_UMAX, 0, 5, 64'h7F, 0);
    check(r.old_value == 64'h80 && r.new_value == 64'h80 && r.writes, "UMAX example");
    value[8'h3A*8+:16] = 16'h0001;
    r = kl_at_apply(value, AT_SMIN, 1, 8'h3A, 64'hFFFF, 0);
    check(r.old_value == 64'h1 && r.new_value == 64'hFFFF, "SMIN example");
    value[8'h10*8+:32] = 32'hFFFF_FFFE;
    r = kl_at_apply(value, AT_ADD, 2, 8'h10, 64'h3, 0);
    check(r.old_value == 64'hFFFF_FFFE && r.new_value == 64'h1, "ADD example");
    check(kl_at_merge(value, 2, 8'h10, r.new_value)[8'h14*8+:8] == value[8'h14*8+:8],
          "ADD example changes byte 0x14");
    value[8*8+:64] = 64'd5;
    r = kl_at_apply(value, AT_CAS, 3, 8, 64'd9, 64'd5);
    check(r.old_value == 5 && r.new_value == 9 && r.writes, "CAS match example");
    r = kl_at_apply(value, AT_CAS, 3, 8, 64'd9, 64'd4);
    check(r.old_value == 5 && !r.writes, "CAS mismatch example");
    r = kl_at_apply(value, 10, 3, 8, 64'd9, 64'd4);
    check(!r.valid_op, "func 10 accepted");
    r = kl_at_apply(value, AT_ADD, 2, 6, 64'd9, 64'd4);
    check(!r.valid_op, "4 bytes at offset 6 accepted");
    r = kl_at_apply(value, AT_SWAP, 0, 63, 64'hFFAB, 0);
    check(r.new_value == 64'hAB, "operand bits above the size kept");
  endtask

  // Regulator grant of a tracker's ask, as the grant probe shows it
  function automatic void grant(kl_scoreboard sb, longint cyc, int trk, int rd, int wr);
    int want_cls;
    int want_lines;
    void'(sb.mbw_grant(0, cyc, trk, 0, rd, wr, want_cls, want_lines));
  endfunction

  // Victim-line release of an allocating tracker, as the slice probe shows it
  function automatic void release_victim(kl_scoreboard sb, longint cyc, int trk);
    sb.probe_vic_gone(0, cyc, sb.slices[0].vic_gone_seen | (64'd1 << trk));
  endfunction

  // Retirement, with the release probe dropping in the next cycle
  function automatic void retire(kl_scoreboard sb, longint cyc, int trk);
    sb.probe_retire(0, cyc, trk);
    sb.probe_vic_gone(0, cyc + 1, sb.slices[0].vic_gone_seen & ~(64'd1 << trk));
  endfunction

  // Fill a line for core 1 and evict it, so that no core holds it
  function automatic int fill(kl_scoreboard sb, longint line, ref longint cyc);
    int set;
    int way;
    set = line & (SETS - 1);
    way = sb.slices[0].repl.pick_victim(set, 0, (1 << WAYS) - 1, sb.slices[0].valid_mask(set));
    rid = (rid + 1) % 32;
    sb.core_req(1, cyc, REQ_RD_SHARED, rid, 0, line);
    sb.probe_admit(0, cyc + 2, 1, OP_RD_SHARED, line, 0, 1, rid, 0);
    sb.probe_result(0, cyc + 5, 1, RES_MISS, way, 0, 0);
    release_victim(sb, cyc + 7, 1);
    grant(sb, cyc + 7, 1, 1, 0);
    sb.mem_read(0, cyc + 7, 1, line << 6);
    sb.mem_read_done(0, cyc + 20, 1, 0);
    sb.core_data_down(1, cyc + 22, DDAT_DATA_E, 0, rid, 0, 1, kl_mem_init(line));
    sb.core_comp_ack(1, cyc + 25, 0, 1);
    retire(sb, cyc + 26, 1);
    rid = (rid + 1) % 32;
    sb.core_req(1, cyc + 30, REQ_EVICT, rid, 0, line);
    sb.probe_admit(0, cyc + 32, 57, OP_EVICT, line, 0, 1, rid, 0);
    sb.probe_result(0, cyc + 35, 57, RES_HIT, way, 0, 0);
    sb.probe_retire(0, cyc + 36, 57);
    cyc += 40;
    return way;
  endfunction

  // An ADD of one to a line no core holds, as the block answers it
  function automatic void add_one(kl_scoreboard sb, int core, int trk, longint line, int way,
                                  bit [63:0] expect_old, fault_e fault, ref longint cyc);
    kl_at_op_t op;
    bit [511:0] answer;
    op.func = AT_ADD;
    op.size = 3;
    op.offset = 16;
    op.operand = 1;
    op.compare = 0;
    rid = (rid + 1) % 32;
    sb.core_req(core, cyc, REQ_ATOMIC, rid, 0, line);
    sb.probe_admit(0, cyc + 2, trk, OP_ATOMIC, line, 0, core, rid, 0);
    sb.core_rsp_down(core, cyc + 4, DRSP_AT_GO, rid, 0, trk);
    if (fault == FAULT_SECOND_AT_GO) sb.core_rsp_down(core, cyc + 5, DRSP_AT_GO, rid, 0, trk);
    sb.probe_result(0, cyc + 5, trk, RES_HIT, way, 0, 0);
    if (fault == FAULT_EARLY_RETIRE) begin
      sb.probe_retire(0, cyc + 6, trk);
      sb.core_at_data(core, cyc + 7, 0, trk, op, 0);
      cyc += 20;
      return;
    end
    sb.core_at_data(core, cyc + 6, 0, trk, op, 0);
    answer = '0;
    answer[63:0] = expect_old;
    if (fault == FAULT_OLD_VALUE) answer[63:0] = expect_old + 1;
    if (fault == FAULT_SPARE_BITS) answer[300] = 1'b1;
    sb.core_data_at(core, cyc + 20, 0, rid, 0, trk, answer);
    sb.probe_retire(0, cyc + 21, trk);
    cyc += 30;
  endfunction

  // Two cores add one to a line in turn, then a read sees the sum
  function automatic int run_add(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint line;
    int way;
    bit [511:0] value;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(1);
    cyc = 10;
    line = line_of(5, 'h40);
    way = fill(sb, line, cyc);
    value = kl_mem_init(line);
    add_one(sb, 0, 2, line, way, value[16*8+:64], fault, cyc);
    if (fault == FAULT_EARLY_RETIRE) return sb.error_count();
    add_one(sb, 2, 3, line, way,
            (fault == FAULT_LOST_UPDATE) ? value[16*8+:64] : value[16*8+:64] + 1, FAULT_NONE, cyc);
    value[16*8+:64] = value[16*8+:64] + 2;
    rid = (rid + 1) % 32;
    sb.core_req(3, cyc, REQ_RD_SHARED, rid, 0, line);
    sb.probe_admit(0, cyc + 2, 4, OP_RD_SHARED, line, 0, 3, rid, 0);
    sb.probe_result(0, cyc + 5, 4, RES_HIT, way, 0, 0);
    sb.core_data_down(3, cyc + 12, DDAT_DATA_E, 0, rid, 0, 4, value);
    sb.core_comp_ack(3, cyc + 15, 0, 4);
    sb.probe_retire(0, cyc + 16, 4);
    sb.final_check();
    return sb.error_count();
  endfunction

  // An atomic on a line core 1 holds: it must be snooped first
  function automatic int run_holder(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint line;
    int way;
    int set;
    kl_at_op_t op;
    bit [511:0] answer;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(1);
    cyc = 10;
    line = line_of(7, 'h41);
    set = 7;
    way = sb.slices[0].repl.pick_victim(set, 0, (1 << WAYS) - 1, sb.slices[0].valid_mask(set));
    rid = (rid + 1) % 32;
    sb.core_req(1, cyc, REQ_RD_SHARED, rid, 0, line);
    sb.probe_admit(0, cyc + 2, 1, OP_RD_SHARED, line, 0, 1, rid, 0);
    sb.probe_result(0, cyc + 5, 1, RES_MISS, way, 0, 0);
    release_victim(sb, cyc + 7, 1);
    grant(sb, cyc + 7, 1, 1, 0);
    sb.mem_read(0, cyc + 7, 1, line << 6);
    sb.mem_read_done(0, cyc + 20, 1, 0);
    sb.core_data_down(1, cyc + 22, DDAT_DATA_E, 0, rid, 0, 1, kl_mem_init(line));
    sb.core_comp_ack(1, cyc + 25, 0, 1);
    retire(sb, cyc + 26, 1);
    cyc += 40;

    op.func = AT_SWAP;
    op.size = 0;
    op.offset = 63;
    op.operand = 64'h5A;
    op.compare = 0;
    rid = (rid + 1) % 32;
    sb.core_req(0, cyc, REQ_ATOMIC, rid, 0, line);
    sb.probe_admit(0, cyc + 2, 2, OP_ATOMIC, line, 0, 0, rid, 0);
    sb.core_rsp_down(0, cyc + 4, DRSP_AT_GO, rid, 0, 2);
    sb.probe_result(0, cyc + 5, 2, RES_HIT, way, 0, 0);
    sb.core_at_data(0, cyc + 6, 0, 2, op, 0);
    if (fault != FAULT_NO_SNOOP) begin
      sb.core_snoop(1, cyc + 7, SNP_INV, 0, 2, line);
      sb.core_snoop_resp(1, cyc + 9, 0, 2, 0, 0);
    end
    answer = '0;
    answer[7:0] = kl_mem_init(line)[63*8+:8];
    sb.core_data_at(0, cyc + 20, 0, rid, 0, 2, answer);
    sb.probe_retire(0, cyc + 21, 2);
    sb.final_check();
    return sb.error_count();
  endfunction

  // An undefined func answered with and without the error flag
  function automatic int run_bad_func(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint line;
    int way;
    kl_at_op_t op;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(1);
    cyc = 10;
    line = line_of(9, 'h42);
    way = fill(sb, line, cyc);
    op.func = 13;
    op.size = 3;
    op.offset = 0;
    op.operand = 1;
    op.compare = 0;
    rid = (rid + 1) % 32;
    sb.core_req(0, cyc, REQ_ATOMIC, rid, 0, line);
    sb.probe_admit(0, cyc + 2, 2, OP_ATOMIC, line, 0, 0, rid, 0);
    sb.core_rsp_down(0, cyc + 4, DRSP_AT_GO, rid, 0, 2);
    sb.probe_result(0, cyc + 5, 2, RES_HIT, way, 0, 0);
    sb.core_at_data(0, cyc + 6, 0, 2, op, 0);
    sb.probe_retire(0, cyc + 8, 2);
    sb.core_data_at(0, cyc + 12, fault != FAULT_NO_ERROR, rid, 0, 2, '0);
    sb.final_check();
    return sb.error_count();
  endfunction

  // A clean line with an uncorrectable word: the atomic must fetch it again
  function automatic int run_refetch(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint line;
    int way;
    int set;
    kl_at_op_t op;
    bit [511:0] answer;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(1);
    cyc = 10;
    set = 11;
    line = line_of(set, 'h43);
    way = fill(sb, line, cyc);
    sb.poison_array_word(line, 2);
    op.func = AT_ADD;
    op.size = 3;
    op.offset = 16;
    op.operand = 5;
    op.compare = 0;
    rid = (rid + 1) % 32;
    sb.core_req(0, cyc, REQ_ATOMIC, rid, 0, line);
    sb.probe_admit(0, cyc + 2, 2, OP_ATOMIC, line, 0, 0, rid, 0);
    sb.core_rsp_down(0, cyc + 4, DRSP_AT_GO, rid, 0, 2);
    sb.probe_result(0, cyc + 5, 2, RES_HIT, way, 0, 0);
    sb.core_at_data(0, cyc + 6, 0, 2, op, 0);
    if (fault != FAULT_NO_REFETCH) begin
      sb.probe_admit(0, cyc + 20, 2, OP_ATOMIC, line, 0, 0, rid, 1);
      sb.probe_result(0, cyc + 23, 2, RES_MISS, way, 0, 0);
      release_victim(sb, cyc + 25, 2);
      grant(sb, cyc + 25, 2, 1, 0);
      sb.mem_read(0, cyc + 25, 2, line << 6);
      sb.mem_read_done(0, cyc + 40, 2, 0);
    end
    answer = '0;
    answer[63:0] = kl_mem_init(line)[16*8+:64];
    sb.core_data_at(0, cyc + 50, 0, rid, 0, 2, answer);
    retire(sb, cyc + 51, 2);
    sb.final_check();
    return sb.error_count();
  endfunction

  task automatic report(string flow, fault_e fault, int count);
    string fault_name;
    fault_name = fault.name();
    if (fault == FAULT_NONE) begin
      $display("[MODEL] %s flow: %0d errors", flow, count);
      check(count == 0, $sformatf("%s flow has %0d errors", flow, count));
    end else begin
      $display("[MODEL] %s flow, planted %s: %0d errors", flow, fault_name, count);
      check(count > 0, $sformatf("%s flow: fault %s not caught", flow, fault_name));
    end
  endtask

  initial begin
    failures = 0;
    checks = 0;
    rid = 0;
    examples();
    report("add", FAULT_NONE, run_add(FAULT_NONE));
    report("add", FAULT_OLD_VALUE, run_add(FAULT_OLD_VALUE));
    report("add", FAULT_SPARE_BITS, run_add(FAULT_SPARE_BITS));
    report("add", FAULT_EARLY_RETIRE, run_add(FAULT_EARLY_RETIRE));
    report("add", FAULT_LOST_UPDATE, run_add(FAULT_LOST_UPDATE));
    report("add", FAULT_SECOND_AT_GO, run_add(FAULT_SECOND_AT_GO));
    report("holder", FAULT_NONE, run_holder(FAULT_NONE));
    report("holder", FAULT_NO_SNOOP, run_holder(FAULT_NO_SNOOP));
    report("undefined func", FAULT_NONE, run_bad_func(FAULT_NONE));
    report("undefined func", FAULT_NO_ERROR, run_bad_func(FAULT_NO_ERROR));
    report("refetch", FAULT_NONE, run_refetch(FAULT_NONE));
    report("refetch", FAULT_NO_REFETCH, run_refetch(FAULT_NO_REFETCH));
    $display("[MODEL] %0d checks, %0d failed", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule

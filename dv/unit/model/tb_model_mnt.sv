// Reference model maintenance cases

module tb_model_mnt;
  import kl_ref_pkg::*;

  // One slice of 64 sets, 8 ways, 4 cores
  localparam int SETS = 64;
  localparam int WAYS = 8;
  localparam int CORES = 4;
  localparam int MNT_TRK = 60;

  // Operation and scope codes of REG_MNT_CTRL
  localparam int CLEAN = 1;
  localparam int INV = 2;
  localparam int CLEAN_INV = 3;
  localparam int SETWAY = 0;
  localparam int ALL = 1;
  localparam int RANGE = 2;

  typedef enum int {
    FAULT_NONE,
    FAULT_DONE_EARLY,
    FAULT_WRONG_SNOOP,
    FAULT_NO_WRITE,
    FAULT_STALE_WRITE,
    FAULT_EVB_EARLY,
    FAULT_INV_WRITES,
    FAULT_INV_KEEPS,
    FAULT_UNREACHED,
    FAULT_OWNED_WAY,
    FAULT_DONE_ACTIVE,
    FAULT_PROBE_HELD,
    FAULT_PROBE_OWNED
  } fault_e;

  int failures;
  int checks;
  int rid;
  int trk;

  function void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("[MODEL] %s", what);
    end
  endfunction

  function bit [511:0] pattern(int seed);
    bit [511:0] data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = 32'h5A5A_0000 + seed * 64 + word;
    return data;
  endfunction

  function longint line_of(int set, int tag);
    return (longint'(tag) << 6) | set;
  endfunction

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
  function automatic void retire_trk(kl_scoreboard sb, longint cyc, int trk);
    sb.probe_retire(0, cyc, trk);
    sb.probe_vic_gone(0, cyc + 1, sb.slices[0].vic_gone_seen & ~(64'd1 << trk));
  endfunction

  // Miss into the way the model picks, returned
  function automatic int fill(kl_scoreboard sb, int core, int op, longint line, ref longint cyc,
                              input bit retire = 1);
    int set;
    int way;
    int valid;
    longint victim;
    bit dirty;
    bit victim_out;
    set = line & (SETS - 1);
    valid = sb.slices[0].valid_mask(set);
    way = sb.slices[0].repl.pick_victim(set, 0, ((1 << WAYS) - 1) & ~sb.slices[0].owned_ways(set),
                                        valid);
    rid = (rid + 1) % 32;
    trk = (trk + 1) % 48;
    sb.core_req(core, cyc, op, rid, 0, line);
    sb.probe_admit(0, cyc + 2, trk, op, line, 0, core, rid, 0);
    victim = sb.slices[0].dir_line[set*WAYS+way];
    dirty = valid[way] && sb.slices[0].dir_dirty[set*WAYS+way];
    victim_out = dirty || (valid[way] && sb.slices[0].dir_excl[set*WAYS+way] &&
                           sb.slices[0].dir_cv[set*WAYS+way] != 0);
    sb.probe_result(0, cyc + 5, trk, RES_MISS, way, valid[way], victim);
    release_victim(sb, cyc + 6, trk);
    if (dirty) sb.mem_write(0, cyc + 6, trk, victim << 6, sb.value_of(victim), '1);
    grant(sb, cyc + 7, trk, 1, victim_out);
    sb.mem_read(0, cyc + 7, trk, line << 6);
    sb.mem_read_done(0, cyc + 20, trk, 0);
    sb.core_data_down(core, cyc + 22, DDAT_DATA_E, 0, rid, 0, trk, kl_mem_init(line));
    sb.core_comp_ack(core, cyc + 25, 0, trk);
    if (retire) retire_trk(sb, cyc + 26, trk);
    cyc += 40;
    return way;
  endfunction

  // Write a line held M back into the array
  function automatic void write_back(kl_scoreboard sb, int core, longint line, int way,
                                     bit [511:0] data, ref longint cyc);
    rid = (rid + 1) % 32;
    sb.core_req(core, cyc, REQ_WRITEBACK, rid, 0, line);
    sb.probe_admit(0, cyc + 2, 56, OP_WRITEBACK, line, 0, core, rid, 0);
    sb.probe_result(0, cyc + 5, 56, RES_HIT, way, 0, 0);
    sb.core_rsp_down(core, cyc + 7, DRSP_WB_GO, rid, 0, 56);
    sb.core_data_up(core, cyc + 10, 0, 56, data);
    sb.probe_retire(0, cyc + 12, 56);
    cyc += 20;
  endfunction

  // A clean line given up by its only holder
  function automatic void evict(kl_scoreboard sb, int core, longint line, int way, ref longint cyc);
    rid = (rid + 1) % 32;
    sb.core_req(core, cyc, REQ_EVICT, rid, 0, line);
    sb.probe_admit(0, cyc + 2, 57, OP_EVICT, line, 0, core, rid, 0);
    sb.probe_result(0, cyc + 5, 57, RES_HIT, way, 0, 0);
    sb.probe_retire(0, cyc + 6, 57);
    cyc += 10;
  endfunction

  // Set/way lookup that finds its way at once
  function automatic void sw_lookup(kl_scoreboard sb, int op, int set, int way, ref longint cyc);
    sb.probe_admit(0, cyc, MNT_TRK, op, longint'(set), 0, 0, 0, 0);
    sb.probe_result(0, cyc + 3, MNT_TRK, RES_HIT, way, 0, 0);
    cyc += 5;
  endfunction

  // Clean of a line held M, a line dirty in the array, then done
  function automatic int run_clean(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint held;
    longint dirty;
    bit [511:0] held_value;
    bit [511:0] dirty_value;
    int held_way;
    int dirty_way;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(fault != FAULT_NONE);
    cyc = 10;
    held = line_of(1, 1);
    dirty = line_of(1, 2);
    held_value = pattern(1);
    dirty_value = pattern(2);
    held_way = fill(sb, 0, REQ_RD_UNIQUE, held, cyc);
    sb.core_store(0, cyc, held, held_value);
    dirty_way = fill(sb, 1, REQ_RD_UNIQUE, dirty, cyc);
    sb.core_store(1, cyc, dirty, dirty_value);
    write_back(sb, 1, dirty, dirty_way, dirty_value, cyc);

    // All-lines clean: the M holder is snooped shared and both lines written
    sb.mnt_begin(CLEAN, ALL, 0, 0, 0, 0, 0, cyc);
    sw_lookup(sb, OP_SW_CLEAN, 1, held_way, cyc);
    sb.core_snoop(0, cyc, (fault == FAULT_WRONG_SNOOP) ? SNP_INV : SNP_SHARED, 0, MNT_TRK, held);
    sb.core_snoop_resp(0, cyc + 3, 0, MNT_TRK, 1, 1);
    sb.core_data_up(0, cyc + 5, 0, MNT_TRK, held_value);
    if (fault != FAULT_NO_WRITE)
      sb.mem_write(0, cyc + 8, 0, held << 6, (fault == FAULT_STALE_WRITE) ? kl_mem_init(held) :
                   held_value, '1);
    sb.probe_retire(0, cyc + 9, MNT_TRK);
    cyc += 12;
    sw_lookup(sb, OP_SW_CLEAN, 1, dirty_way, cyc);
    sb.mem_write(0, cyc + 2, 1, dirty << 6, dirty_value, '1);
    sb.probe_retire(0, cyc + 3, MNT_TRK);
    cyc += 5;
    for (int way = 0; way < WAYS; way++) begin
      if (way == held_way || way == dirty_way) continue;
      sw_lookup(sb, OP_SW_CLEAN, 1, way, cyc);
      sb.probe_retire(0, cyc, MNT_TRK);
      cyc += 2;
    end
    if (fault == FAULT_DONE_EARLY) sb.mnt_done(cyc);
    if (fault != FAULT_NO_WRITE) sb.mem_write_resp(0, cyc + 50, 0, 0);
    sb.mem_write_resp(0, cyc + 51, 1, 0);
    if (fault != FAULT_DONE_EARLY) sb.mnt_done(cyc + 53);
    cyc += 60;

    // The lines stay valid and clean, the holder keeps S
    if (fault == FAULT_NONE) begin
      check(sb.memory_of(held) == held_value, "clean: memory holds the M holder's data");
      check(sb.memory_of(dirty) == dirty_value, "clean: memory holds the array's dirty data");
      check(sb.copy_of(0, held) == KL_CS_S, "clean: the M holder keeps S");
      check(sb.slices[0].where.exists(held) && !sb.slices[0].dir_dirty[1*WAYS+held_way],
            "clean: the line stays valid and clean");
    end
    sb.final_check();
    return sb.error_count();
  endfunction

  // Done of an operation must wait for a victim write already in flight
  function automatic int run_evb(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint dirty;
    bit [511:0] value;
    int way;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(fault != FAULT_NONE);
    cyc = 10;
    dirty = line_of(2, 1);
    value = pattern(3);
    way = fill(sb, 0, REQ_RD_UNIQUE, dirty, cyc);
    sb.core_store(0, cyc, dirty, value);
    write_back(sb, 0, dirty, way, value, cyc);
    for (int tag = 2; tag < WAYS + 2; tag++) begin
      void'(fill(sb, 1, REQ_RD_SHARED, line_of(2, tag), cyc));
      if (!sb.slices[0].where.exists(dirty)) break;
    end
    check(!sb.slices[0].where.exists(dirty), "evb: the dirty line was evicted");

    // Set/way clean of an empty way in another set, with the victim unanswered
    sb.mnt_begin(CLEAN, SETWAY, 0, 9, 3, 0, 0, cyc);
    sw_lookup(sb, OP_SW_CLEAN, 9, 3, cyc);
    if (fault == FAULT_DONE_ACTIVE) sb.mnt_done(cyc);
    sb.probe_retire(0, cyc, MNT_TRK);
    if (fault == FAULT_EVB_EARLY) sb.mnt_done(cyc + 2);
    foreach (sb.slices[0].wr_line[id]) sb.mem_write_resp(0, cyc + 100, id, 0);
    if (fault != FAULT_EVB_EARLY && fault != FAULT_DONE_ACTIVE) sb.mnt_done(cyc + 102);
    sb.final_check();
    return sb.error_count();
  endfunction

  // Invalidate discards dirty data from the holder
  function automatic int run_invalidate(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint held;
    bit [511:0] value;
    int way;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(fault != FAULT_NONE);
    cyc = 10;
    held = line_of(3, 1);
    value = pattern(4);
    way = fill(sb, 0, REQ_RD_UNIQUE, held, cyc);
    sb.core_store(0, cyc, held, value);
    sb.mnt_begin(INV, SETWAY, 0, 3, way, 0, 0, cyc);
    sw_lookup(sb, OP_SW_INV, 3, way, cyc);
    sb.core_snoop(0, cyc, SNP_INV, 0, MNT_TRK, held);
    sb.core_snoop_resp(0, cyc + 3, 0, MNT_TRK, 0, 1);
    sb.core_data_up(0, cyc + 5, 0, MNT_TRK, value);
    if (fault == FAULT_INV_WRITES) sb.mem_write(0, cyc + 7, 0, held << 6, value, '1);
    sb.probe_retire(0, cyc + 8, MNT_TRK);
    sb.mnt_done(cyc + 10);
    if (fault == FAULT_INV_WRITES) sb.mem_write_resp(0, cyc + 20, 0, 0);
    cyc += 30;

    // The next read misses and gets memory's old copy
    rid = (rid + 1) % 32;
    sb.core_req(2, cyc, REQ_RD_SHARED, rid, 0, held);
    sb.probe_admit(0, cyc + 2, 7, OP_RD_SHARED, held, 0, 2, rid, 0);
    sb.probe_result(0, cyc + 5, 7, RES_MISS, sb.slices[0].repl.pick_victim(
                    3, 0, (1 << WAYS) - 1, sb.slices[0].valid_mask(3)), 0, 0);
    release_victim(sb, cyc + 6, 7);
    grant(sb, cyc + 6, 7, 1, 0);
    sb.mem_read(0, cyc + 6, 7, held << 6);
    sb.mem_read_done(0, cyc + 20, 7, 0);
    sb.core_data_down(2, cyc + 22, DDAT_DATA_E, 0, rid, 0, 7, (fault == FAULT_INV_KEEPS) ? value :
                      kl_mem_init(held));
    sb.core_comp_ack(2, cyc + 25, 0, 7);
    retire_trk(sb, cyc + 26, 7);
    sb.final_check();
    return sb.error_count();
  endfunction

  // A range walked by set and way must reach every line inside it
  function automatic int run_range(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint first;
    longint second;
    longint outside;
    int ways[3];
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(fault != FAULT_NONE);
    cyc = 10;
    first = line_of(4, 1);
    second = line_of(4, 2);
    outside = line_of(4, 3);
    ways[0] = fill(sb, 0, REQ_RD_SHARED, first, cyc);
    ways[1] = fill(sb, 1, REQ_RD_SHARED, second, cyc);
    ways[2] = fill(sb, 2, REQ_RD_SHARED, outside, cyc);

    // An in-flight miss owns a fourth way
    void'(fill(sb, 3, REQ_RD_SHARED, line_of(4, 4), cyc, 0));
    sb.mnt_begin(CLEAN_INV, RANGE, 0, 0, 0, first, second, cyc);
    if (fault == FAULT_OWNED_WAY) begin
      sw_lookup(sb, OP_SW_CLEAN_INV, 4, sb.slices[0].trk[trk].way, cyc);
      sb.probe_retire(0, cyc, MNT_TRK);
    end
    retire_trk(sb, cyc, trk);
    cyc += 2;
    for (int i = 0; i < 3; i++) begin
      if (fault == FAULT_UNREACHED && i == 1) continue;
      sw_lookup(sb, OP_SW_CLEAN_INV, 4, ways[i], cyc);
      if (i < 2) begin
        sb.core_snoop(i, cyc, SNP_INV, 0, MNT_TRK, (i == 0) ? first : second);
        sb.core_snoop_resp(i, cyc + 2, 0, MNT_TRK, 0, 0);
      end
      sb.probe_retire(0, cyc + 4, MNT_TRK);
      cyc += 6;
    end
    sb.mnt_done(cyc);
    if (fault == FAULT_NONE) begin
      check(!sb.slices[0].where.exists(first) && !sb.slices[0].where.exists(second),
            "range: both lines inside the range were invalidated");
      check(sb.slices[0].where.exists(outside), "range: the line outside the range stays");
    end
    sb.final_check();
    return sb.error_count();
  endfunction

  // Probes decide alone on unheld clean lines and leave the rest to trackers
  function automatic int run_probe(fault_e fault);
    kl_scoreboard sb;
    longint cyc;
    longint unheld;
    longint held;
    int unheld_way;
    int held_way;
    int owned_way;
    sb = new(1, SETS, WAYS, CORES);
    sb.set_silent(fault != FAULT_NONE);
    cyc = 10;
    unheld = line_of(5, 1);
    held = line_of(5, 2);
    unheld_way = fill(sb, 0, REQ_RD_SHARED, unheld, cyc);
    evict(sb, 0, unheld, unheld_way, cyc);
    held_way = fill(sb, 1, REQ_RD_SHARED, held, cyc);

    // A miss in flight owns a third way
    owned_way = fill(sb, 2, REQ_RD_SHARED, line_of(5, 3), cyc, 0);
    sb.mnt_begin(CLEAN_INV, ALL, 0, 0, 0, 0, 0, cyc);
    sb.mnt_probe_admit(0, cyc, OP_SW_CLEAN_INV, 5);
    sb.mnt_probe_result(0, cyc + 3, unheld_way, 1);
    sb.mnt_probe_admit(0, cyc + 1, OP_SW_CLEAN_INV, 5);
    sb.mnt_probe_result(0, cyc + 4, held_way, (fault == FAULT_PROBE_HELD) ? 1 : 2);
    sb.mnt_probe_admit(0, cyc + 2, OP_SW_CLEAN_INV, 5);
    sb.mnt_probe_result(0, cyc + 5, owned_way, (fault == FAULT_PROBE_OWNED) ? 1 : 2);
    cyc += 10;
    retire_trk(sb, cyc, trk);

    // Trackers retry the held line and the line the miss filled
    if (fault != FAULT_PROBE_HELD) begin
      sw_lookup(sb, OP_SW_CLEAN_INV, 5, held_way, cyc);
      sb.core_snoop(1, cyc, SNP_INV, 0, MNT_TRK, held);
      sb.core_snoop_resp(1, cyc + 2, 0, MNT_TRK, 0, 0);
      sb.probe_retire(0, cyc + 4, MNT_TRK);
      cyc += 6;
    end
    if (fault != FAULT_PROBE_OWNED) begin
      sw_lookup(sb, OP_SW_CLEAN_INV, 5, owned_way, cyc);
      sb.core_snoop(2, cyc, SNP_INV, 0, MNT_TRK, line_of(5, 3));
      sb.core_snoop_resp(2, cyc + 2, 0, MNT_TRK, 0, 0);
      sb.probe_retire(0, cyc + 4, MNT_TRK);
      cyc += 6;
    end
    sb.mnt_done(cyc);
    if (fault == FAULT_NONE)
      check(sb.slices[0].valid_mask(5) == 0, "probe: every way of the set is invalid after the flush");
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
    trk = 0;
    report("clean", FAULT_NONE, run_clean(FAULT_NONE));
    report("clean", FAULT_DONE_EARLY, run_clean(FAULT_DONE_EARLY));
    report("clean", FAULT_WRONG_SNOOP, run_clean(FAULT_WRONG_SNOOP));
    report("clean", FAULT_NO_WRITE, run_clean(FAULT_NO_WRITE));
    report("clean", FAULT_STALE_WRITE, run_clean(FAULT_STALE_WRITE));
    report("eviction buffer", FAULT_NONE, run_evb(FAULT_NONE));
    report("eviction buffer", FAULT_EVB_EARLY, run_evb(FAULT_EVB_EARLY));
    report("eviction buffer", FAULT_DONE_ACTIVE, run_evb(FAULT_DONE_ACTIVE));
    report("invalidate", FAULT_NONE, run_invalidate(FAULT_NONE));
    report("invalidate", FAULT_INV_WRITES, run_invalidate(FAULT_INV_WRITES));
    report("invalidate", FAULT_INV_KEEPS, run_invalidate(FAULT_INV_KEEPS));
    report("range", FAULT_NONE, run_range(FAULT_NONE));
    report("range", FAULT_UNREACHED, run_range(FAULT_UNREACHED));
    report("range", FAULT_OWNED_WAY, run_range(FAULT_OWNED_WAY));
    report("probe", FAULT_NONE, run_probe(FAULT_NONE));
    report("probe", FAULT_PROBE_HELD, run_probe(FAULT_PROBE_HELD));
    report("probe", FAULT_PROBE_OWNED, run_probe(FAULT_PROBE_OWNED));
    $display("[MODEL] %0d checks, %0d failed", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule

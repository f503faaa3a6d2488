// Stash port cases of the model unit tests

// Faults planted into the stash flows
typedef enum int {
  STASH_FAULT_NONE,
  STASH_FAULT_EARLY_NEXT,
  STASH_FAULT_EARLY_BRESP,
  STASH_FAULT_WRONG_BRESP,
  STASH_FAULT_NO_SNOOP,
  STASH_FAULT_STALE_READ,
  STASH_FAULT_WRONG_RRESP,
  STASH_FAULT_STALE_CORE_READ,
  STASH_FAULT_WRONG_CLASS,
  STASH_FAULT_READ_ORDER
} stash_fault_e;

typedef enum int {
  MERGE_FAULT_NONE,
  MERGE_FAULT_FULL_STROBES,
  MERGE_FAULT_EARLY_BRESP,
  MERGE_FAULT_REFUSED_OKAY,
  MERGE_FAULT_ZERO_OP_SENT
} merge_fault_e;

typedef enum int {
  SHARED_FAULT_NONE,
  SHARED_FAULT_WRONG_OPCODE,
  SHARED_FAULT_READ_TWICE,
  SHARED_FAULT_READ_OTHER
} shared_fault_e;

typedef enum int {
  HALF_FAULT_NONE,
  HALF_FAULT_READ_TWICE,
  HALF_FAULT_WRONG_HALF
} half_fault_e;

typedef enum int {
  WRAP_FAULT_NONE,
  WRAP_FAULT_READ_TWICE,
  WRAP_FAULT_WRONG_HALF
} wrap_fault_e;

localparam longint LINE_C = 64'hC1;
localparam longint LINE_D = 64'h101;

function automatic void split_line(bit [511:0] value, output bit [255:0] beats[$]);
  beats = '{value[255:0], value[511:256]};
endfunction

// Line A then flag B with one ID while core 0 holds A in M, then reads
function automatic int run_stash_flow(stash_fault_e fault);
  kl_scoreboard sb;
  bit [511:0] stored;
  bit [511:0] dev_a;
  bit [511:0] dev_b;
  bit [511:0] want_b;
  bit [255:0] data[$];
  bit [31:0] strb[$];
  bit [31:0] strb_b[$];

  sb = new(1, SETS, WAYS, CORES);
  sb.set_silent(fault != STASH_FAULT_NONE);
  sb.stash.set_stash_class(2);
  stored = pattern(4);
  dev_a  = pattern(5);
  dev_b  = pattern(6);

  // Core 0 takes A unique and stores to it
  sb.core_req(0, 10, REQ_RD_UNIQUE, 1, 0, LINE_A);
  sb.probe_admit(0, 12, 0, OP_RD_UNIQUE, LINE_A, 0, 0, 1, 0);
  sb.probe_result(0, 15, 0, RES_MISS, 0, 0, 0);
  release_victim(sb, 17, 0);
  grant(sb, 18, 0, 0, 1, 0);
  sb.mem_read(0, 18, 0, LINE_A << 6);
  sb.mem_read_done(0, 40, 0, 0);
  sb.core_data_down(0, 45, DDAT_DATA_E, 0, 1, 0, 0, kl_mem_init(LINE_A));
  sb.core_comp_ack(0, 48, 0, 0);
  retire(sb, 49, 0);
  sb.core_store(0, 50, LINE_A, stored);

  // Device writes A whole, then the first word of B, both with ID 7
  split_line(dev_a, data);
  strb = '{'1, '1};
  sb.stash.dev_write_accepted(60, 7, LINE_A << 6, 1, 1, 5, 1, data, strb);
  split_line(dev_b, data);
  strb_b = '{32'hFF, 32'h0};
  sb.stash.dev_write_accepted(61, 7, LINE_B << 6, 1, 1, 5, 1, data, strb_b);

  // A hits; core 0 is invalidated and returns its dirty line
  sb.probe_admit(0, 70, 5, OP_STASH_WR, LINE_A, (fault == STASH_FAULT_WRONG_CLASS) ? 0 : 2, 0, 0,
                 0);
  sb.probe_result(0, 73, 5, RES_HIT, 0, 0, 0);
  if (fault != STASH_FAULT_NO_SNOOP) sb.core_snoop(0, 75, SNP_INV, 0, 5, LINE_A);
  if (fault == STASH_FAULT_EARLY_NEXT) sb.probe_admit(0, 77, 6, OP_STASH_WR, LINE_B, 2, 0, 0, 0);
  if (fault == STASH_FAULT_EARLY_BRESP) sb.stash.dev_bresp(78, 7, 0);
  if (fault != STASH_FAULT_NO_SNOOP) begin
    sb.core_snoop_resp(0, 80, 0, 5, 0, 1);
    sb.core_data_up(0, 82, 0, 5, stored);
  end
  sb.probe_retire(0, 84, 5);
  if (fault == STASH_FAULT_EARLY_NEXT) return sb.error_count();
  if (fault != STASH_FAULT_EARLY_BRESP)
    sb.stash.dev_bresp(86, 7, (fault == STASH_FAULT_WRONG_BRESP) ? 2 : 0);

  // B misses into way 1, reads memory and merges the device's word
  sb.probe_admit(0, 88, 6, OP_STASH_WR, LINE_B, 2, 0, 0, 0);
  sb.probe_result(0, 91, 6, RES_MISS, 1, 0, 0);
  release_victim(sb, 93, 6);
  grant(sb, 93, 6, 2, 1, 0);
  sb.mem_read(0, 93, 6, LINE_B << 6);
  sb.mem_read_done(0, 120, 6, 0);
  retire(sb, 122, 6);
  sb.stash.dev_bresp(125, 7, 0);

  // Device reads A and B with two IDs, in the stash class, answered in
  // acceptance order
  sb.stash.dev_read_accepted(130, 3, LINE_A << 6, 1, 1, 5);
  sb.stash.dev_read_accepted(131, 4, LINE_B << 6, 1, 1, 5);
  sb.probe_admit(0, 133, 7, OP_DEV_RD, LINE_A, 2, 0, 0, 0);
  sb.probe_admit(0, 134, 8, OP_DEV_RD, LINE_B, 2, 0, 0, 0);
  sb.probe_result(0, 136, 7, RES_HIT, 0, 0, 0);
  sb.probe_result(0, 137, 8, RES_HIT, 1, 0, 0);
  sb.probe_retire(0, 140, 7);
  sb.probe_retire(0, 141, 8);
  want_b = kl_mem_init(LINE_B);
  want_b[63:0] = dev_b[63:0];
  if (fault == STASH_FAULT_READ_ORDER) begin
    sb.stash.dev_rbeat(143, 4, want_b[255:0], 0, 0);
    return sb.error_count();
  end
  sb.stash.dev_rbeat(143, 3, (fault == STASH_FAULT_STALE_READ) ? stored[255:0] : dev_a[255:0],
                     (fault == STASH_FAULT_WRONG_RRESP) ? 2 : 0, 0);
  sb.stash.dev_rbeat(144, 3, dev_a[511:256], 0, 1);
  sb.stash.dev_rbeat(145, 4, want_b[255:0], 0, 0);
  sb.stash.dev_rbeat(146, 4, want_b[511:256], 0, 1);

  // Core 1 reads A and gets the device's line
  sb.core_req(1, 150, REQ_RD_SHARED, 2, 0, LINE_A);
  sb.probe_admit(0, 152, 9, OP_RD_SHARED, LINE_A, 0, 1, 2, 0);
  sb.probe_result(0, 155, 9, RES_HIT, 0, 0, 0);
  sb.core_data_down(1, 160, DDAT_DATA_E, 0, 2, 0, 9,
                    (fault == STASH_FAULT_STALE_CORE_READ) ? stored : dev_a);
  sb.core_comp_ack(1, 163, 0, 9);
  sb.probe_retire(0, 164, 9);

  sb.final_check();
  if (fault == STASH_FAULT_NONE) begin
    check(sb.array_of(LINE_A) == dev_a, "array holds the device's line A");
    check(sb.array_of(LINE_B) == want_b, "array holds B merged over memory");
  end
  return sb.error_count();
endfunction

// Writes that go to memory: no hint, a failed merge read, a refused burst
function automatic int run_merge_flow(merge_fault_e fault);
  kl_scoreboard sb;
  bit [511:0] dev_c;
  bit [511:0] dev_d;
  bit [511:0] want;
  bit [255:0] data[$];
  bit [31:0] strb[$];
  bit [63:0] line_strb;

  sb = new(1, SETS, WAYS, CORES);
  sb.set_silent(fault != MERGE_FAULT_NONE);
  dev_c = pattern(7);
  dev_d = pattern(8);
  line_strb = 64'h0000_FFFF_0000_00F0;

  // C without hint, not resident: to memory with the device's strobes
  split_line(dev_c, data);
  strb = '{line_strb[31:0], line_strb[63:32]};
  sb.stash.dev_write_accepted(10, 2, LINE_C << 6, 1, 1, 5, 0, data, strb);
  sb.probe_admit(0, 14, 0, OP_DEV_WR, LINE_C, 0, 0, 0, 0);
  sb.probe_result(0, 17, 0, RES_NOALLOC_MISS, 0, 0, 0);
  grant(sb, 18, 0, 0, 0, 1);
  sb.probe_retire(0, 19, 0);
  sb.mem_write(0, 20, 0, LINE_C << 6, dev_c, (fault == MERGE_FAULT_FULL_STROBES) ? '1 : line_strb);
  sb.stash.dev_bresp(22, 2, 0);
  sb.mem_write_resp(0, 60, 0, 0);

  // D with hint: the merge read fails and the device's bytes go to memory
  split_line(dev_d, data);
  sb.stash.dev_write_accepted(70, 3, LINE_D << 6, 1, 1, 5, 1, data, strb);
  sb.probe_admit(0, 74, 1, OP_STASH_WR, LINE_D, 0, 0, 0, 0);
  sb.probe_result(0, 77, 1, RES_MISS, 0, 0, 0);
  release_victim(sb, 79, 1);
  grant(sb, 79, 1, 0, 1, 0);
  sb.mem_read(0, 79, 1, LINE_D << 6);
  sb.mem_read_done(0, 100, 1, 1);
  retire(sb, 102, 1);
  sb.mem_write(0, 104, 1, LINE_D << 6, dev_d, line_strb);
  if (fault == MERGE_FAULT_EARLY_BRESP) sb.stash.dev_bresp(106, 3, 0);
  sb.mem_write_resp(0, 140, 1, 0);
  if (fault != MERGE_FAULT_EARLY_BRESP) sb.stash.dev_bresp(142, 3, 0);

  // A FIXED burst answers SLVERR and sends nothing to a slice
  sb.stash.dev_write_accepted(150, 4, LINE_A << 6, 1, 0, 5, 1, data, strb);
  sb.stash.dev_bresp(153, 4, (fault == MERGE_FAULT_REFUSED_OKAY) ? 0 : 2);

  // A line operation without strobes is completed by the stash unit
  strb = '{32'h0, 32'h0};
  sb.stash.dev_write_accepted(160, 4, LINE_A << 6, 1, 1, 5, 1, data, strb);
  if (fault == MERGE_FAULT_ZERO_OP_SENT) sb.probe_admit(0, 163, 2, OP_STASH_WR, LINE_A, 0, 0, 0, 0);
  sb.stash.dev_bresp(165, 4, 0);

  if (fault != MERGE_FAULT_ZERO_OP_SENT) sb.final_check();
  if (fault == MERGE_FAULT_NONE) begin
    want = sb.stash.merge(kl_mem_init(LINE_C), dev_c, line_strb);
    check(sb.memory_of(LINE_C) == want, "memory holds C merged under the device's strobes");
    want = sb.stash.merge(kl_mem_init(LINE_D), dev_d, line_strb);
    check(sb.memory_of(LINE_D) == want, "memory holds D's device bytes after the failed read");
  end
  return sb.error_count();
endfunction

// Two IDs write one line, then two reads of it meet a write, served in the
// other order than the bursts were accepted
function automatic int run_shared_flow(shared_fault_e fault);
  kl_scoreboard sb;
  bit [511:0] dev_hinted;
  bit [511:0] dev_plain;
  bit [511:0] dev_last;
  bit [511:0] first;
  bit [511:0] wrong;
  bit [255:0] data[$];
  bit [31:0] strb[$];
  bit [63:0] line_strb;

  sb = new(1, SETS, WAYS, CORES);
  sb.set_silent(fault != SHARED_FAULT_NONE);
  sb.stash.set_stash_class(2);
  dev_hinted = pattern(9);
  dev_plain = pattern(10);
  dev_last = pattern(11);
  wrong = pattern(12);
  line_strb = 64'h00FF_0000_F0F0_000F;
  first = sb.stash.merge(dev_hinted, dev_plain, line_strb);

  // ID 2 writes C whole with the hint, ID 3 part of it without
  split_line(dev_hinted, data);
  strb = '{'1, '1};
  sb.stash.dev_write_accepted(10, 2, LINE_C << 6, 1, 1, 5, 1, data, strb);
  split_line(dev_plain, data);
  strb = '{line_strb[31:0], line_strb[63:32]};
  sb.stash.dev_write_accepted(11, 3, LINE_C << 6, 1, 1, 5, 0, data, strb);

  // The hinted write misses into way 0; the plain one is chained behind it
  sb.probe_admit(0, 14, 0, OP_STASH_WR, LINE_C, 2, 0, 0, 0);
  if (fault == SHARED_FAULT_WRONG_OPCODE) begin
    sb.probe_admit(0, 16, 1, OP_STASH_WR, LINE_C, 2, 0, 0, 0);
    return sb.error_count();
  end
  sb.probe_admit(0, 16, 1, OP_DEV_WR, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 17, 0, RES_MISS, 0, 0, 0);
  sb.probe_result(0, 19, 1, RES_CHAIN, 0, 0, 0);
  release_victim(sb, 19, 0);
  retire(sb, 20, 0);
  sb.stash.dev_bresp(22, 2, 0);
  sb.probe_admit(0, 23, 1, OP_DEV_WR, LINE_C, 2, 0, 0, 1);
  sb.probe_result(0, 26, 1, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 28, 1);
  sb.stash.dev_bresp(30, 3, 0);

  // Reads of IDs 4 and 5 and a whole write of ID 6 meet on C
  sb.stash.dev_read_accepted(40, 4, LINE_C << 6, 1, 1, 5);
  sb.stash.dev_read_accepted(41, 5, LINE_C << 6, 1, 1, 5);
  split_line(dev_last, data);
  strb = '{'1, '1};
  sb.stash.dev_write_accepted(42, 6, LINE_C << 6, 1, 1, 5, 1, data, strb);
  sb.probe_admit(0, 44, 2, OP_DEV_RD, LINE_C, 2, 0, 0, 0);
  sb.probe_admit(0, 45, 3, OP_STASH_WR, LINE_C, 2, 0, 0, 0);
  sb.probe_admit(0, 46, 4, OP_DEV_RD, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 47, 2, RES_HIT, 0, 0, 0);
  sb.probe_result(0, 48, 3, RES_CHAIN, 0, 0, 0);
  sb.probe_result(0, 49, 4, RES_CHAIN, 0, 0, 0);
  sb.probe_retire(0, 50, 2);
  sb.probe_admit(0, 51, 3, OP_STASH_WR, LINE_C, 2, 0, 0, 1);
  sb.probe_result(0, 54, 3, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 56, 3);
  sb.stash.dev_bresp(57, 6, 0);
  sb.probe_admit(0, 58, 4, OP_DEV_RD, LINE_C, 2, 0, 0, 1);
  sb.probe_result(0, 61, 4, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 63, 4);

  // The first tracker served ID 5: ID 4 gets the line after the write
  if (fault == SHARED_FAULT_READ_OTHER) begin
    sb.stash.dev_rbeat(65, 4, wrong[255:0], 0, 0);
    sb.stash.dev_rbeat(66, 4, wrong[511:256], 0, 1);
  end else begin
    sb.stash.dev_rbeat(65, 4, dev_last[255:0], 0, 0);
    sb.stash.dev_rbeat(66, 4, dev_last[511:256], 0, 1);
  end
  if (fault == SHARED_FAULT_READ_TWICE) begin
    sb.stash.dev_rbeat(67, 5, dev_last[255:0], 0, 0);
    sb.stash.dev_rbeat(68, 5, dev_last[511:256], 0, 1);
  end else begin
    sb.stash.dev_rbeat(67, 5, first[255:0], 0, 0);
    sb.stash.dev_rbeat(68, 5, first[511:256], 0, 1);
  end

  sb.final_check();
  if (fault == SHARED_FAULT_NONE) begin
    check(sb.array_of(LINE_C) == dev_last, "array holds the last device write of C");
    check(sb.stash.read_swaps == 1, "the two reads of C took each other's results");
    check(sb.stash.shared_line_writes == 1, "the plain write of C met the hinted one");
  end
  return sb.error_count();
endfunction

// Two reads of one line meet a write of its upper half alone, and are served
// in the other order than the bursts were accepted, so only their second
// beats tell the two results apart
function automatic int run_half_swap_flow(half_fault_e fault);
  kl_scoreboard sb;
  bit [511:0] dev_first;
  bit [511:0] dev_upper;
  bit [511:0] later;
  bit [511:0] wrong;
  bit [255:0] data[$];
  bit [31:0] strb[$];

  sb = new(1, SETS, WAYS, CORES);
  sb.set_silent(fault != HALF_FAULT_NONE);
  sb.stash.set_stash_class(2);
  dev_first = pattern(13);
  dev_upper = pattern(14);
  wrong = pattern(15);
  later = {dev_upper[511:256], dev_first[255:0]};

  // ID 2 writes C whole with the hint, which misses into way 0
  split_line(dev_first, data);
  strb = '{'1, '1};
  sb.stash.dev_write_accepted(10, 2, LINE_C << 6, 1, 1, 5, 1, data, strb);
  sb.probe_admit(0, 14, 0, OP_STASH_WR, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 17, 0, RES_MISS, 0, 0, 0);
  release_victim(sb, 19, 0);
  retire(sb, 20, 0);
  sb.stash.dev_bresp(22, 2, 0);

  // Reads of IDs 4 and 5 meet a write of the upper half by ID 6
  sb.stash.dev_read_accepted(40, 4, LINE_C << 6, 1, 1, 5);
  sb.stash.dev_read_accepted(41, 5, LINE_C << 6, 1, 1, 5);
  split_line(dev_upper, data);
  strb = '{'0, '1};
  sb.stash.dev_write_accepted(42, 6, LINE_C << 6, 1, 1, 5, 1, data, strb);
  sb.probe_admit(0, 44, 2, OP_DEV_RD, LINE_C, 2, 0, 0, 0);
  sb.probe_admit(0, 45, 3, OP_STASH_WR, LINE_C, 2, 0, 0, 0);
  sb.probe_admit(0, 46, 4, OP_DEV_RD, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 47, 2, RES_HIT, 0, 0, 0);
  sb.probe_result(0, 48, 3, RES_CHAIN, 0, 0, 0);
  sb.probe_result(0, 49, 4, RES_CHAIN, 0, 0, 0);
  sb.probe_retire(0, 50, 2);
  sb.probe_admit(0, 51, 3, OP_STASH_WR, LINE_C, 2, 0, 0, 1);
  sb.probe_result(0, 54, 3, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 56, 3);
  sb.stash.dev_bresp(57, 6, 0);
  sb.probe_admit(0, 58, 4, OP_DEV_RD, LINE_C, 2, 0, 0, 1);
  sb.probe_result(0, 61, 4, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 63, 4);

  // The first tracker served ID 5: ID 4 gets the upper half after the write
  sb.stash.dev_rbeat(65, 4, later[255:0], 0, 0);
  if (fault == HALF_FAULT_WRONG_HALF) sb.stash.dev_rbeat(66, 4, wrong[511:256], 0, 1);
  else sb.stash.dev_rbeat(66, 4, later[511:256], 0, 1);
  if (fault == HALF_FAULT_READ_TWICE) begin
    sb.stash.dev_rbeat(67, 5, later[255:0], 0, 0);
    sb.stash.dev_rbeat(68, 5, later[511:256], 0, 1);
  end else begin
    sb.stash.dev_rbeat(67, 5, dev_first[255:0], 0, 0);
    sb.stash.dev_rbeat(68, 5, dev_first[511:256], 0, 1);
  end

  sb.final_check();
  if (fault == HALF_FAULT_NONE)
    check(sb.stash.read_swaps == 1,
          "the two reads of C took each other's results at the second beat");
  return sb.error_count();
endfunction

// An INCR read of one line, then a 64-byte WRAP read of it from its upper
// half, both of one ID, meet a write of the lower half. The WRAP burst's
// lower half is served first, before the write, and the other two reads
// after it, so the lower half of the WRAP burst alone returns the old bytes.
function automatic int run_wrap_swap_flow(wrap_fault_e fault);
  kl_scoreboard sb;
  bit [511:0] dev_first;
  bit [511:0] dev_lower;
  bit [511:0] later;
  bit [511:0] wrong;
  bit [255:0] data[$];
  bit [31:0] strb[$];

  sb = new(1, SETS, WAYS, CORES);
  sb.set_silent(fault != WRAP_FAULT_NONE);
  sb.stash.set_stash_class(2);
  dev_first = pattern(16);
  dev_lower = pattern(17);
  wrong = pattern(18);
  later = {dev_first[511:256], dev_lower[255:0]};

  // ID 2 writes C whole with the hint, which misses into way 0
  split_line(dev_first, data);
  strb = '{'1, '1};
  sb.stash.dev_write_accepted(10, 2, LINE_C << 6, 1, 1, 5, 1, data, strb);
  sb.probe_admit(0, 14, 0, OP_STASH_WR, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 17, 0, RES_MISS, 0, 0, 0);
  release_victim(sb, 19, 0);
  retire(sb, 20, 0);
  sb.stash.dev_bresp(22, 2, 0);

  // ID 4 reads C by INCR and then by WRAP from its upper half, and ID 6
  // writes the lower half
  sb.stash.dev_read_accepted(40, 4, LINE_C << 6, 1, 1, 5);
  sb.stash.dev_read_accepted(41, 4, (LINE_C << 6) + 32, 1, 2, 5);
  split_line(dev_lower, data);
  strb = '{'1, '0};
  sb.stash.dev_write_accepted(42, 6, LINE_C << 6, 1, 1, 5, 1, data, strb);

  // The WRAP burst's lower half, the write, the INCR read and the WRAP
  // burst's upper half are served in turn
  sb.probe_admit(0, 44, 2, OP_DEV_RD, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 47, 2, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 49, 2);
  sb.probe_admit(0, 50, 3, OP_STASH_WR, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 53, 3, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 55, 3);
  sb.stash.dev_bresp(56, 6, 0);
  sb.probe_admit(0, 57, 4, OP_DEV_RD, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 60, 4, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 62, 4);
  sb.probe_admit(0, 63, 5, OP_DEV_RD, LINE_C, 2, 0, 0, 0);
  sb.probe_result(0, 66, 5, RES_HIT, 0, 0, 0);
  sb.probe_retire(0, 68, 5);

  // The INCR read returns the new line, the WRAP burst the unchanged upper
  // half and then the old lower half
  if (fault == WRAP_FAULT_READ_TWICE) begin
    sb.stash.dev_rbeat(70, 4, dev_first[255:0], 0, 0);
    sb.stash.dev_rbeat(71, 4, dev_first[511:256], 0, 1);
  end else begin
    sb.stash.dev_rbeat(70, 4, later[255:0], 0, 0);
    sb.stash.dev_rbeat(71, 4, later[511:256], 0, 1);
  end
  sb.stash.dev_rbeat(72, 4, later[511:256], 0, 0);
  if (fault == WRAP_FAULT_WRONG_HALF) sb.stash.dev_rbeat(73, 4, wrong[255:0], 0, 1);
  else sb.stash.dev_rbeat(73, 4, dev_first[255:0], 0, 1);

  sb.final_check();
  if (fault == WRAP_FAULT_NONE) begin
    check(sb.array_of(LINE_C) == later, "array holds C with the new lower half");
    check(sb.stash.read_swaps == 2,
          "the WRAP burst's lower half took the result its upper half had held");
  end
  return sb.error_count();
endfunction

// Clean stash flows pass, and every planted fault is caught
task automatic test_stash();
  int count;
  test_name = "stash";
  count = run_stash_flow(STASH_FAULT_NONE);
  check(count == 0, $sformatf("clean stash flow has %0d errors", count));
  for (int fault = int'(STASH_FAULT_EARLY_NEXT); fault <= int'(STASH_FAULT_READ_ORDER); fault++) begin
    stash_fault_e planted;
    string fault_name;
    planted = stash_fault_e'(fault);
    fault_name = planted.name();
    count = run_stash_flow(planted);
    $display("[MODEL] planted %s: %0d errors", fault_name, count);
    check(count > 0, $sformatf("fault %s not caught", fault_name));
  end
  count = run_merge_flow(MERGE_FAULT_NONE);
  check(count == 0, $sformatf("clean merge flow has %0d errors", count));
  for (int fault = int'(MERGE_FAULT_FULL_STROBES); fault <= int'(MERGE_FAULT_ZERO_OP_SENT); fault++)
  begin
    merge_fault_e planted;
    string fault_name;
    planted = merge_fault_e'(fault);
    fault_name = planted.name();
    count = run_merge_flow(planted);
    $display("[MODEL] planted %s: %0d errors", fault_name, count);
    check(count > 0, $sformatf("fault %s not caught", fault_name));
  end
  count = run_shared_flow(SHARED_FAULT_NONE);
  check(count == 0, $sformatf("clean shared-line flow has %0d errors", count));
  for (int fault = int'(SHARED_FAULT_WRONG_OPCODE); fault <= int'(SHARED_FAULT_READ_OTHER); fault++)
  begin
    shared_fault_e planted;
    string fault_name;
    planted = shared_fault_e'(fault);
    fault_name = planted.name();
    count = run_shared_flow(planted);
    $display("[MODEL] planted %s: %0d errors", fault_name, count);
    check(count > 0, $sformatf("fault %s not caught", fault_name));
  end
  count = run_half_swap_flow(HALF_FAULT_NONE);
  check(count == 0, $sformatf("clean half-swap flow has %0d errors", count));
  for (int fault = int'(HALF_FAULT_READ_TWICE); fault <= int'(HALF_FAULT_WRONG_HALF); fault++) begin
    half_fault_e planted;
    string fault_name;
    planted = half_fault_e'(fault);
    fault_name = planted.name();
    count = run_half_swap_flow(planted);
    $display("[MODEL] planted %s: %0d errors", fault_name, count);
    check(count > 0, $sformatf("fault %s not caught", fault_name));
  end
  count = run_wrap_swap_flow(WRAP_FAULT_NONE);
  check(count == 0, $sformatf("clean WRAP swap flow has %0d errors", count));
  for (int fault = int'(WRAP_FAULT_READ_TWICE); fault <= int'(WRAP_FAULT_WRONG_HALF); fault++) begin
    wrap_fault_e planted;
    string fault_name;
    planted = wrap_fault_e'(fault);
    fault_name = planted.name();
    count = run_wrap_swap_flow(planted);
    $display("[MODEL] planted %s: %0d errors", fault_name, count);
    check(count > 0, $sformatf("fault %s not caught", fault_name));
  end
endtask

// Slice register endpoint unit testbench

`timescale 1ns / 1ps

module tb_kl_sregs;

  parameter NUM_SLICES = 8;
  parameter NUM_SETS = 2048;
  parameter NUM_WAYS = 16;
  parameter NUM_CORES = 16;
  parameter ROUNDS = 12;

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"
  `include "kl_regmap.vh"

  localparam NUM_SRC = ERR_SRC_NUM;
  localparam NUM_EVENTS = 10;
  localparam NUM_TYPES = 9;
  localparam MAX_WAIT = 16;

  logic                          clk;
  logic                          rst_n;
  logic                          regs_req_valid;
  logic                          regs_req_write;
  logic [                   7:0] regs_req_addr;
  logic [                  31:0] regs_req_wdata;
  logic                          slice_regs_ack;
  logic [                  31:0] slice_regs_rdata;
  logic                          slice_regs_err;
  logic [        NUM_EVENTS-1:0] events;
  logic [       NUM_CLASSES-1:0] ev_cls_hit;
  logic [       NUM_CLASSES-1:0] ev_cls_miss;
  logic [    NUM_CLASSES*16-1:0] occ_count;
  logic [                  11:0] repl_escape_points;
  logic [     NUM_CLASSES*2-1:0] repl_winners;
  logic [           NUM_SRC-1:0] err_valid;
  logic [NUM_SRC*ERR_TYPE_W-1:0] err_type;
  logic [     NUM_SRC*SET_W-1:0] err_set;
  logic [     NUM_SRC*WAY_W-1:0] err_way;
  logic [    NUM_SRC*LINE_W-1:0] err_line;
  logic [ NUM_SRC*ERR_SYN_W-1:0] err_syn;
  logic                          slice_err_event;
  logic                          mbw_gnt_valid;
  logic [                   3:0] mbw_gnt_cls;
  logic                          mbw_gnt_rd;
  logic                          mbw_gnt_wr;
  logic [       NUM_CLASSES-1:0] mbw_ask_cls;
  logic [       NUM_CLASSES-1:0] mbw_allow;

  kl_sregs #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_req_valid    (regs_req_valid),
      .regs_req_write    (regs_req_write),
      .regs_req_addr     (regs_req_addr),
      .regs_req_wdata    (regs_req_wdata),
      .slice_regs_ack    (slice_regs_ack),
      .slice_regs_rdata  (slice_regs_rdata),
      .slice_regs_err    (slice_regs_err),
      .ev_lookup         (events[0]),
      .ev_hit            (events[1]),
      .ev_miss           (events[2]),
      .ev_fill           (events[3]),
      .ev_evict          (events[4]),
      .ev_writeback      (events[5]),
      .ev_snoop          (events[6]),
      .ev_backinv        (events[7]),
      .ev_cls_hit        (ev_cls_hit),
      .ev_cls_miss       (ev_cls_miss),
      .occ_count         (occ_count),
      .repl_escape_points(repl_escape_points),
      .repl_winners      (repl_winners),
      .trk_atom_done     (events[8]),
      .trk_atom_err      (events[9]),
      .mbw_gnt_valid     (mbw_gnt_valid),
      .mbw_gnt_cls       (mbw_gnt_cls),
      .mbw_gnt_rd        (mbw_gnt_rd),
      .mbw_gnt_wr        (mbw_gnt_wr),
      .mbw_ask_cls       (mbw_ask_cls),
      .mbw_allow         (mbw_allow),
      .err_valid         (err_valid),
      .err_type          (err_type),
      .err_set           (err_set),
      .err_way           (err_way),
      .err_line          (err_line),
      .err_syn           (err_syn),
      .slice_err_event   (slice_err_event)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;

  function automatic void fail(string what);
    $error("%s", what);
    errors++;
  endfunction

  // One error report as the log keeps it
  typedef struct {
    logic [ERR_TYPE_W-1:0] kind;
    logic [ERR_SYN_W-1:0]  syn;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic [LINE_W-1:0]     line;
  } err_record_t;

  // Word of each event counter, in event order
  function automatic int event_word(int w);
    if (w == 8) return SREG_ATOMICS;
    if (w == 9) return SREG_ATOMIC_ERRORS;
    return w;
  endfunction

  // Counters and log as the specification describes them
  class sregs_model;
    longint unsigned counts[256];
    bit log_valid;
    bit overflow;
    err_record_t candidates[$];
    longint unsigned event_cycles;

    function void reset();
      foreach (counts[w]) counts[w] = 0;
      clear_log();
      event_cycles = 0;
    endfunction

    function void clear_counters();
      for (int w = 0; w < NUM_EVENTS; w++) counts[event_word(w)] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        counts[SREG_CLS_HITS_BASE+c] = 0;
        counts[SREG_CLS_MISSES_BASE+c] = 0;
        counts[SREG_MBW_RD_BASE+c] = 0;
        counts[SREG_MBW_WR_BASE+c] = 0;
        counts[SREG_MBW_HELD_BASE+c] = 0;
      end
    endfunction

    function void clear_log();
      log_valid = 0;
      overflow  = 0;
      candidates.delete();
      for (int t = 1; t <= NUM_TYPES; t++) counts[SREG_ERR_CNT_BASE+t-1] = 0;
    endfunction

    function void count_events(logic [NUM_EVENTS-1:0] ev, logic [NUM_CLASSES-1:0] hit,
                               logic [NUM_CLASSES-1:0] miss);
      for (int w = 0; w < NUM_EVENTS; w++) if (ev[w]) counts[event_word(w)]++;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (hit[c]) counts[SREG_CLS_HITS_BASE+c]++;
        if (miss[c]) counts[SREG_CLS_MISSES_BASE+c]++;
      end
    endfunction

    // Lines charged by a grant, and classes held with an ask waiting
    function void count_bandwidth(logic valid, logic [3:0] cls, logic rd, logic wr,
                                  logic [NUM_CLASSES-1:0] ask, logic [NUM_CLASSES-1:0] allow);
      if (valid && rd) counts[SREG_MBW_RD_BASE+cls]++;
      if (valid && wr) counts[SREG_MBW_WR_BASE+cls]++;
      for (int c = 0; c < NUM_CLASSES; c++) if (ask[c] && !allow[c]) counts[SREG_MBW_HELD_BASE+c]++;
    endfunction

    // Reports of one cycle
    function void log_errors(err_record_t reports[$]);
      err_record_t known[$];
      int lowest = NUM_TYPES + 1;
      foreach (reports[r]) begin
        if (reports[r].kind >= 1 && reports[r].kind <= NUM_TYPES) begin
          known.push_back(reports[r]);
          counts[SREG_ERR_CNT_BASE+reports[r].kind-1]++;
          if (reports[r].kind < lowest) lowest = reports[r].kind;
        end
      end
      if (known.size() == 0) return;
      event_cycles++;
      if (log_valid) begin
        overflow = 1;
        return;
      end
      log_valid = 1;
      overflow  = (known.size() > 1);
      foreach (known[r]) if (known[r].kind == lowest) candidates.push_back(known[r]);
    endfunction

    function bit record_matches(logic [31:0] info, logic [31:0] loc, logic [31:0] line_lo,
                                logic [31:0] line_hi);
      if (info[31] !== overflow) return 0;
      if (!log_valid) return info == 0 && loc == 0 && line_lo == 0 && line_hi == 0;
      foreach (candidates[r]) begin
        if (info[3:0] == candidates[r].kind && info[15:8] == candidates[r].syn &&
            loc[15:0] == 16'(candidates[r].set) && loc[19:16] == 4'(candidates[r].way) &&
            {line_hi[5:0], line_lo} == 38'(candidates[r].line))
          return 1;
      end
      return 0;
    endfunction
  endclass

  sregs_model model;
  string test_name;
  bit traffic;
  bit error_traffic;
  int event_pct;
  int forced_reports;
  longint unsigned err_event_pulses;
  int checked;

  // Words that the map defines
  function automatic bit is_mapped(int word);
    if (word <= SREG_WINNERS || word == SREG_ATOMICS || word == SREG_ATOMIC_ERRORS) return 1;
    if (word == SREG_CNT_CLEAR || word == SREG_ERR_CLEAR) return 1;
    if (word >= SREG_OCC_BASE && word < SREG_CLS_MISSES_BASE + NUM_CLASSES) return 1;
    if (word >= SREG_ERR_INFO && word <= SREG_ERR_LINE_HI) return 1;
    if (word >= SREG_ERR_CNT_BASE && word < SREG_ERR_CNT_BASE + NUM_TYPES) return 1;
    if (word >= SREG_MBW_RD_BASE && word < SREG_MBW_HELD_BASE + NUM_CLASSES) return 1;
    return 0;
  endfunction

  function automatic bit is_counter(int word);
    for (int w = 0; w < NUM_EVENTS; w++) if (word == event_word(w)) return 1;
    if (word >= SREG_CLS_HITS_BASE && word < SREG_CLS_MISSES_BASE + NUM_CLASSES) return 1;
    if (word >= SREG_ERR_CNT_BASE && word < SREG_ERR_CNT_BASE + NUM_TYPES) return 1;
    if (word >= SREG_MBW_RD_BASE && word < SREG_MBW_HELD_BASE + NUM_CLASSES) return 1;
    return 0;
  endfunction

  // Value of a state word that is not a counter
  function automatic logic [31:0] state_word(int word);
    if (word == SREG_ESCAPE) return 32'(repl_escape_points);
    if (word == SREG_WINNERS) return 32'(repl_winners);
    if (word >= SREG_OCC_BASE && word < SREG_OCC_BASE + NUM_CLASSES) begin
      return 32'(occ_count[(word-SREG_OCC_BASE)*16+:16]);
    end
    return 0;
  endfunction

  // One request on the register bus
  task automatic bus_access(bit write, int word, logic [31:0] wdata, output logic [31:0] rdata,
                            output bit err);
    int waits = 0;
    @(posedge clk);
    #1;
    regs_req_valid = 1'b1;
    regs_req_write = write;
    regs_req_addr  = 8'(word);
    regs_req_wdata = wdata;
    @(posedge clk);
    #1;
    regs_req_valid = 1'b0;
    regs_req_addr  = 8'($urandom());
    regs_req_wdata = $urandom();
    forever begin
      @(negedge clk);
      if (slice_regs_ack === 1'b1) break;
      waits++;
      if (waits > MAX_WAIT) begin
        fail($sformatf("no answer to word %h", word));
        break;
      end
    end
    rdata = slice_regs_rdata;
    err   = slice_regs_err;
  endtask

  // Read a counter while events flow; its value must lie between the
  // model counts at the request and at the answer
  task automatic read_live(int word);
    logic [31:0] rdata;
    bit err;
    longint unsigned low = model.counts[word];
    longint unsigned high;
    bus_access(0, word, 0, rdata, err);
    high = model.counts[word];
    checked++;
    if (err) fail($sformatf("word %h answered with an error", word));
    if (rdata < 32'(low) || rdata > 32'(high)) begin
      fail($sformatf(
           "word %h read %0d during traffic, model between %0d and %0d", word, rdata, low, high));
    end
  endtask

  // Read a word with no traffic and compare exactly
  task automatic read_quiet(int word);
    logic [31:0] rdata;
    bit err;
    logic [31:0] expected;
    bus_access(0, word, 0, rdata, err);
    checked++;
    if (err !== !is_mapped(word)) fail($sformatf("word %h error %0b", word, err));
    if (!is_mapped(word)) return;
    if (is_counter(word)) expected = 32'(model.counts[word]);
    else if (word >= SREG_ERR_INFO && word <= SREG_ERR_LINE_HI) return;
    else expected = state_word(word);
    if (rdata !== expected) fail($sformatf("word %h read %h, model %h", word, rdata, expected));
  endtask

  task automatic check_log();
    logic [31:0] info;
    logic [31:0] loc;
    logic [31:0] line_lo;
    logic [31:0] line_hi;
    bit err;
    bus_access(0, SREG_ERR_INFO, 0, info, err);
    bus_access(0, SREG_ERR_LOC, 0, loc, err);
    bus_access(0, SREG_ERR_LINE_LO, 0, line_lo, err);
    bus_access(0, SREG_ERR_LINE_HI, 0, line_hi, err);
    checked++;
    if (!model.record_matches(info, loc, line_lo, line_hi)) begin
      fail($sformatf(
           "error log %h %h %h %h does not match the model (valid %0b overflow %0b)",
           info,
           loc,
           line_hi,
           line_lo,
           model.log_valid,
           model.overflow
           ));
    end
    if (err_event_pulses != model.event_cycles) begin
      fail($sformatf("%0d error event pulses, model %0d", err_event_pulses, model.event_cycles));
    end
  endtask

  // Stop traffic and let the pipeline drain
  task automatic quiesce();
    traffic = 0;
    error_traffic = 0;
    repeat (6) @(posedge clk);
  endtask

  task automatic check_all_quiet();
    for (int word = 0; word < 256; word++) read_quiet(word);
    check_log();
  endtask

  // Drive events and state every cycle
  always @(posedge clk) begin
    #1;
    if (traffic) begin
      for (int w = 0; w < NUM_EVENTS; w++) events[w] = ($urandom_range(99) < event_pct);
      ev_cls_hit  = NUM_CLASSES'($urandom()) & NUM_CLASSES'($urandom());
      ev_cls_miss = NUM_CLASSES'($urandom()) & NUM_CLASSES'($urandom());
      model.count_events(events, ev_cls_hit, ev_cls_miss);
      mbw_gnt_valid = ($urandom_range(99) < event_pct);
      mbw_gnt_cls = 4'($urandom());
      mbw_gnt_rd = 1'($urandom());
      mbw_gnt_wr = !mbw_gnt_rd || ($urandom_range(99) < 40);
      mbw_ask_cls = NUM_CLASSES'($urandom());
      mbw_allow = NUM_CLASSES'($urandom()) | NUM_CLASSES'($urandom());
      model.count_bandwidth(mbw_gnt_valid, mbw_gnt_cls, mbw_gnt_rd, mbw_gnt_wr, mbw_ask_cls,
                            mbw_allow);
      if ($urandom_range(99) < 5) begin
        occ_count[$urandom_range(NUM_CLASSES-1)*16+:16] = 16'($urandom());
        repl_escape_points = 12'($urandom());
        repl_winners = 32'($urandom());
      end
    end else begin
      events = '0;
      ev_cls_hit = '0;
      ev_cls_miss = '0;
      mbw_gnt_valid = 1'b0;
      mbw_gnt_cls = 4'($urandom());
      mbw_gnt_rd = 1'($urandom());
      mbw_gnt_wr = 1'($urandom());
      mbw_ask_cls = NUM_CLASSES'($urandom());
      mbw_allow = '1;
    end

    err_valid = '0;
    if ((error_traffic && $urandom_range(99) < 8) || forced_reports != 0) begin
      automatic err_record_t reports[$];
      automatic int reporting = (forced_reports != 0) ? forced_reports : $urandom_range(1, 3);
      for (int n = 0; n < reporting; n++) begin
        automatic int src = $urandom_range(NUM_SRC - 1);
        automatic err_record_t report;
        if (err_valid[src]) continue;
        report.kind = ($urandom_range(99) < 90) ? ERR_TYPE_W'($urandom_range(1, NUM_TYPES)) :
            ERR_TYPE_W'($urandom_range(NUM_TYPES + 1, 15));
        if ($urandom_range(99) < 3) report.kind = ERR_NONE;
        report.syn = ERR_SYN_W'($urandom());
        report.set = SET_W'($urandom());
        report.way = WAY_W'($urandom());
        report.line = {6'($urandom()), 32'($urandom())};
        err_valid[src] = 1'b1;
        err_type[src*ERR_TYPE_W+:ERR_TYPE_W] = report.kind;
        err_syn[src*ERR_SYN_W+:ERR_SYN_W] = report.syn;
        err_set[src*SET_W+:SET_W] = report.set;
        err_way[src*WAY_W+:WAY_W] = report.way;
        err_line[src*LINE_W+:LINE_W] = report.line;
        reports.push_back(report);
      end
      model.log_errors(reports);
      forced_reports = 0;
    end else begin
      err_type = {NUM_SRC{ERR_TYPE_W'($urandom())}};
      err_set  = $urandom();
      err_line = {$urandom(), $urandom()};
    end
  end

  // Count error event pulses
  always @(posedge clk) begin
    if (rst_n && slice_err_event === 1'b1) err_event_pulses++;
  end

  // Clear counters while events flow; the result lies in a known range
  task automatic clear_live();
    logic [31:0] rdata;
    bit err;
    longint unsigned at_request[NUM_EVENTS];
    longint unsigned at_answer[NUM_EVENTS];
    for (int w = 0; w < NUM_EVENTS; w++) at_request[w] = model.counts[event_word(w)];
    bus_access(1, SREG_CNT_CLEAR, 1, rdata, err);
    for (int w = 0; w < NUM_EVENTS; w++) at_answer[w] = model.counts[event_word(w)];
    quiesce();
    for (int w = 0; w < NUM_EVENTS; w++) begin
      automatic int word = event_word(w);
      bus_access(0, word, 0, rdata, err);
      checked++;
      if (rdata < 32'(model.counts[word] - at_answer[w]) ||
          rdata > 32'(model.counts[word] - at_request[w])) begin
        fail($sformatf(
             "counter %0h read %0d after a live clear, model between %0d and %0d",
             word,
             rdata,
             model.counts[word] - at_answer[w],
             model.counts[word] - at_request[w]
             ));
      end
      model.counts[word] = rdata;
    end
    model.clear_counters();
    bus_access(1, SREG_CNT_CLEAR, 1, rdata, err);
  endtask

  initial begin
    logic [31:0] rdata;
    bit err;
    int word;

    model = new();
    model.reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("tb_kl_sregs: test %s, %0d sets, %0d ways", test_name, NUM_SETS, NUM_WAYS);
    regs_req_valid = 1'b0;
    regs_req_write = 1'b0;
    regs_req_addr = '0;
    regs_req_wdata = '0;
    events = '0;
    ev_cls_hit = '0;
    ev_cls_miss = '0;
    mbw_gnt_valid = 1'b0;
    mbw_gnt_cls = '0;
    mbw_gnt_rd = 1'b0;
    mbw_gnt_wr = 1'b0;
    mbw_ask_cls = '0;
    mbw_allow = '1;
    occ_count = '0;
    repl_escape_points = '0;
    repl_winners = '0;
    err_valid = '0;
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Everything reads its reset value
    check_all_quiet();

    for (int round = 0; round < ROUNDS; round++) begin
      event_pct = (round % 3 == 0) ? 90 : 30;
      traffic = 1;
      error_traffic = 1;

      // Read counters and write read-only words while traffic flows
      repeat (60) begin
        word = $urandom_range(255);
        if (is_counter(word) && (word < SREG_ERR_CNT_BASE || word >= SREG_MBW_RD_BASE))
          read_live(word);
        else if (!is_mapped(word) || word == SREG_ESCAPE) begin
          bus_access(1, word, $urandom(), rdata, err);
          if (err !== !is_mapped(word)) fail($sformatf("write of word %h error %0b", word, err));
        end
      end

      if (round % 4 == 3) clear_live();
      quiesce();
      check_all_quiet();

      // Clear words need bit 0
      bus_access(1, SREG_CNT_CLEAR, 32'hFFFF_FFFE, rdata, err);
      bus_access(1, SREG_ERR_CLEAR, 32'hFFFF_FFFE, rdata, err);
      check_all_quiet();
      if (round % 2 == 1) begin
        bus_access(1, SREG_CNT_CLEAR, 1, rdata, err);
        model.clear_counters();
      end
      if (round % 3 == 2) begin
        bus_access(1, SREG_ERR_CLEAR, 1, rdata, err);
        model.clear_log();
      end
      check_all_quiet();

      // One error cycle after a clear, then a second one
      bus_access(1, SREG_ERR_CLEAR, 1, rdata, err);
      model.clear_log();
      for (int n = 0; n < 2; n++) begin
        @(posedge clk);
        forced_reports = $urandom_range(1, 3);
        quiesce();
        check_log();
      end
      $display("tb_kl_sregs: round %0d, %0d checks, %0d error cycles, %0d errors", round, checked,
               model.event_cycles, errors);
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// Register block unit testbench

`timescale 1ns / 1ps

module tb_kl_regs;

  parameter NUM_SLICES = 4;
  parameter NUM_SETS = 256;
  parameter NUM_WAYS = 8;
  parameter NUM_CORES = 16;
  parameter ACCESSES = 3000;

  `include "kl_params.vh"
  `include "kl_regmap.vh"

  localparam MAX_WAIT = 16;

  logic                            clk;
  logic                            rst_n;
  logic                            irq;
  logic [NUM_CLASSES*NUM_WAYS-1:0] cfg_way_mask;
  logic [       NUM_CLASSES*7-1:0] cfg_quota;
  logic [                     3:0] cfg_stash_class;
  logic [                     4:0] cfg_epoch_log2;
  logic                            cfg_scrub_enable;
  logic [                    15:0] cfg_scrub_interval;
  logic [        NUM_CLASSES*15-1:0] cfg_mbw;
  logic [          NUM_SLICES-1:0] regs_req_valid;
  logic                            regs_req_write;
  logic [                     7:0] regs_req_addr;
  logic [                    31:0] regs_req_wdata;
  logic [          NUM_SLICES-1:0] slice_regs_ack;
  logic [       NUM_SLICES*32-1:0] slice_regs_rdata;
  logic [          NUM_SLICES-1:0] slice_regs_err;
  logic [          NUM_SLICES-1:0] slice_init_done;
  logic [          NUM_SLICES-1:0] slice_err_event;

  tb_regs_apb_if apb (.clk(clk));

  // The maintenance engine is tested on its own; here it refuses every start

  kl_regs #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb.psel),
      .apb_penable       (apb.penable),
      .apb_pwrite        (apb.pwrite),
      .apb_paddr         (apb.paddr),
      .apb_pwdata        (apb.pwdata),
      .apb_pstrb         (apb.pstrb),
      .apb_pprot         (apb.pprot),
      .apb_pready        (apb.pready),
      .apb_prdata        (apb.prdata),
      .apb_pslverr       (apb.pslverr),
      .irq               (irq),
      .cfg_way_mask      (cfg_way_mask),
      .cfg_quota         (cfg_quota),
      .cfg_stash_class   (cfg_stash_class),
      .cfg_epoch_log2    (cfg_epoch_log2),
      .cfg_scrub_enable  (cfg_scrub_enable),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_mbw           (cfg_mbw),
      .regs_req_valid    (regs_req_valid),
      .regs_req_write    (regs_req_write),
      .regs_req_addr     (regs_req_addr),
      .regs_req_wdata    (regs_req_wdata),
      .slice_regs_ack    (slice_regs_ack),
      .slice_regs_rdata  (slice_regs_rdata),
      .slice_regs_err    (slice_regs_err),
      .slice_init_done   (slice_init_done),
      .slice_err_event   (slice_err_event),
      .regs_mnt_op       (),
      .regs_mnt_scope    (),
      .regs_mnt_set      (),
      .regs_mnt_way      (),
      .regs_mnt_slice    (),
      .regs_mnt_first    (),
      .regs_mnt_last     (),
      .regs_mnt_start    (),
      .regs_mnt_done_clear(),
      .regs_init_done    (),
      .mnt_refuse        (1'b1),
      .mnt_busy          (1'b0),
      .mnt_done          (1'b0),
      .mnt_done_event    (1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;

  // Report a mismatch
  function automatic void fail(string what);
    $error("%s", what);
    errors++;
  endfunction

  // A status bit set in the cycle in which it is cleared stays set
  a_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (dut.irq_set != '0) |=>
      ((dut.irq_status_q & $past(
      dut.irq_set
  )) == $past(
      dut.irq_set
  )))
  else fail("interrupt status event lost");

  // APB master
  class apb_agent;
    virtual tb_regs_apb_if vif;

    function new(virtual tb_regs_apb_if vif);
      this.vif = vif;
    endfunction

    task automatic idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endtask

    // One transfer; returns read data, error and access-phase wait states
    task automatic transfer(bit write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err, output int waits);
      @(posedge vif.clk);
      #1;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = wdata;
      vif.pstrb   = 4'($urandom());
      vif.pprot   = 3'($urandom());
      @(posedge vif.clk);
      #1 vif.penable = 1'b1;
      waits = 0;
      forever begin
        @(negedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > 64) begin
          fail($sformatf("transfer to %h never completed", addr));
          break;
        end
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      @(posedge vif.clk);
      #1 idle();
    endtask
  endclass

  // Slice end of the internal register bus
  class slice_responder;
    int index;
    logic [31:0] words[256];
    bit mapped[256];
    bit mute;
    bit busy;
    int requests;

    function new(int index);
      this.index = index;
      foreach (words[w]) begin
        words[w]  = $urandom();
        mapped[w] = ($urandom_range(99) < 70);
      end
    endfunction

    // Answer one request after a random delay
    task automatic serve(logic write, logic [7:0] addr, logic [31:0] wdata);
      int delay = $urandom_range(0, 9);
      requests++;
      busy = 1;
      if (mute) begin
        busy = 0;
        return;
      end
      repeat (delay) @(posedge clk);
      #1;
      slice_regs_ack[index] = 1'b1;
      slice_regs_err[index] = !mapped[addr];
      slice_regs_rdata[index*32+:32] = (write || !mapped[addr]) ? 32'($urandom()) : words[addr];
      if (write && mapped[addr]) words[addr] = wdata;
      @(posedge clk);
      #1;
      slice_regs_ack[index] = 1'b0;
      slice_regs_rdata[index*32+:32] = 32'($urandom());
      busy = 0;
    endtask
  endclass

  // Register map as the specification gives it
  class regmap_model;
    logic [NUM_WAYS-1:0] way_mask[NUM_CLASSES];
    logic [6:0] quota[NUM_CLASSES];
    logic [31:0] mbw[NUM_CLASSES];
    logic [3:0] stash_class;
    logic [4:0] epoch_log2;
    logic scrub_enable;
    logic [15:0] scrub_interval;
    logic [2:0] irq_enable;
    logic [2:0] irq_status;
    logic [3:0] mnt_ctrl;
    logic [31:0] mnt_setway;
    logic [31:0] mnt_start_lo;
    logic [31:0] mnt_start_hi;
    logic [31:0] mnt_end_lo;
    logic [31:0] mnt_end_hi;

    function void reset();
      foreach (way_mask[c]) way_mask[c] = '1;
      foreach (quota[c]) quota[c] = 61;
      foreach (mbw[c]) mbw[c] = 32'h0000_3FFF;
      stash_class = 0;
      epoch_log2 = 12;
      scrub_enable = 0;
      scrub_interval = 16'h0400;
      irq_enable = 0;
      irq_status = 0;
      mnt_ctrl = 0;
      mnt_setway = 0;
      mnt_start_lo = 0;
      mnt_start_hi = 0;
      mnt_end_lo = 0;
      mnt_end_hi = 0;
    endfunction

    function int log2(int value);
      int result = 0;
      while ((1 << result) < value) result++;
      return result;
    endfunction

    // Predict a global access; returns 0 for an unmapped address
    function bit global_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                               output logic [31:0] rdata, output bit err);
      int word = addr[15:2];
      int cls = addr[5:2];
      rdata = 0;
      err   = 0;
      if (addr >= 16'h0040 && addr < 16'h0080) begin
        rdata = 32'(way_mask[cls]);
        err   = write && (wdata[NUM_WAYS-1:0] == 0);
        if (write && !err) way_mask[cls] = wdata[NUM_WAYS-1:0];
        return 1;
      end
      if (addr >= 16'h0080 && addr < 16'h00C0) begin
        rdata = 32'(quota[cls]);
        err   = write && (wdata[6:0] < 1 || wdata[6:0] > 61);
        if (write && !err) quota[cls] = wdata[6:0];
        return 1;
      end
      if (addr >= 16'h00C0 && addr < 16'h0100) begin
        rdata = mbw[cls];
        if (write) mbw[cls] = wdata & 32'h0001_3FFF;
        return 1;
      end
      case (word)
        16'h0000 >> 2: rdata = 32'h4B4C4C43;
        16'h0004 >> 2: rdata = 32'h00010002;
        16'h0008 >> 2: rdata = {8'(log2(NUM_SETS)), 8'(NUM_CORES), 8'(NUM_WAYS), 8'(NUM_SLICES)};
        16'h0010 >> 2: rdata = {&slice_init_done, 31'(slice_init_done)};
        16'h0020 >> 2: rdata = 32'(irq_status);
        16'h0024 >> 2: begin
          rdata = 32'(irq_enable);
          if (write) irq_enable = wdata[2:0];
        end
        16'h0030 >> 2: begin
          rdata = 32'(stash_class);
          if (write) stash_class = wdata[3:0];
        end
        16'h0034 >> 2: begin
          rdata = 32'(epoch_log2);
          err   = write && (wdata[4:0] < 10 || wdata[4:0] > 16);
          if (write && !err) epoch_log2 = wdata[4:0];
        end
        16'h0038 >> 2: begin
          rdata = 32'(scrub_enable);
          if (write) scrub_enable = wdata[0];
        end
        16'h003C >> 2: begin
          rdata = 32'(scrub_interval);
          if (write) scrub_interval = wdata[15:0];
        end
        16'h0100 >> 2: begin
          rdata = 32'(mnt_ctrl);
          err   = write && wdata[31];
          if (write && !err) mnt_ctrl = wdata[3:0];
        end
        16'h0104 >> 2: rdata = 0;
        16'h0108 >> 2: begin
          rdata = mnt_setway;
          if (write) mnt_setway = wdata & 32'h070F_FFFF;
        end
        16'h0110 >> 2: begin
          rdata = mnt_start_lo;
          if (write) mnt_start_lo = wdata & 32'hFFFF_FFC0;
        end
        16'h0114 >> 2: begin
          rdata = mnt_start_hi;
          if (write) mnt_start_hi = wdata & 32'h0000_0FFF;
        end
        16'h0118 >> 2: begin
          rdata = mnt_end_lo;
          if (write) mnt_end_lo = wdata & 32'hFFFF_FFC0;
        end
        16'h011C >> 2: begin
          rdata = mnt_end_hi;
          if (write) mnt_end_hi = wdata & 32'h0000_0FFF;
        end
        default: return 0;
      endcase
      return 1;
    endfunction

    // Compare the broadcast configuration
    function void check_outputs();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (cfg_way_mask[c*NUM_WAYS+:NUM_WAYS] !== way_mask[c])
          fail($sformatf(
               "cfg_way_mask class %0d is %h, model %h",
               c,
               cfg_way_mask[c*NUM_WAYS+:NUM_WAYS],
               way_mask[c]
               ));
        if (cfg_quota[c*7+:7] !== quota[c])
          fail($sformatf("cfg_quota class %0d is %0d, model %0d", c, cfg_quota[c*7+:7], quota[c]));
        if (cfg_mbw[c*15+:15] !== {mbw[c][16], mbw[c][13:0]})
          fail($sformatf("cfg_mbw class %0d is %h, model %h", c, cfg_mbw[c*15+:15], mbw[c]));
      end
      if (cfg_stash_class !== stash_class) fail("cfg_stash_class differs");
      if (cfg_epoch_log2 !== epoch_log2) fail("cfg_epoch_log2 differs");
      if (cfg_scrub_enable !== scrub_enable) fail("cfg_scrub_enable differs");
      if (cfg_scrub_interval !== scrub_interval) fail("cfg_scrub_interval differs");
    endfunction
  endclass

  apb_agent agent;
  regmap_model model;
  slice_responder responders[NUM_SLICES];
  string test_name;
  int expected_slice;
  logic [7:0] expected_word;
  logic expected_write;
  logic [31:0] expected_wdata;
  int checked;
  bit reset_overlap;

  // Serve slice requests and check their routing
  always @(posedge clk) begin
    if (rst_n && regs_req_valid !== '0) begin
      if (!$onehot(regs_req_valid)) begin
        fail($sformatf("regs_req_valid %b is not one-hot", regs_req_valid));
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (regs_req_valid[s]) begin
          if (s != expected_slice || regs_req_addr !== expected_word ||
              regs_req_write !== expected_write ||
              (expected_write && regs_req_wdata !== expected_wdata)) begin
            fail($sformatf(
                 "slice request to %0d word %h write %0b, expected %0d word %h write %0b",
                 s,
                 regs_req_addr,
                 regs_req_write,
                 expected_slice,
                 expected_word,
                 expected_write
                 ));
          end
          if (responders[s].busy) fail($sformatf("second request to busy slice %0d", s));
          fork
            automatic int index = s;
            automatic logic write = regs_req_write;
            automatic logic [7:0] word = regs_req_addr;
            automatic logic [31:0] wdata = regs_req_wdata;
            responders[index].serve(write, word, wdata);
          join_none
        end
      end
    end
  end

  // Run one access against the model
  task automatic access (bit write, logic [15:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    logic [31:0] expected;
    bit err;
    bit expected_err;
    int waits;
    int window = int'(addr >> 10) - 4;
    bit in_window = (addr >= 16'h1000) && (window < NUM_SLICES);
    bit mapped;
    logic [7:0] word = addr[9:2];

    if (in_window) begin
      expected_slice = window;
      expected_word = word;
      expected_write = write;
      expected_wdata = wdata;
      mapped = !responders[window].mute;
      expected_err = responders[window].mute || !responders[window].mapped[word];
      expected = (write || expected_err) ? 32'd0 : responders[window].words[word];
    end else begin
      expected_slice = -1;
      mapped = model.global_access(write, addr, wdata, expected, expected_err);
      if (!mapped) expected_err = 1;
      if (write || !mapped) expected = 0;
    end

    agent.transfer(write, addr, wdata, rdata, err, waits);
    checked++;

    if (err !== expected_err) begin
      fail($sformatf(
           "%s %h: pslverr %0b, model %0b", write ? "write" : "read", addr, err, expected_err));
    end
    if (!write && !err && expected !== 'x && rdata !== expected) begin
      fail($sformatf("read %h gave %h, model %h", addr, rdata, expected));
    end
    if (!in_window && waits != 0 && !reset_overlap)
      fail($sformatf("global access %h waited %0d cycles", addr, waits));
    if (waits > MAX_WAIT) fail($sformatf("access %h waited %0d cycles", addr, waits));
    model.check_outputs();
  endtask

  // Random address, weighted toward mapped registers
  function automatic logic [15:0] random_addr();
    int pick = $urandom_range(99);
    logic [15:0] addr;
    if (pick < 25) addr = 16'h0040 + 16'($urandom_range(47) * 4);
    else if (pick < 45) addr = 16'($urandom_range(16'h011F));
    else if (pick < 85) addr = 16'h1000 + 16'($urandom_range(NUM_SLICES * 16'h400 + 16'h3FF));
    else addr = 16'($urandom());
    return addr;
  endfunction

  // Write data, often at the edges of the legal ranges
  function automatic logic [31:0] random_wdata(logic [15:0] addr);
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 32'($urandom_range(0, 64));
      2: return 32'($urandom_range(8, 18));
      3: return 32'h8000_0000 | 32'($urandom_range(15));
      default: return $urandom();
    endcase
  endfunction

  // Reset the block and the model
  task automatic apply_reset(int cycles, bit check = 1);
    #1 rst_n = 1'b0;
    model.reset();
    foreach (responders[s]) responders[s].busy = 0;
    slice_regs_ack = '0;
    repeat (cycles) @(posedge clk);
    #1;
    if (apb.pready !== 1'b0 || apb.pslverr !== 1'b0) fail("pready or pslverr high in reset");
    if (irq !== 1'b0) fail("irq high in reset");
    if (check) model.check_outputs();
    rst_n = 1'b1;
  endtask

  // Read every global register once
  task automatic read_all_globals();
    for (int addr = 0; addr < 16'h0120; addr += 4) access (0, 16'(addr), 0);
  endtask

  task automatic read_status(output logic [31:0] value);
    bit err;
    int waits;
    agent.transfer(0, 16'h0020, 0, value, err, waits);
  endtask

  // Interrupt sources, enables and write-one-to-clear
  task automatic run_irq();
    logic [31:0] status;
    logic [31:0] init_status;
    bit err;
    int waits;

    // Bring slices out of initialization one at a time
    for (int s = 0; s < NUM_SLICES; s++) begin
      agent.transfer(0, 16'h0010, 0, init_status, err, waits);
      if (init_status[31] !== 1'b0) fail("all-done set before every slice");
      #1 slice_init_done[s] = 1'b1;
      repeat (3) @(posedge clk);
      agent.transfer(0, 16'h0010, 0, init_status, err, waits);
      if (init_status[NUM_SLICES-1:0] !== slice_init_done) begin
        fail($sformatf("init status %h, slices %b", init_status, slice_init_done));
      end
    end
    if (init_status[31] !== 1'b1) fail("all-done not set");
    read_status(status);
    if (status[2:0] !== 3'b001) fail($sformatf("status %b after init", status[2:0]));
    if (irq !== 1'b0) fail("irq without enable");

    // Enable, then clear with a write of one
    access (1, 16'h0024, 32'h7);
    #1 if (irq !== 1'b1) fail("irq not raised by enabled status");
    access (1, 16'h0020, 32'h6);
    read_status(status);
    if (status[0] !== 1'b1) fail("status cleared by a write of zero");
    access (1, 16'h0020, 32'h1);
    read_status(status);
    if (status[2:0] !== 3'b000) fail($sformatf("status %b after clear", status[2:0]));
    #1 if (irq !== 1'b0) fail("irq still high after clear");

    // Error events from every slice
    for (int s = 0; s < NUM_SLICES; s++) begin
      @(posedge clk);
      #1 slice_err_event[s] = 1'b1;
      @(posedge clk);
      #1 slice_err_event[s] = 1'b0;
      repeat (2) @(posedge clk);
      read_status(status);
      if (status[2] !== 1'b1) fail($sformatf("error event of slice %0d not seen", s));
      #1 if (irq !== 1'b1) fail("irq not raised by an error");
      access (1, 16'h0024, 32'h3);
      #1 if (irq !== 1'b0) fail("irq high with the error enable off");
      access (1, 16'h0024, 32'h7);
      access (1, 16'h0020, 32'h4);
      read_status(status);
      if (status[2] !== 1'b0) fail("error status not cleared");
    end

    // A clear while events keep arriving leaves the bit set
    fork
      begin
        repeat (40) begin
          @(posedge clk);
          #1 slice_err_event[0] = ~slice_err_event[0];
        end
        #1 slice_err_event[0] = 1'b0;
      end
      begin
        repeat (5) access (1, 16'h0020, 32'h4);
      end
    join
    repeat (2) @(posedge clk);
    read_status(status);
    if (status[2] !== 1'b1) fail("error status lost while events kept arriving");
    #1 if (irq !== 1'b1) fail("irq not high with a pending error");
  endtask

  initial begin
    logic [15:0] addr;
    process transfer_proc;
    agent = new(apb);
    model = new();
    foreach (responders[s]) responders[s] = new(s);
    agent.idle();
    slice_regs_ack = '0;
    slice_regs_err = '0;
    slice_regs_rdata = '0;
    slice_init_done = '0;
    slice_err_event = '0;
    // Start high so that apply_reset gives asynchronous resets an edge from any start state
    rst_n = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("tb_kl_regs: test %s, %0d slices, %0d ways", test_name, NUM_SLICES, NUM_WAYS);
    apply_reset(4);

    case (test_name)
      "reset": begin
        read_all_globals();
        for (int s = 0; s < NUM_SLICES; s++) begin
          access (0, 16'h1000 + 16'(s * 16'h400), 0);
        end
        access (0, 16'h1000 + 16'(NUM_SLICES * 16'h400), 0);
      end

      "irq": run_irq();

      "timeout": begin
        responders[NUM_SLICES-1].mute = 1;
        for (int n = 0; n < 50; n++) begin
          access ($urandom_range(1), 16'h1000 + 16'($urandom_range(NUM_SLICES * 256 - 1) * 4),
                  $urandom());
        end
      end

      "reset_mid": begin
        for (int n = 0; n < 40; n++) begin
          // Reset in the middle of a slice access, then use the block at once
          fork
            begin
              logic [31:0] rdata;
              bit err;
              int waits;
              transfer_proc  = process::self();
              expected_slice = 0;
              expected_word  = 8'h00;
              expected_write = 1'b0;
              agent.transfer(0, 16'h1000, 0, rdata, err, waits);
            end
          join_none
          repeat ($urandom_range(2, 5)) @(posedge clk);
          if (transfer_proc.status() != process::FINISHED) transfer_proc.kill();
          apply_reset($urandom_range(1, 3));
          agent.idle();
          access (1, 16'h0040 + 16'($urandom_range(15) * 4), 32'($urandom_range(1, 255)));
          access (0, 16'h0034, 0);
          for (int s = 0; s < NUM_SLICES; s++) responders[s].busy = 0;
          repeat (12) @(posedge clk);
        end
      end

      "reset_setup": begin
        reset_overlap = 1;
        for (int n = 0; n < 60; n++) begin
          // Set up a transfer while reset is still asserted
          fork
            apply_reset($urandom_range(1, 4), 0);
            begin
              @(posedge clk);
              addr = (n % 2 == 0) ? random_addr() :
                  16'h1000 + 16'($urandom_range(NUM_SLICES * 256 - 1) * 4);
              access ($urandom_range(1), addr, random_wdata(addr));
            end
          join
          repeat ($urandom_range(0, 3)) @(posedge clk);
        end
      end

      default: begin
        for (int n = 0; n < ACCESSES; n++) begin
          addr = random_addr();
          access ($urandom_range(1), addr, random_wdata(addr));
          if (n % 500 == 0) $display("tb_kl_regs: access %0d, %0d errors", n, errors);
        end
        read_all_globals();
      end
    endcase

    $display("tb_kl_regs: %0d accesses checked", checked);
    if (checked == 0) fail("no access checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

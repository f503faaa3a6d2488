// Maintenance control unit testbench

`timescale 1ns / 1ps

module tb_kl_mnt;

  parameter NUM_SLICES = 4;
  parameter NUM_SETS = 256;
  parameter NUM_WAYS = 8;
  parameter NUM_CORES = 16;

  `include "kl_params.vh"
  `include "kl_regmap.vh"

  logic                            clk;
  logic                            rst_n;
  logic                            irq;
  logic [NUM_CLASSES*NUM_WAYS-1:0] cfg_way_mask;
  logic [       NUM_CLASSES*7-1:0] cfg_quota;
  logic [                     3:0] cfg_stash_class;
  logic [                     4:0] cfg_epoch_log2;
  logic                            cfg_scrub_enable;
  logic [                    15:0] cfg_scrub_interval;
  logic [          NUM_SLICES-1:0] regs_req_valid;
  logic                            regs_req_write;
  logic [                     7:0] regs_req_addr;
  logic [                    31:0] regs_req_wdata;
  logic [          NUM_SLICES-1:0] slice_init_done;
  logic [                     1:0] regs_mnt_op;
  logic [                     1:0] regs_mnt_scope;
  logic [                    15:0] regs_mnt_set;
  logic [                     3:0] regs_mnt_way;
  logic [                     2:0] regs_mnt_slice;
  logic [                    37:0] regs_mnt_first;
  logic [                    37:0] regs_mnt_last;
  logic                            regs_mnt_start;
  logic                            regs_mnt_done_clear;
  logic                            regs_init_done;
  logic                            mnt_refuse;
  logic                            mnt_busy;
  logic                            mnt_done;
  logic                            mnt_done_event;
  logic [          NUM_SLICES-1:0] mnt_req_valid;
  logic [                     1:0] mnt_req_op;
  logic [                     1:0] mnt_req_scope;
  logic [               SET_W-1:0] mnt_req_set;
  logic [               WAY_W-1:0] mnt_req_way;
  logic [                    37:0] mnt_req_first;
  logic [                    37:0] mnt_req_last;
  logic [          NUM_SLICES-1:0] slice_mnt_done;

  tb_regs_apb_if apb (.clk(clk));

  kl_regs #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (apb.psel),
      .apb_penable        (apb.penable),
      .apb_pwrite         (apb.pwrite),
      .apb_paddr          (apb.paddr),
      .apb_pwdata         (apb.pwdata),
      .apb_pstrb          (apb.pstrb),
      .apb_pprot          (apb.pprot),
      .apb_pready         (apb.pready),
      .apb_prdata         (apb.prdata),
      .apb_pslverr        (apb.pslverr),
      .irq                (irq),
      .cfg_way_mask       (cfg_way_mask),
      .cfg_quota          (cfg_quota),
      .cfg_stash_class    (cfg_stash_class),
      .cfg_epoch_log2     (cfg_epoch_log2),
      .cfg_scrub_enable   (cfg_scrub_enable),
      .cfg_scrub_interval (cfg_scrub_interval),
      .cfg_mbw            (),
      .regs_req_valid     (regs_req_valid),
      .regs_req_write     (regs_req_write),
      .regs_req_addr      (regs_req_addr),
      .regs_req_wdata     (regs_req_wdata),
      .slice_regs_ack     ('0),
      .slice_regs_rdata   ('0),
      .slice_regs_err     ('0),
      .slice_init_done    (slice_init_done),
      .slice_err_event    ('0),
      .regs_mnt_op        (regs_mnt_op),
      .regs_mnt_scope     (regs_mnt_scope),
      .regs_mnt_set       (regs_mnt_set),
      .regs_mnt_way       (regs_mnt_way),
      .regs_mnt_slice     (regs_mnt_slice),
      .regs_mnt_first     (regs_mnt_first),
      .regs_mnt_last      (regs_mnt_last),
      .regs_mnt_start     (regs_mnt_start),
      .regs_mnt_done_clear(regs_mnt_done_clear),
      .regs_init_done     (regs_init_done),
      .mnt_refuse         (mnt_refuse),
      .mnt_busy           (mnt_busy),
      .mnt_done           (mnt_done),
      .mnt_done_event     (mnt_done_event)
  );

  kl_mnt #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (regs_init_done),
      .regs_mnt_op        (regs_mnt_op),
      .regs_mnt_scope     (regs_mnt_scope),
      .regs_mnt_set       (regs_mnt_set),
      .regs_mnt_way       (regs_mnt_way),
      .regs_mnt_slice     (regs_mnt_slice),
      .regs_mnt_first     (regs_mnt_first),
      .regs_mnt_last      (regs_mnt_last),
      .regs_mnt_start     (regs_mnt_start),
      .regs_mnt_done_clear(regs_mnt_done_clear),
      .mnt_refuse         (mnt_refuse),
      .mnt_busy           (mnt_busy),
      .mnt_done           (mnt_done),
      .mnt_done_event     (mnt_done_event),
      .mnt_req_valid      (mnt_req_valid),
      .mnt_req_op         (mnt_req_op),
      .mnt_req_scope      (mnt_req_scope),
      .mnt_req_set        (mnt_req_set),
      .mnt_req_way        (mnt_req_way),
      .mnt_req_first      (mnt_req_first),
      .mnt_req_last       (mnt_req_last),
      .slice_mnt_done     (slice_mnt_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int checked;
  longint cyc;

  always @(posedge clk) cyc <= cyc + 1;
  logic [NUM_SLICES-1:0] started;
  int finish_delay[NUM_SLICES];

  function automatic void fail(string what);
    $error("%s", what);
    errors++;
  endfunction

  // One APB transfer
  task automatic transfer(bit write, logic [15:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output bit err);
    @(posedge clk);
    #1;
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = wdata;
    apb.pstrb = 4'hF;
    apb.pprot = 3'd0;
    @(posedge clk);
    #1;
    apb.penable = 1'b1;
    do @(posedge clk); while (apb.pready !== 1'b1);
    rdata = apb.prdata;
    err   = apb.pslverr;
    #1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic write_expect(logic [15:0] addr, logic [31:0] wdata, bit want_err, string what);
    logic [31:0] rdata;
    bit err;
    transfer(1, addr, wdata, rdata, err);
    checked++;
    if (err !== want_err) fail($sformatf("%s: pslverr %0b, expected %0b", what, err, want_err));
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] rdata;
    bit err;
    transfer(0, addr, 0, rdata, err);
    checked++;
    if (err || rdata !== want) fail($sformatf("%s: read %h, expected %h", what, rdata, want));
  endtask

  // Slices finish their part a given number of cycles after they get it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= '0;
      slice_mnt_done <= '0;
    end else begin
      slice_mnt_done <= '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (mnt_req_valid[s]) started[s] <= 1'b1;
        else if (started[s] && finish_delay[s] > 0) finish_delay[s]--;
        else if (started[s]) begin
          started[s] <= 1'b0;
          slice_mnt_done[s] <= 1'b1;
        end
      end
    end
  end

  // Run one operation and check busy, done and the interrupt
  task automatic run_op(logic [31:0] ctrl, logic [NUM_SLICES-1:0] expect_slices, string what);
    logic [31:0] rdata;
    bit err;
    int longest;
    int cycles;
    longint start_cyc;
    longest = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      finish_delay[s] = $urandom_range(2, 40);
      if (expect_slices[s] && finish_delay[s] > longest) longest = finish_delay[s];
    end
    start_cyc = cyc;
    write_expect(REG_MNT_CTRL, ctrl, 0, what);
    read_expect(REG_MNT_STATUS, 32'd1, {what, ": busy after the start"});
    write_expect(REG_MNT_CTRL, ctrl, 1, {what, ": second start while busy"});
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (started != '0 && (started & ~expect_slices) != '0)
        fail($sformatf("%s: slices %b started, expected %b", what, started, expect_slices));
    end while (!mnt_done && cycles < 400);
    if (!mnt_done) fail({what, ": no done"});
    if (cyc - start_cyc < longest)
      fail($sformatf(
           "%s: done %0d cycles after the start, before the slowest slice", what, cyc - start_cyc));
    if (started != '0) fail($sformatf("%s: done with slices %b still working", what, started));
    read_expect(REG_MNT_STATUS, 32'd2, {what, ": done"});
    transfer(0, REG_IRQ_STATUS, 0, rdata, err);
    if (!rdata[IRQ_MNT_DONE_BIT]) fail({what, ": interrupt status bit 1 not set"});
    write_expect(REG_IRQ_STATUS, 1 << IRQ_MNT_DONE_BIT, 0, {what, ": interrupt clear"});
    write_expect(REG_MNT_STATUS, 1 << MNT_DONE_BIT, 0, {what, ": done clear"});
    read_expect(REG_MNT_STATUS, 32'd0, {what, ": status after the clear"});
  endtask

  initial begin
    logic [NUM_SLICES-1:0] all_slices;
    all_slices = '1;
    errors = 0;
    checked = 0;
    cyc = 0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    slice_init_done = '0;
    for (int s = 0; s < NUM_SLICES; s++) finish_delay[s] = 0;
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Refused during the initialization sweep
    $display("tb_kl_mnt: starts during the sweep");
    write_expect(REG_MNT_CTRL, 32'h8000_0007, 1, "start during the sweep");
    read_expect(REG_MNT_STATUS, 32'd0, "status during the sweep");
    slice_init_done = '1;
    repeat (3) @(posedge clk);

    // Reserved and out-of-range fields
    $display("tb_kl_mnt: refused starts");
    write_expect(REG_MNT_CTRL, 32'h8000_0004, 1, "op 0");
    write_expect(REG_MNT_CTRL, 32'h8000_000D, 1, "scope 3");
    if (NUM_SETS < 65536) begin
      write_expect(REG_MNT_SETWAY, 32'(NUM_SETS), 0, "set/way register");
      write_expect(REG_MNT_CTRL, 32'h8000_0001, 1, "set outside the build");
    end
    if (NUM_WAYS < 16) begin
      write_expect(REG_MNT_SETWAY, 32'(NUM_WAYS) << 16, 0, "set/way register");
      write_expect(REG_MNT_CTRL, 32'h8000_0001, 1, "way outside the build");
    end
    if (NUM_SLICES < 8) begin
      write_expect(REG_MNT_SETWAY, 32'(NUM_SLICES) << 24, 0, "set/way register");
      write_expect(REG_MNT_CTRL, 32'h8000_0001, 1, "slice outside the build");
    end
    write_expect(REG_MNT_START_LO, 32'h0000_1000, 0, "range start");
    write_expect(REG_MNT_END_LO, 32'h0000_0FC0, 0, "range end");
    write_expect(REG_MNT_CTRL, 32'h8000_000B, 1, "range ending below its start");
    read_expect(REG_MNT_CTRL, 32'd0, "op and scope after refused starts");
    write_expect(REG_MNT_CTRL, 32'h0000_000F, 0, "fields without a start");
    read_expect(REG_MNT_CTRL, 32'h0000_000F, "op and scope stored without a start");

    // Accepted operations
    $display("tb_kl_mnt: operations");
    for (int n = 0; n < 12; n++) begin
      int slice;
      slice = $urandom_range(NUM_SLICES - 1);
      write_expect(REG_MNT_SETWAY, (32'(slice) << 24) | (32'($urandom_range(NUM_WAYS - 1
                   )) << 16) | 32'($urandom_range(NUM_SETS - 1)), 0, "set/way register");
      run_op(32'h8000_0000 | 32'($urandom_range(1, 3)), 1 << slice, "set/way operation");
      run_op(32'h8000_0004 | 32'($urandom_range(1, 3)), all_slices, "all operation");
      write_expect(REG_MNT_END_LO, 32'h0000_2000, 0, "range end");
      run_op(32'h8000_0008 | 32'($urandom_range(1, 3)), all_slices, "range operation");
    end

    // Reset in the middle of an operation
    $display("tb_kl_mnt: reset while busy");
    for (int s = 0; s < NUM_SLICES; s++) finish_delay[s] = 100;
    write_expect(REG_MNT_CTRL, 32'h8000_0005, 0, "start before reset");
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    read_expect(REG_MNT_STATUS, 32'd0, "status after reset");
    if (mnt_busy !== 1'b0) fail("busy after reset");

    $display("tb_kl_mnt: %0d transfers checked", checked);
    if (checked == 0) fail("nothing checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

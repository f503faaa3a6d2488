// Top-level testbench

module kl_tb #(
    parameter NUM_SLICES = 2,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4
);
  import kl_tb_pkg::*;
  import kl_test_pkg::*;

  `include "kl_msg.vh"

  logic clk;

  // Clock
  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  kl_sys_if u_sys_if (.clk(clk));
  // Enter reset through a falling edge before the first clock edge. A reset
  // that starts low has no edge, and the flops behind it would keep their
  // random start values until the first clock edge.
  initial begin
    u_sys_if.rst_n = 1'b1;
    #(CLK_PERIOD / 4) u_sys_if.rst_n = 1'b0;
  end

  // Flattened core ports
  logic [       NUM_CORES-1:0] core_req_valid;
  logic [ NUM_CORES*REQ_W-1:0] core_req_flit;
  logic [       NUM_CORES-1:0] core_req_credit;
  logic [       NUM_CORES-1:0] core_ursp_valid;
  logic [NUM_CORES*URSP_W-1:0] core_ursp_flit;
  logic [       NUM_CORES-1:0] core_ursp_credit;
  logic [       NUM_CORES-1:0] core_udat_valid;
  logic [NUM_CORES*UDAT_W-1:0] core_udat_flit;
  logic [       NUM_CORES-1:0] core_udat_credit;
  logic [       NUM_CORES-1:0] core_snp_valid;
  logic [ NUM_CORES*SNP_W-1:0] core_snp_flit;
  logic [       NUM_CORES-1:0] core_snp_credit;
  logic [       NUM_CORES-1:0] core_drsp_valid;
  logic [NUM_CORES*DRSP_W-1:0] core_drsp_flit;
  logic [       NUM_CORES-1:0] core_drsp_credit;
  logic [       NUM_CORES-1:0] core_ddat_valid;
  logic [NUM_CORES*DDAT_W-1:0] core_ddat_flit;
  logic [       NUM_CORES-1:0] core_ddat_credit;

  // Flattened memory ports
  logic [      NUM_SLICES-1:0] mem_arvalid;
  logic [      NUM_SLICES-1:0] mem_arready;
  logic [    NUM_SLICES*6-1:0] mem_arid;
  logic [   NUM_SLICES*44-1:0] mem_araddr;
  logic [    NUM_SLICES*8-1:0] mem_arlen;
  logic [    NUM_SLICES*3-1:0] mem_arsize;
  logic [    NUM_SLICES*2-1:0] mem_arburst;
  logic [      NUM_SLICES-1:0] mem_rvalid;
  logic [      NUM_SLICES-1:0] mem_rready;
  logic [    NUM_SLICES*6-1:0] mem_rid;
  logic [  NUM_SLICES*256-1:0] mem_rdata;
  logic [    NUM_SLICES*2-1:0] mem_rresp;
  logic [      NUM_SLICES-1:0] mem_rlast;
  logic [      NUM_SLICES-1:0] mem_awvalid;
  logic [      NUM_SLICES-1:0] mem_awready;
  logic [    NUM_SLICES*6-1:0] mem_awid;
  logic [   NUM_SLICES*44-1:0] mem_awaddr;
  logic [    NUM_SLICES*8-1:0] mem_awlen;
  logic [    NUM_SLICES*3-1:0] mem_awsize;
  logic [    NUM_SLICES*2-1:0] mem_awburst;
  logic [      NUM_SLICES-1:0] mem_wvalid;
  logic [      NUM_SLICES-1:0] mem_wready;
  logic [  NUM_SLICES*256-1:0] mem_wdata;
  logic [   NUM_SLICES*32-1:0] mem_wstrb;
  logic [      NUM_SLICES-1:0] mem_wlast;
  logic [      NUM_SLICES-1:0] mem_bvalid;
  logic [      NUM_SLICES-1:0] mem_bready;
  logic [    NUM_SLICES*6-1:0] mem_bid;
  logic [    NUM_SLICES*2-1:0] mem_bresp;

  // Stash port, driven by the tests that use it
  kl_stash_if u_stash_if (.clk(clk));

  logic irq;

  assign u_sys_if.irq = irq;

  // Per-core interfaces
  virtual kl_core_if core_vifs[NUM_CORES];
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    kl_core_if u_core_if (.clk(clk));

    assign core_req_valid[c] = u_core_if.req_valid;
    assign core_req_flit[c*REQ_W+:REQ_W] = u_core_if.req_flit;
    assign u_core_if.req_credit = core_req_credit[c];
    assign core_ursp_valid[c] = u_core_if.ursp_valid;
    assign core_ursp_flit[c*URSP_W+:URSP_W] = u_core_if.ursp_flit;
    assign u_core_if.ursp_credit = core_ursp_credit[c];
    assign core_udat_valid[c] = u_core_if.udat_valid;
    assign core_udat_flit[c*UDAT_W+:UDAT_W] = u_core_if.udat_flit;
    assign u_core_if.udat_credit = core_udat_credit[c];
    assign u_core_if.snp_valid = core_snp_valid[c];
    assign u_core_if.snp_flit = core_snp_flit[c*SNP_W+:SNP_W];
    assign core_snp_credit[c] = u_core_if.snp_credit;
    assign u_core_if.drsp_valid = core_drsp_valid[c];
    assign u_core_if.drsp_flit = core_drsp_flit[c*DRSP_W+:DRSP_W];
    assign core_drsp_credit[c] = u_core_if.drsp_credit;
    assign u_core_if.ddat_valid = core_ddat_valid[c];
    assign u_core_if.ddat_flit = core_ddat_flit[c*DDAT_W+:DDAT_W];
    assign core_ddat_credit[c] = u_core_if.ddat_credit;

    initial core_vifs[c] = u_core_if;
  end

  // Per-slice memory interfaces and probes
  virtual kl_mem_if   mem_vifs  [NUM_SLICES];
  virtual kl_probe_if probe_vifs[NUM_SLICES];
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    kl_mem_if u_mem_if (.clk(clk));
    kl_probe_if u_probe_if (.clk(clk));

    assign u_mem_if.arvalid = mem_arvalid[s];
    assign mem_arready[s] = u_mem_if.arready;
    assign u_mem_if.arid = mem_arid[s*6+:6];
    assign u_mem_if.araddr = mem_araddr[s*44+:44];
    assign u_mem_if.arlen = mem_arlen[s*8+:8];
    assign u_mem_if.arsize = mem_arsize[s*3+:3];
    assign u_mem_if.arburst = mem_arburst[s*2+:2];
    assign mem_rvalid[s] = u_mem_if.rvalid;
    assign u_mem_if.rready = mem_rready[s];
    assign mem_rid[s*6+:6] = u_mem_if.rid;
    assign mem_rdata[s*256+:256] = u_mem_if.rdata;
    assign mem_rresp[s*2+:2] = u_mem_if.rresp;
    assign mem_rlast[s] = u_mem_if.rlast;
    assign u_mem_if.awvalid = mem_awvalid[s];
    assign mem_awready[s] = u_mem_if.awready;
    assign u_mem_if.awid = mem_awid[s*6+:6];
    assign u_mem_if.awaddr = mem_awaddr[s*44+:44];
    assign u_mem_if.awlen = mem_awlen[s*8+:8];
    assign u_mem_if.awsize = mem_awsize[s*3+:3];
    assign u_mem_if.awburst = mem_awburst[s*2+:2];
    assign u_mem_if.wvalid = mem_wvalid[s];
    assign mem_wready[s] = u_mem_if.wready;
    assign u_mem_if.wdata = mem_wdata[s*256+:256];
    assign u_mem_if.wstrb = mem_wstrb[s*32+:32];
    assign u_mem_if.wlast = mem_wlast[s];
    assign mem_bvalid[s] = u_mem_if.bvalid;
    assign u_mem_if.bready = mem_bready[s];
    assign mem_bid[s*6+:6] = u_mem_if.bid;
    assign mem_bresp[s*2+:2] = u_mem_if.bresp;

    // Observation points inside the slice. A netlist keeps only the ports of
    // the probed units, which a monitor of its own reads.
`ifdef KL_GATE
    kl_gate_mon #(
        .NUM_SLICES(NUM_SLICES),
        .NUM_SETS  (NUM_SETS),
        .NUM_WAYS  (NUM_WAYS),
        .NUM_CORES (NUM_CORES)
    ) u_gate_mon (
        .clk(clk)
    );
    `define KL_MON u_gate_mon.u_mon_slice
`else
    `define KL_MON dut.g_slice[s].u_slice.u_mon_slice
`endif
    assign u_probe_if.adm_valid = `KL_MON.adm_valid;
    assign u_probe_if.adm_trk = `KL_MON.adm_trk;
    assign u_probe_if.adm_op = `KL_MON.adm_op;
    assign u_probe_if.adm_line = `KL_MON.adm_line;
    assign u_probe_if.adm_cls = `KL_MON.adm_cls;
    assign u_probe_if.adm_core = `KL_MON.adm_core;
    assign u_probe_if.adm_rid = `KL_MON.adm_rid;
    assign u_probe_if.adm_reent = `KL_MON.adm_reent;
    assign u_probe_if.res_valid = `KL_MON.res_valid;
    assign u_probe_if.res_trk = `KL_MON.res_trk;
    assign u_probe_if.res_kind = `KL_MON.res_kind;
    assign u_probe_if.res_way = `KL_MON.res_way;
    assign u_probe_if.res_vic_valid = `KL_MON.res_vic_valid;
    assign u_probe_if.res_vic_line = `KL_MON.res_vic_line;
    assign u_probe_if.retire_valid = `KL_MON.retire_valid;
    assign u_probe_if.retire_trk = `KL_MON.retire_trk;
    assign u_probe_if.vic_gone = `KL_MON.vic_gone;

    // Maintenance probes
    assign u_probe_if.walk_adm_valid = `KL_MON.walk_adm_valid;
    assign u_probe_if.walk_adm_op = `KL_MON.walk_adm_op;
    assign u_probe_if.walk_adm_line = `KL_MON.walk_adm_line;
    assign u_probe_if.walk_res_valid = `KL_MON.walk_res_valid;
    assign u_probe_if.walk_res_way = `KL_MON.walk_res_way;
    assign u_probe_if.walk_res_act = `KL_MON.walk_res_act;

    // Memory bandwidth probes
    assign u_probe_if.mbw_gnt_valid = `KL_MON.mbw_gnt_valid;
    assign u_probe_if.mbw_gnt_cls = `KL_MON.mbw_gnt_cls;
    assign u_probe_if.mbw_gnt_rd = `KL_MON.mbw_gnt_rd;
    assign u_probe_if.mbw_gnt_wr = `KL_MON.mbw_gnt_wr;
    assign u_probe_if.mbw_gnt_trk = `KL_MON.mbw_gnt_trk;
    assign u_probe_if.mbw_allow = `KL_MON.mbw_allow;
    assign u_probe_if.mbw_ask_cls = `KL_MON.mbw_ask_cls;
    `undef KL_MON

    initial begin
      mem_vifs[s]   = u_mem_if;
      probe_vifs[s] = u_probe_if;
    end
  end

  kl_apb_if u_apb_if (.clk(clk));

  // Bit flips in the tag array of slice 0, requested by the tests
  kl_fault_if u_fault_if ();
  kl_tag_fault #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_tag_fault (
      .clk  (clk),
      .fault(u_fault_if)
  );

  // A netlist is built at one size and takes no parameters
`ifdef KL_GATE
  `define KL_DUT_PARAMETERS
`else
  `define KL_DUT_PARAMETERS \
      .NUM_SLICES(NUM_SLICES), .NUM_SETS(NUM_SETS), .NUM_WAYS(NUM_WAYS), .NUM_CORES(NUM_CORES)
`endif
  kl_llc #(`KL_DUT_PARAMETERS) dut (
      .clk             (clk),
      .rst_n           (u_sys_if.rst_n),
      .core_req_valid  (core_req_valid),
      .core_req_flit   (core_req_flit),
      .core_req_credit (core_req_credit),
      .core_ursp_valid (core_ursp_valid),
      .core_ursp_flit  (core_ursp_flit),
      .core_ursp_credit(core_ursp_credit),
      .core_udat_valid (core_udat_valid),
      .core_udat_flit  (core_udat_flit),
      .core_udat_credit(core_udat_credit),
      .core_snp_valid  (core_snp_valid),
      .core_snp_flit   (core_snp_flit),
      .core_snp_credit (core_snp_credit),
      .core_drsp_valid (core_drsp_valid),
      .core_drsp_flit  (core_drsp_flit),
      .core_drsp_credit(core_drsp_credit),
      .core_ddat_valid (core_ddat_valid),
      .core_ddat_flit  (core_ddat_flit),
      .core_ddat_credit(core_ddat_credit),
      .mem_arvalid     (mem_arvalid),
      .mem_arready     (mem_arready),
      .mem_arid        (mem_arid),
      .mem_araddr      (mem_araddr),
      .mem_arlen       (mem_arlen),
      .mem_arsize      (mem_arsize),
      .mem_arburst     (mem_arburst),
      .mem_rvalid      (mem_rvalid),
      .mem_rready      (mem_rready),
      .mem_rid         (mem_rid),
      .mem_rdata       (mem_rdata),
      .mem_rresp       (mem_rresp),
      .mem_rlast       (mem_rlast),
      .mem_awvalid     (mem_awvalid),
      .mem_awready     (mem_awready),
      .mem_awid        (mem_awid),
      .mem_awaddr      (mem_awaddr),
      .mem_awlen       (mem_awlen),
      .mem_awsize      (mem_awsize),
      .mem_awburst     (mem_awburst),
      .mem_wvalid      (mem_wvalid),
      .mem_wready      (mem_wready),
      .mem_wdata       (mem_wdata),
      .mem_wstrb       (mem_wstrb),
      .mem_wlast       (mem_wlast),
      .mem_bvalid      (mem_bvalid),
      .mem_bready      (mem_bready),
      .mem_bid         (mem_bid),
      .mem_bresp       (mem_bresp),
      .stash_awvalid   (u_stash_if.awvalid),
      .stash_awready   (u_stash_if.awready),
      .stash_awid      (u_stash_if.awid),
      .stash_awaddr    (u_stash_if.awaddr),
      .stash_awlen     (u_stash_if.awlen),
      .stash_awsize    (u_stash_if.awsize),
      .stash_awburst   (u_stash_if.awburst),
      .stash_awuser    (u_stash_if.awuser),
      .stash_wvalid    (u_stash_if.wvalid),
      .stash_wready    (u_stash_if.wready),
      .stash_wdata     (u_stash_if.wdata),
      .stash_wstrb     (u_stash_if.wstrb),
      .stash_wlast     (u_stash_if.wlast),
      .stash_bvalid    (u_stash_if.bvalid),
      .stash_bready    (u_stash_if.bready),
      .stash_bid       (u_stash_if.bid),
      .stash_bresp     (u_stash_if.bresp),
      .stash_arvalid   (u_stash_if.arvalid),
      .stash_arready   (u_stash_if.arready),
      .stash_arid      (u_stash_if.arid),
      .stash_araddr    (u_stash_if.araddr),
      .stash_arlen     (u_stash_if.arlen),
      .stash_arsize    (u_stash_if.arsize),
      .stash_arburst   (u_stash_if.arburst),
      .stash_rvalid    (u_stash_if.rvalid),
      .stash_rready    (u_stash_if.rready),
      .stash_rid       (u_stash_if.rid),
      .stash_rdata     (u_stash_if.rdata),
      .stash_rresp     (u_stash_if.rresp),
      .stash_rlast     (u_stash_if.rlast),
      .apb_psel        (u_apb_if.psel),
      .apb_penable     (u_apb_if.penable),
      .apb_pwrite      (u_apb_if.pwrite),
      .apb_paddr       (u_apb_if.paddr),
      .apb_pwdata      (u_apb_if.pwdata),
      .apb_pstrb       (u_apb_if.pstrb),
      .apb_pprot       (u_apb_if.pprot),
      .apb_pready      (u_apb_if.pready),
      .apb_prdata      (u_apb_if.prdata),
      .apb_pslverr     (u_apb_if.pslverr),
      .irq             (irq)
  );
  `undef KL_DUT_PARAMETERS

  // Functional coverage of the test plan
  kl_cov_pkg::kl_cov cov;

  final if (cov != null) cov.report();

  // Build the environment and run the selected test
  initial begin
    kl_env env;
    kl_test_base test;
    string name;

    #(DRIVE_DELAY);
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env = new(NUM_SLICES, NUM_SETS, NUM_WAYS, NUM_CORES, u_sys_if, u_apb_if);
    env.set_stash(u_stash_if);
    kl_tag_injector::vif = u_fault_if;
    for (int c = 0; c < NUM_CORES; c++) env.add_core(c, core_vifs[c]);
    for (int s = 0; s < NUM_SLICES; s++) env.add_slice(s, mem_vifs[s], probe_vifs[s]);
    if ($test$plusargs("VERBOSE")) env.set_verbose(1);
    test = kl_make_test(name);
    if (test == null) begin
      $error("[TB] unknown test %s", name);
      $display("TEST FAILED");
      $finish;
    end
    $display("[TB] test %s, %0d slices, %0d sets, %0d ways, %0d cores", name, NUM_SLICES, NUM_SETS,
             NUM_WAYS, NUM_CORES);
    cov = new(env);

    // Sample coverage one unit before the models, so that it sees the
    // model state from before this cycle's updates
    fork
      env.run();
      forever begin
        @(posedge clk);
        #(SAMPLE_DELAY - 1);
        cov.sample(env.cyc + 1);
      end
    join_none
    test.run(env);
    test.wind_up();
    env.finish();
  end
endmodule

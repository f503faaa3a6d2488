// Known outputs after reset

module kl_chk_xprop #(
    parameter CORES  = 4,
    parameter SLICES = 1,
    parameter SNP_W  = 48,
    parameter DRSP_W = 16,
    parameter DDAT_W = 274,
    parameter SETTLE = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [       CORES-1:0] core_req_credit,
    input logic [       CORES-1:0] core_ursp_credit,
    input logic [       CORES-1:0] core_udat_credit,
    input logic [       CORES-1:0] core_snp_valid,
    input logic [ CORES*SNP_W-1:0] core_snp_flit,
    input logic [       CORES-1:0] core_drsp_valid,
    input logic [CORES*DRSP_W-1:0] core_drsp_flit,
    input logic [       CORES-1:0] core_ddat_valid,
    input logic [CORES*DDAT_W-1:0] core_ddat_flit,
    input logic [      SLICES-1:0] mem_arvalid,
    input logic [    SLICES*6-1:0] mem_arid,
    input logic [   SLICES*44-1:0] mem_araddr,
    input logic [    SLICES*8-1:0] mem_arlen,
    input logic [    SLICES*3-1:0] mem_arsize,
    input logic [    SLICES*2-1:0] mem_arburst,
    input logic [      SLICES-1:0] mem_rready,
    input logic [      SLICES-1:0] mem_awvalid,
    input logic [    SLICES*6-1:0] mem_awid,
    input logic [   SLICES*44-1:0] mem_awaddr,
    input logic [    SLICES*8-1:0] mem_awlen,
    input logic [    SLICES*3-1:0] mem_awsize,
    input logic [    SLICES*2-1:0] mem_awburst,
    input logic [      SLICES-1:0] mem_wvalid,
    input logic [  SLICES*256-1:0] mem_wdata,
    input logic [   SLICES*32-1:0] mem_wstrb,
    input logic [      SLICES-1:0] mem_wlast,
    input logic [      SLICES-1:0] mem_bready,
    input logic                    stash_awready,
    input logic                    stash_wready,
    input logic                    stash_bvalid,
    input logic [             7:0] stash_bid,
    input logic [             1:0] stash_bresp,
    input logic                    stash_arready,
    input logic                    stash_rvalid,
    input logic [             7:0] stash_rid,
    input logic [           255:0] stash_rdata,
    input logic [             1:0] stash_rresp,
    input logic                    stash_rlast,
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic                    apb_pready,
    input logic [            31:0] apb_prdata,
    input logic                    apb_pslverr,
    input logic                    irq
);

  localparam int REPORT_W = 512;

  // Count cycles since the end of reset, from 1 on the first edge
  int unsigned settled = 0;
  longint unsigned cycle = 0;
  longint unsigned checked = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) settled <= 0;
    else if (settled < SETTLE) settled <= settled + 1;
    if (rst_n !== 1'b1) cycle <= 0;
    else cycle <= cycle + 1;
    if (settled >= SETTLE) checked <= checked + 1;
  end

  // Locate unknown bits for the failure message
  function automatic int first_unknown(input logic [REPORT_W-1:0] value);
    for (int i = 0; i < REPORT_W; i++) if ($isunknown(value[i])) return i;
    return -1;
  endfunction

  function automatic int count_unknown(input logic [REPORT_W-1:0] value);
    int count = 0;
    for (int i = 0; i < REPORT_W; i++) if ($isunknown(value[i])) count++;
    return count;
  endfunction

  // One assertion per control port, so that a failure names it
  `define KL_KNOWN(port) \
  a_known_``port : assert property (@(posedge clk) disable iff (settled < SETTLE) !$isunknown(port)) \
  else $error("kl_chk_xprop: control output %s is unknown (%b) in %m", `"port`", port);

  `KL_KNOWN(core_req_credit)
  `KL_KNOWN(core_ursp_credit)
  `KL_KNOWN(core_udat_credit)
  `KL_KNOWN(core_snp_valid)
  `KL_KNOWN(core_drsp_valid)
  `KL_KNOWN(core_ddat_valid)
  `KL_KNOWN(mem_arvalid)
  `KL_KNOWN(mem_rready)
  `KL_KNOWN(mem_awvalid)
  `KL_KNOWN(mem_wvalid)
  `KL_KNOWN(mem_bready)
  `KL_KNOWN(stash_awready)
  `KL_KNOWN(stash_wready)
  `KL_KNOWN(stash_bvalid)
  `KL_KNOWN(stash_arready)
  `KL_KNOWN(stash_rvalid)
  `KL_KNOWN(apb_pready)
  `KL_KNOWN(apb_pslverr)
  `KL_KNOWN(irq)

  `undef KL_KNOWN

  // One assertion per payload field, checked in every cycle that its valid
  // is asserted. The message gives the lowest unknown bit within the field.
  `define KL_PAYLOAD(name, label, index, valid, field) \
  a_payload_``name : assert property (@(posedge clk) disable iff (settled < SETTLE) \
      valid === 1'b1 |-> !$isunknown(field)) \
  else $error("kl_chk_xprop: %s %0d has %0d unknown bits (lowest bit %0d of %0d) at cycle %0d, value %h in %m", \
      label, index, count_unknown($sampled(field)), first_unknown($sampled(field)), $bits(field), \
      cycle, $sampled(field));

  // Check core flits down
  for (genvar c = 0; c < CORES; c++) begin : g_core
    `KL_PAYLOAD(snp, "SNP down flit of core", c, core_snp_valid[c], core_snp_flit[c*SNP_W+:SNP_W])
    `KL_PAYLOAD(drsp, "RSP down flit of core", c, core_drsp_valid[c],
                core_drsp_flit[c*DRSP_W+:DRSP_W])
    `KL_PAYLOAD(ddat, "DAT down flit of core", c, core_ddat_valid[c],
                core_ddat_flit[c*DDAT_W+:DDAT_W])
  end

  // Check memory master AR, AW and W
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    `KL_PAYLOAD(arid, "ARID of slice", s, mem_arvalid[s], mem_arid[s*6+:6])
    `KL_PAYLOAD(araddr, "ARADDR of slice", s, mem_arvalid[s], mem_araddr[s*44+:44])
    `KL_PAYLOAD(arlen, "ARLEN of slice", s, mem_arvalid[s], mem_arlen[s*8+:8])
    `KL_PAYLOAD(arsize, "ARSIZE of slice", s, mem_arvalid[s], mem_arsize[s*3+:3])
    `KL_PAYLOAD(arburst, "ARBURST of slice", s, mem_arvalid[s], mem_arburst[s*2+:2])
    `KL_PAYLOAD(awid, "AWID of slice", s, mem_awvalid[s], mem_awid[s*6+:6])
    `KL_PAYLOAD(awaddr, "AWADDR of slice", s, mem_awvalid[s], mem_awaddr[s*44+:44])
    `KL_PAYLOAD(awlen, "AWLEN of slice", s, mem_awvalid[s], mem_awlen[s*8+:8])
    `KL_PAYLOAD(awsize, "AWSIZE of slice", s, mem_awvalid[s], mem_awsize[s*3+:3])
    `KL_PAYLOAD(awburst, "AWBURST of slice", s, mem_awvalid[s], mem_awburst[s*2+:2])
    `KL_PAYLOAD(wdata, "WDATA of slice", s, mem_wvalid[s], mem_wdata[s*256+:256])
    `KL_PAYLOAD(wstrb, "WSTRB of slice", s, mem_wvalid[s], mem_wstrb[s*32+:32])
    `KL_PAYLOAD(wlast, "WLAST of slice", s, mem_wvalid[s], mem_wlast[s])
  end

  // Check stash port B and R
  `KL_PAYLOAD(bid, "BID of stash port", 0, stash_bvalid, stash_bid)
  `KL_PAYLOAD(bresp, "BRESP of stash port", 0, stash_bvalid, stash_bresp)
  `KL_PAYLOAD(rid, "RID of stash port", 0, stash_rvalid, stash_rid)
  `KL_PAYLOAD(rdata, "RDATA of stash port", 0, stash_rvalid, stash_rdata)
  `KL_PAYLOAD(rresp, "RRESP of stash port", 0, stash_rvalid, stash_rresp)
  `KL_PAYLOAD(rlast, "RLAST of stash port", 0, stash_rvalid, stash_rlast)

  // Check APB read data on the access phase that completes a read
  wire apb_read_done = apb_psel & apb_penable & apb_pready & ~apb_pwrite;

  `KL_PAYLOAD(prdata, "PRDATA of APB", 0, apb_read_done, apb_prdata)

  `undef KL_PAYLOAD

  // Count the cycles checked on each channel
  longint unsigned snp_checks = 0;
  longint unsigned drsp_checks = 0;
  longint unsigned ddat_checks = 0;
  longint unsigned ar_checks = 0;
  longint unsigned aw_checks = 0;
  longint unsigned w_checks = 0;
  longint unsigned stash_b_checks = 0;
  longint unsigned stash_r_checks = 0;
  longint unsigned apb_read_checks = 0;

  always @(posedge clk) begin
    if (settled >= SETTLE) begin
      snp_checks <= snp_checks + $countones($sampled(core_snp_valid));
      drsp_checks <= drsp_checks + $countones($sampled(core_drsp_valid));
      ddat_checks <= ddat_checks + $countones($sampled(core_ddat_valid));
      ar_checks <= ar_checks + $countones($sampled(mem_arvalid));
      aw_checks <= aw_checks + $countones($sampled(mem_awvalid));
      w_checks <= w_checks + $countones($sampled(mem_wvalid));
      stash_b_checks <= stash_b_checks + ($sampled(stash_bvalid) === 1'b1);
      stash_r_checks <= stash_r_checks + ($sampled(stash_rvalid) === 1'b1);
      apb_read_checks <= apb_read_checks + ($sampled(apb_read_done) === 1'b1);
    end
  end

  // Report the checked span, and fail a run that never left reset
  final begin
    $display("kl_chk_xprop: control outputs checked on %0d cycles in %m", checked);
    $display(
        "kl_chk_xprop: payloads checked in valid cycles: SNP %0d, RSP %0d, DAT %0d, AR %0d, AW %0d, W %0d",
        snp_checks, drsp_checks, ddat_checks, ar_checks, aw_checks, w_checks);
    $display(
        "kl_chk_xprop: payloads checked in valid cycles: stash B %0d, stash R %0d, APB read %0d",
        stash_b_checks, stash_r_checks, apb_read_checks);
    if (checked == 0) $error("kl_chk_xprop: no cycle after reset was checked in %m");
  end

endmodule

bind kl_llc kl_chk_xprop #(
    .CORES ($bits(core_req_credit)),
    .SLICES($bits(mem_arvalid)),
    .SNP_W ($bits(core_snp_flit) / $bits(core_snp_valid)),
    .DRSP_W($bits(core_drsp_flit) / $bits(core_drsp_valid)),
    .DDAT_W($bits(core_ddat_flit) / $bits(core_ddat_valid))
) u_chk_xprop (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_req_credit (core_req_credit),
    .core_ursp_credit(core_ursp_credit),
    .core_udat_credit(core_udat_credit),
    .core_snp_valid  (core_snp_valid),
    .core_snp_flit   (core_snp_flit),
    .core_drsp_valid (core_drsp_valid),
    .core_drsp_flit  (core_drsp_flit),
    .core_ddat_valid (core_ddat_valid),
    .core_ddat_flit  (core_ddat_flit),
    .mem_arvalid     (mem_arvalid),
    .mem_arid        (mem_arid),
    .mem_araddr      (mem_araddr),
    .mem_arlen       (mem_arlen),
    .mem_arsize      (mem_arsize),
    .mem_arburst     (mem_arburst),
    .mem_rready      (mem_rready),
    .mem_awvalid     (mem_awvalid),
    .mem_awid        (mem_awid),
    .mem_awaddr      (mem_awaddr),
    .mem_awlen       (mem_awlen),
    .mem_awsize      (mem_awsize),
    .mem_awburst     (mem_awburst),
    .mem_wvalid      (mem_wvalid),
    .mem_wdata       (mem_wdata),
    .mem_wstrb       (mem_wstrb),
    .mem_wlast       (mem_wlast),
    .mem_bready      (mem_bready),
    .stash_awready   (stash_awready),
    .stash_wready    (stash_wready),
    .stash_bvalid    (stash_bvalid),
    .stash_bid       (stash_bid),
    .stash_bresp     (stash_bresp),
    .stash_arready   (stash_arready),
    .stash_rvalid    (stash_rvalid),
    .stash_rid       (stash_rid),
    .stash_rdata     (stash_rdata),
    .stash_rresp     (stash_rresp),
    .stash_rlast     (stash_rlast),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_pready      (apb_pready),
    .apb_prdata      (apb_prdata),
    .apb_pslverr     (apb_pslverr),
    .irq             (irq)
);

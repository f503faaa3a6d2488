// Known control outputs after reset

module kl_chk_xprop #(
    parameter CORES  = 4,
    parameter SLICES = 1,
    parameter SETTLE = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ CORES-1:0] core_req_credit,
    input logic [ CORES-1:0] core_ursp_credit,
    input logic [ CORES-1:0] core_udat_credit,
    input logic [ CORES-1:0] core_snp_valid,
    input logic [ CORES-1:0] core_drsp_valid,
    input logic [ CORES-1:0] core_ddat_valid,
    input logic [SLICES-1:0] mem_arvalid,
    input logic [SLICES-1:0] mem_rready,
    input logic [SLICES-1:0] mem_awvalid,
    input logic [SLICES-1:0] mem_wvalid,
    input logic [SLICES-1:0] mem_bready,
    input logic              stash_awready,
    input logic              stash_wready,
    input logic              stash_bvalid,
    input logic              stash_arready,
    input logic              stash_rvalid,
    input logic              apb_pready,
    input logic              apb_pslverr,
    input logic              irq
);

  // Count cycles since the end of reset
  int unsigned settled = 0;
  longint unsigned checked = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) settled <= 0;
    else if (settled < SETTLE) settled <= settled + 1;
    if (settled >= SETTLE) checked <= checked + 1;
  end

  // One assertion per port, so that a failure names it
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

  // Report the checked span, and fail a run that never left reset
  final begin
    $display("kl_chk_xprop: control outputs checked on %0d cycles in %m", checked);
    if (checked == 0) $error("kl_chk_xprop: no cycle after reset was checked in %m");
  end

endmodule

bind kl_llc kl_chk_xprop #(
    .CORES ($bits(core_req_credit)),
    .SLICES($bits(mem_arvalid))
) u_chk_xprop (
    .clk             (clk),
    .rst_n           (rst_n),
    .core_req_credit (core_req_credit),
    .core_ursp_credit(core_ursp_credit),
    .core_udat_credit(core_udat_credit),
    .core_snp_valid  (core_snp_valid),
    .core_drsp_valid (core_drsp_valid),
    .core_ddat_valid (core_ddat_valid),
    .mem_arvalid     (mem_arvalid),
    .mem_rready      (mem_rready),
    .mem_awvalid     (mem_awvalid),
    .mem_wvalid      (mem_wvalid),
    .mem_bready      (mem_bready),
    .stash_awready   (stash_awready),
    .stash_wready    (stash_wready),
    .stash_bvalid    (stash_bvalid),
    .stash_arready   (stash_arready),
    .stash_rvalid    (stash_rvalid),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .irq             (irq)
);

// Snoop engine checker

module kl_chk_snp #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS = 2048,
    parameter NUM_WAYS = 16,
    parameter NUM_CORES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic trk_snp_job_valid,
    input logic snp_job_ready,
    input logic [5:0] trk_snp_job_trk,
    input logic [NUM_CORES-1:0] trk_snp_job_mask,
    input logic [63:0] job_busy,
    input logic [63:0] job_empty,
    input logic slice_snp_valid,
    input logic fab_snp_ready,
    input logic [3:0] slice_snp_core,
    input logic [47:0] slice_snp_flit,
    input logic snp_done_valid,
    input logic snp_ev_snoop
);

  // A tracker has one job at a time, and every job names a core
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_job_valid && snp_job_ready |-> !job_busy[trk_snp_job_trk] &&
      !job_empty[trk_snp_job_trk])
  else $error("kl_chk_snp: second job for tracker %0d", trk_snp_job_trk);

  a_job_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_snp_job_valid |-> trk_snp_job_mask != '0)
  else $error("kl_chk_snp: job without cores from tracker %0d", trk_snp_job_trk);

  // Snoops hold until the fabric takes them
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_snp_valid && !fab_snp_ready |=> slice_snp_valid && $stable(
      {slice_snp_core, slice_snp_flit}
  ))
  else $error("kl_chk_snp: snoop withdrawn");

  a_snp_core :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_snp_valid |-> slice_snp_core < NUM_CORES)
  else $error("kl_chk_snp: snoop to core %0d", slice_snp_core);

  // Each sent snoop is counted once
  a_snp_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_snp_valid && fab_snp_ready |=> snp_ev_snoop)
  else $error("kl_chk_snp: snoop not counted");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({slice_snp_valid, snp_done_valid, snp_job_ready}))
  else $error("kl_chk_snp: unknown control output");

endmodule

bind kl_snp kl_chk_snp #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_snp (
    .clk              (clk),
    .rst_n            (rst_n),
    .trk_snp_job_valid(trk_snp_job_valid),
    .snp_job_ready    (snp_job_ready),
    .trk_snp_job_trk  (trk_snp_job_trk),
    .trk_snp_job_mask (trk_snp_job_mask),
    .job_busy         (job_busy),
    .job_empty        (job_empty),
    .slice_snp_valid  (slice_snp_valid),
    .fab_snp_ready    (fab_snp_ready),
    .slice_snp_core   (slice_snp_core),
    .slice_snp_flit   (slice_snp_flit),
    .snp_done_valid   (snp_done_valid),
    .snp_ev_snoop     (snp_ev_snoop)
);

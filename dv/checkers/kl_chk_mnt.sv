// Maintenance and scrub checkers

module kl_chk_mnt #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic                  regs_mnt_start,
    input logic                  regs_mnt_done_clear,
    input logic                  mnt_refuse,
    input logic                  mnt_busy,
    input logic                  mnt_done,
    input logic                  mnt_done_event,
    input logic [NUM_SLICES-1:0] mnt_req_valid,
    input logic [NUM_SLICES-1:0] slice_mnt_done,
    input logic [NUM_SLICES-1:0] pending_q
);

  // Start only what the refusal check lets through
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) regs_mnt_start |-> !mnt_refuse)
  else $error("kl_chk_mnt: start accepted while refused in %m");

  a_no_start_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_busy |-> init_done)
  else $error("kl_chk_mnt: busy before the initialization sweep ended in %m");

  a_busy_done_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(mnt_busy && mnt_done))
  else $error("kl_chk_mnt: busy and done both set in %m");

  // Send the operation once, in the cycle after the start
  a_req_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) (mnt_req_valid != '0) |-> $past(
      regs_mnt_start
  ))
  else $error("kl_chk_mnt: operation sent without a start in %m");

  // Report done only once every slice that took part has finished
  a_done_after_slices :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_done_event |-> ($past(
      pending_q & ~slice_mnt_done
  ) == '0))
  else $error("kl_chk_mnt: done reported with a slice still working in %m");

  a_done_event :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_done_event |-> (mnt_done && !mnt_busy))
  else $error("kl_chk_mnt: done event without done status in %m");

  // A slice finishes only what it was given
  a_finish_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (slice_mnt_done & ~pending_q) == '0)
  else $error("kl_chk_mnt: slice finished an operation it was not given in %m");

endmodule

bind kl_mnt kl_chk_mnt #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_mnt (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .regs_mnt_start     (regs_mnt_start),
    .regs_mnt_done_clear(regs_mnt_done_clear),
    .mnt_refuse         (mnt_refuse),
    .mnt_busy           (mnt_busy),
    .mnt_done           (mnt_done),
    .mnt_done_event     (mnt_done_event),
    .mnt_req_valid      (mnt_req_valid),
    .slice_mnt_done     (slice_mnt_done),
    .pending_q          (pending_q)
);

// Slice walker checker
module kl_chk_mnt_walk #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       walk_req_valid,
    input logic       walk_req_probe,
    input logic       walk_req_ready,
    input logic       snp_free,
    input logic [2:0] inflight_q,
    input logic [3:0] rq_count_q,
    input logic       push_retry,
    input logic       take_retry,
    input logic [2:0] phase_q,
    input logic       slice_mnt_done,
    input logic       trk_mnt_active
);

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) walk_req_ready |-> walk_req_valid)
  else $error("kl_chk_mnt_walk: taken without an offer in %m");

  // A retry needs a tracker, so it is offered only when one is free
  a_retry_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_req_valid && !walk_req_probe) |-> snp_free)
  else $error("kl_chk_mnt_walk: retry offered with no free tracker in %m");

  // The retry queue has room for every probe in flight
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_count_q + inflight_q) <= 4'd8)
  else $error("kl_chk_mnt_walk: retry queue may overflow in %m");

  a_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_retry |-> (rq_count_q < 4'd8 || take_retry))
  else $error("kl_chk_mnt_walk: retry pushed into a full queue in %m");

  a_probe_count :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 3'd6)
  else $error("kl_chk_mnt_walk: more probes in flight than the pipeline holds in %m");

  // Finish only when the walk is idle and no line operation runs
  a_finish_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_mnt_done |-> (inflight_q == 3'd0 && rq_count_q == 4'd0))
  else $error("kl_chk_mnt_walk: finished with line operations left in %m");

  a_walk_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {walk_req_valid, walk_req_probe, phase_q, slice_mnt_done}
  ))
  else $error("kl_chk_mnt_walk: unknown control output in %m");

endmodule

bind kl_mnt_walk kl_chk_mnt_walk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_mnt_walk (
    .clk           (clk),
    .rst_n         (rst_n),
    .walk_req_valid(walk_req_valid),
    .walk_req_probe(walk_req_probe),
    .walk_req_ready(walk_req_ready),
    .snp_free      (snp_free),
    .inflight_q    (inflight_q),
    .rq_count_q    (rq_count_q),
    .push_retry    (push_retry),
    .take_retry    (take_retry),
    .phase_q       (phase_q),
    .slice_mnt_done(slice_mnt_done),
    .trk_mnt_active(trk_mnt_active)
);

// Aux source arbiter checker
module kl_chk_aux_arb #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic mnt_req_valid,
    input logic stash_req_valid,
    input logic scrub_req_valid,
    input logic arb_mnt_ready,
    input logic arb_stash_ready,
    input logic arb_scrub_ready,
    input logic aux_req_valid,
    input logic aux_req_urgent,
    input logic ing_aux_ready
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {arb_mnt_ready, arb_stash_ready, arb_scrub_ready}
  ))
  else $error("kl_chk_aux_arb: more than one source granted in %m");

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((arb_mnt_ready && !mnt_req_valid) || (arb_stash_ready && !stash_req_valid) ||
        (arb_scrub_ready && !scrub_req_valid)))
  else $error("kl_chk_aux_arb: grant without a request in %m");

  a_valid_any :
  assert property (@(posedge clk) disable iff (!rst_n)
      aux_req_valid == (mnt_req_valid || stash_req_valid || scrub_req_valid))
  else $error("kl_chk_aux_arb: aux valid disagrees with the sources in %m");

  a_grant_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_aux_ready == (arb_mnt_ready || arb_stash_ready || arb_scrub_ready))
  else $error("kl_chk_aux_arb: ingress took the slot but no source was granted in %m");

  // Scrub waits behind the others only until it is urgent
  a_scrub_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_scrub_ready && !aux_req_urgent) |-> (!mnt_req_valid && !stash_req_valid))
  else $error("kl_chk_aux_arb: scrub granted ahead of maintenance or stash in %m");

endmodule

bind kl_aux_arb kl_chk_aux_arb #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_aux_arb (
    .clk            (clk),
    .rst_n          (rst_n),
    .mnt_req_valid  (mnt_req_valid),
    .stash_req_valid(stash_req_valid),
    .scrub_req_valid(scrub_req_valid),
    .arb_mnt_ready  (arb_mnt_ready),
    .arb_stash_ready(arb_stash_ready),
    .arb_scrub_ready(arb_scrub_ready),
    .aux_req_valid  (aux_req_valid),
    .aux_req_urgent (aux_req_urgent),
    .ing_aux_ready  (ing_aux_ready)
);

// Patrol scrub checker
module kl_chk_scrub #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_scrub_enable,
    input logic scrub_req_valid,
    input logic scrub_req_probe,
    input logic scrub_req_ready,
    input logic trk_scrub_active,
    input logic snp_free
);

  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_req_ready |-> scrub_req_valid)
  else $error("kl_chk_scrub: taken without an offer in %m");

  // One scrub tracker at a time
  a_one_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_req_valid && !scrub_req_probe) |-> (!trk_scrub_active && snp_free))
  else $error("kl_chk_scrub: second scrub tracker offered in %m");

  a_scrub_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scrub_req_valid, scrub_req_probe}
  ))
  else $error("kl_chk_scrub: unknown control output in %m");

endmodule

bind kl_scrub kl_chk_scrub #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_scrub (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_scrub_enable(cfg_scrub_enable),
    .scrub_req_valid (scrub_req_valid),
    .scrub_req_probe (scrub_req_probe),
    .scrub_req_ready (scrub_req_ready),
    .trk_scrub_active(trk_scrub_active),
    .snp_free        (snp_free)
);

// Slice ingress checker

module kl_chk_ingress #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CORES-1:0] fab_req_valid,
    input logic [NUM_CORES*50-1:0] fab_req_flit,
    input logic [NUM_CORES-1:0] ing_req_ready,
    input logic tag_init_done,
    input logic [3:0] tag_bank_ok,
    input logic [4:0] pipe_stage_valid,
    input logic [5*$clog2(NUM_SETS)-1:0] pipe_stage_set,
    input logic [2:0] trk_free_valid,
    input logic trk_set_block_valid,
    input logic [$clog2(NUM_SETS)-1:0] trk_set_block_set,
    input logic dat_bubble_req,
    input logic dout_rb_avail,
    input logic ing_rb_reserve,
    input logic ing_adm_valid_p0,
    input logic [$clog2(NUM_SETS)-1:0] ing_adm_set_p0,
    input logic ing_alloc_valid,
    input logic [1:0] ing_alloc_pool,
    input logic ing_reent_take,
    input logic ing_aux_ready,
    input logic aux_req_probe,
    input logic ing_valid_p1,
    input logic ing_replay_p1
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  wire adm_in_flight = |(pipe_stage_valid & {
      pipe_stage_set[4*SET_W+:SET_W] == ing_adm_set_p0,
      pipe_stage_set[3*SET_W+:SET_W] == ing_adm_set_p0,
      pipe_stage_set[2*SET_W+:SET_W] == ing_adm_set_p0,
      pipe_stage_set[1*SET_W+:SET_W] == ing_adm_set_p0,
      pipe_stage_set[0*SET_W+:SET_W] == ing_adm_set_p0
  });

  // A probe is admitted without a tracker
  a_probe_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ing_aux_ready && aux_req_probe) |-> !ing_alloc_valid)
  else $error("kl_chk_ingress: probe took a tracker in %m");

  // Admit nothing before the sweep or in a data-array bubble
  a_init_done :
  assert property (@(posedge clk) disable iff (!rst_n) ing_adm_valid_p0 |-> tag_init_done)
  else $error("kl_chk_ingress: admission before initialization in %m");

  a_data_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) ing_adm_valid_p0 |-> !dat_bubble_req)
  else $error("kl_chk_ingress: admission during a data-array bubble in %m");

  // Set interlock and bank room
  a_set_interlock :
  assert property (@(posedge clk) disable iff (!rst_n) ing_adm_valid_p0 |-> !adm_in_flight)
  else $error("kl_chk_ingress: set %0d admitted while in flight in %m", ing_adm_set_p0);

  a_bank_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_adm_valid_p0 |-> tag_bank_ok[ing_adm_set_p0[TAG_BANK_W-1:0]])
  else $error("kl_chk_ingress: set %0d admitted to a full bank in %m", ing_adm_set_p0);

  // No new tracker in a blocked set
  a_set_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ing_alloc_valid && trk_set_block_valid) |-> (ing_adm_set_p0 != trk_set_block_set))
  else $error("kl_chk_ingress: new lookup admitted into blocked set %0d in %m", trk_set_block_set);

  // One empty slot behind a replay
  a_replay_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ing_valid_p1 && ing_replay_p1) |-> !ing_adm_valid_p0)
  else $error("kl_chk_ingress: admission right behind a replay in %m");

  // Trackers, return buffer and request buffers
  a_alloc_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_alloc_valid |-> trk_free_valid[ing_alloc_pool])
  else $error("kl_chk_ingress: allocation from empty pool %0d in %m", ing_alloc_pool);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_alloc_valid && ing_reent_take))
  else $error("kl_chk_ingress: allocation and re-entry in one cycle in %m");

  a_adm_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_adm_valid_p0 == (ing_alloc_valid || ing_reent_take || (ing_aux_ready && aux_req_probe)))
  else $error("kl_chk_ingress: admission without a source in %m");

  a_rb_avail :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rb_reserve |-> dout_rb_avail)
  else $error("kl_chk_ingress: return buffer reserved while none is free in %m");

  a_p1_follows_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (ing_valid_p1 == $past(
      ing_adm_valid_p0
  )))
  else $error("kl_chk_ingress: P1 valid does not follow admission in %m");

  // Keep the previous cycle's offers; $past is avoided in bound checkers
  // because one simulator misreads it inside generate blocks
  logic [NUM_CORES-1:0] req_wait_q;
  logic [NUM_CORES*REQ_W-1:0] req_flit_q;
  logic [NUM_CORES-1:0] req_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= '0;
    end else begin
      req_wait_q <= fab_req_valid & ~ing_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    req_flit_q <= fab_req_flit;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_req_hold
    assign req_dropped[c] = req_wait_q[c] &&
        (!fab_req_valid[c] || (fab_req_flit[c*REQ_W+:REQ_W] != req_flit_q[c*REQ_W+:REQ_W]));
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_dropped == '0)
  else $error("kl_chk_ingress: a request offered to a full buffer was withdrawn or changed in %m");

endmodule

bind kl_ingress kl_chk_ingress #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_ingress (
    .clk                (clk),
    .rst_n              (rst_n),
    .fab_req_valid      (fab_req_valid),
    .fab_req_flit       (fab_req_flit),
    .ing_req_ready      (ing_req_ready),
    .tag_init_done      (tag_init_done),
    .tag_bank_ok        (tag_bank_ok),
    .pipe_stage_valid   (pipe_stage_valid),
    .pipe_stage_set     (pipe_stage_set),
    .trk_free_valid     (trk_free_valid),
    .trk_set_block_valid(trk_set_block_valid),
    .trk_set_block_set  (trk_set_block_set),
    .dat_bubble_req     (dat_bubble_req),
    .dout_rb_avail      (dout_rb_avail),
    .ing_rb_reserve     (ing_rb_reserve),
    .ing_adm_valid_p0   (ing_adm_valid_p0),
    .ing_adm_set_p0     (ing_adm_set_p0),
    .ing_alloc_valid    (ing_alloc_valid),
    .ing_alloc_pool     (ing_alloc_pool),
    .ing_reent_take     (ing_reent_take),
    .ing_aux_ready      (ing_aux_ready),
    .aux_req_probe      (aux_req_probe),
    .ing_valid_p1       (ing_valid_p1),
    .ing_replay_p1      (ing_replay_p1)
);

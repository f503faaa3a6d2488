// Atomic answers

module kl_trk_ans #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    core_all,
    rid_all,
    trk_mrg_valid,
    trk_mrg_trk,
    trk_mrg_atomic,
    dat_mrg_ready,
    dat_mrg_done_valid,
    dat_mrg_done_trk,
    dat_mrg_done_refetch,
    dat_mrg_done_at_err,
    dat_mrg_done_old,
    at_mrg_fire,
    at_mrg_room,
    rq_aerr,
    gnt_aerr,
    ans_done_valid,
    ans_done_trk,
    ans_done_direct,
    ans_flight_trk,
    trk_at_valid,
    trk_at_tag,
    trk_at_old,
    trk_at_err,
    dout_at_ready,
    trk_atom_done,
    trk_atom_err
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  localparam OLD_W = AT_OPND_W;
  localparam ANS_W = TRK_W + CORE_W + MSG_RID_W + 1 + OLD_W;
  localparam DEPTH = 4;
  localparam CREDIT_W = 3;
  localparam [CREDIT_W-1:0] CREDITS = DEPTH;
  localparam PAY_W = CORE_W + MSG_RID_W;

  input wire clk;
  input wire rst_n;

  // Tracker fields
  input wire [TRK_NUM*CORE_W-1:0] core_all;
  input wire [TRK_NUM*MSG_RID_W-1:0] rid_all;

  // Read-modify-writes taken by the merge slot, and their results
  input wire trk_mrg_valid;
  input wire [TRK_W-1:0] trk_mrg_trk;
  input wire trk_mrg_atomic;
  input wire dat_mrg_ready;
  input wire dat_mrg_done_valid;
  input wire [TRK_W-1:0] dat_mrg_done_trk;
  input wire dat_mrg_done_refetch;
  input wire dat_mrg_done_at_err;
  input wire [OLD_W-1:0] dat_mrg_done_old;
  input wire at_mrg_fire;
  output wire at_mrg_room;

  // Answers with the error flag and nothing written
  input wire [TRK_NUM-1:0] rq_aerr;
  output wire [TRK_NUM-1:0] gnt_aerr;

  // Answers handed to data out
  output wire ans_done_valid;
  output wire [TRK_W-1:0] ans_done_trk;
  output wire ans_done_direct;
  output wire [TRK_W-1:0] ans_flight_trk;
  output wire trk_at_valid;
  output reg [DTAG_W-1:0] trk_at_tag;
  output wire [OLD_W-1:0] trk_at_old;
  output wire trk_at_err;
  input wire dout_at_ready;
  output reg trk_atom_done;
  output reg trk_atom_err;

  // Note each atomic the merge slot takes with its requester, in order.
  // The slot answers in the order it takes, so the result names the oldest.
  // The oldest is held in a register of its own, so the result is matched
  // against flops and not against a read of the queue.
  localparam FLIGHT_W = TRK_W + CORE_W + MSG_RID_W;
  wire flight_push = trk_mrg_valid & dat_mrg_ready & trk_mrg_atomic;
  wire [FLIGHT_W-1:0] flight_data = {
    trk_mrg_trk, core_all[trk_mrg_trk*CORE_W+:CORE_W], rid_all[trk_mrg_trk*MSG_RID_W+:MSG_RID_W]
  };
  reg flight_valid;
  reg [FLIGHT_W-1:0] flight_head;
  wire [FLIGHT_W-1:0] flight_next;
  wire flight_full;
  wire flight_empty;
  wire [$clog2(DEPTH)-1:0] flight_count;
  wire [TRK_W-1:0] flight_trk = flight_head[FLIGHT_W-1-:TRK_W];
  wire done_at = dat_mrg_done_valid & flight_valid & (flight_trk == dat_mrg_done_trk);
  wire flight_load = ~flight_valid | done_at;

  kl_lib_fifo #(
      .WIDTH(FLIGHT_W),
      .DEPTH(DEPTH - 1)
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .push(flight_push & ~(flight_load & flight_empty)),
      .push_data(flight_data),
      .pop(flight_load & ~flight_empty),
      .pop_data(flight_next),
      .full(flight_full),
      .empty(flight_empty),
      .count(flight_count)
  );

  // Refill the head from the queue, or from the merge taken now
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid <= 1'b0;
      flight_head  <= {FLIGHT_W{1'b0}};
    end else if (flight_load) begin
      flight_valid <= ~flight_empty | flight_push;
      flight_head  <= flight_empty ? flight_data : flight_next;
    end
  end

  // Hand a result to data out at once when nothing waits before it, and
  // queue it otherwise. A refetch answers nothing, because the atomic runs
  // again.
  wire [ANS_W-1:0] head;
  wire fifo_full;
  wire fifo_empty;
  wire [$clog2(DEPTH+1)-1:0] fifo_count;
  wire direct = done_at & ~dat_mrg_done_refetch & fifo_empty;
  wire direct_take = ans_done_direct & (flight_trk == dat_mrg_done_trk);
  wire push = done_at & ~dat_mrg_done_refetch & ~direct_take;
  wire [ANS_W-1:0] push_data = {
    flight_head, dat_mrg_done_at_err, dat_mrg_done_at_err ? {OLD_W{1'b0}} : dat_mrg_done_old
  };
  wire pop = dout_at_ready & ~fifo_empty;

  kl_lib_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .pop(pop),
      .pop_data(head),
      .full(fifo_full),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  // Give an atomic merge a queue entry before it is issued, so that its
  // result always finds room
  reg [CREDIT_W-1:0] credit;
  wire credit_back = pop | direct_take | (done_at & dat_mrg_done_refetch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= CREDITS;
    end else begin
      credit <= credit + {{(CREDIT_W - 1) {1'b0}}, credit_back} -
          {{(CREDIT_W - 1) {1'b0}}, at_mrg_fire};
    end
  end

  assign at_mrg_room = credit != {CREDIT_W{1'b0}};

  // Pick one error answer at a time
  wire [TRK_NUM*PAY_W-1:0] aerr_pay;
  genvar t;
  generate
    for (t = 0; t < TRK_NUM; t = t + 1) begin : g_pay
      assign aerr_pay[t*PAY_W+:PAY_W] = {
        core_all[t*CORE_W+:CORE_W], rid_all[t*MSG_RID_W+:MSG_RID_W]
      };
    end
  endgenerate

  wire aerr_valid;
  wire [TRK_W-1:0] aerr_trk;
  wire [PAY_W-1:0] aerr_out;

  kl_trk_port #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS),
      .NUM_CORES(NUM_CORES),
      .WIDTH(PAY_W)
  ) u_aerr (
      .clk(clk),
      .rst_n(rst_n),
      .req(rq_aerr),
      .req_data(aerr_pay),
      .ready(dout_at_ready & fifo_empty & ~direct),
      .valid(aerr_valid),
      .trk(aerr_trk),
      .data(aerr_out),
      .grant(gnt_aerr)
  );

  // Offer the queue head first, then a result as it comes, then the error
  // answer
  wire [ANS_W-1:0] first = fifo_empty ? push_data : head;
  wire [TRK_W-1:0] head_trk = first[ANS_W-1-:TRK_W];
  wire [CORE_W-1:0] head_core = first[OLD_W+1+MSG_RID_W+:CORE_W];
  wire [MSG_RID_W-1:0] head_rid = first[OLD_W+1+:MSG_RID_W];
  wire queued = ~fifo_empty | direct;
  wire [TRK_W-1:0] sel_trk = queued ? head_trk : aerr_trk;
  wire [CORE_W-1:0] sel_core = queued ? head_core : aerr_out[MSG_RID_W+:CORE_W];
  wire [MSG_RID_W-1:0] sel_rid = queued ? head_rid : aerr_out[0+:MSG_RID_W];

  assign trk_at_valid = queued | aerr_valid;
  assign trk_at_err   = ~queued | first[OLD_W];
  assign trk_at_old   = queued ? first[0+:OLD_W] : {OLD_W{1'b0}};

  always @* begin
    trk_at_tag = {DTAG_W{1'b0}};
    trk_at_tag[DT_KIND_LSB+:DK_W] = DK_TRK;
    trk_at_tag[DT_TRK_LSB+:TRK_W] = sel_trk;
    trk_at_tag[DT_DEST_LSB+:DOUT_DEST_W] = {{(DOUT_DEST_W - CORE_W) {1'b0}}, sel_core};
    trk_at_tag[DT_RID_LSB+:MSG_RID_W] = sel_rid;
    trk_at_tag[DT_HIT_BIT] = 1'b1;
  end

  // Tell the tracker when data out takes its answer. A result taken at once
  // is found by each entry as its own merge report and the oldest atomic in
  // flight, both decoded from flops, because the match of the two and the
  // offer to data out come too late for the 64 entries. An error answer
  // learns it from its grant.
  assign ans_done_valid = pop;
  assign ans_done_trk = head[ANS_W-1-:TRK_W];
  assign ans_done_direct = dat_mrg_done_valid & flight_valid & ~dat_mrg_done_refetch & fifo_empty &
      dout_at_ready;
  assign ans_flight_trk = flight_trk;

  // Count answers with and without the error flag
  wire at_take = trk_at_valid & dout_at_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_atom_done <= 1'b0;
      trk_atom_err  <= 1'b0;
    end else begin
      trk_atom_done <= at_take & ~trk_at_err;
      trk_atom_err  <= at_take & trk_at_err;
    end
  end

  // Only the emptiness of the queue is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fifo = ^{fifo_full, fifo_count, flight_full, flight_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

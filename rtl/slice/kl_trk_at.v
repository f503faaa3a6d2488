// Tracker atomic steps

module kl_trk_at #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    active,
    run,
    retiring,
    restart,
    res_en,
    res_act,
    start_snp,
    act,
    op,
    snp_complete,
    vic_done,
    snp_data,
    r_got,
    r_err,
    arr_sent,
    buf_quiet,
    arr_done,
    at_in_en,
    at_in_bad,
    gnt_drsp,
    gnt_sdat,
    mrg_done_en,
    mrg_wrote,
    mrg_refetch,
    gnt_aerr,
    ans_done_en,
    at_op,
    rq_go,
    at_expect,
    at_ready,
    f_amrg,
    buf_arr_go,
    rq_aerr,
    at_final,
    at_end,
    at_wrote,
    at_refetch
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  // Tracker state and lookup result
  input wire active;
  input wire run;
  input wire retiring;
  input wire restart;
  input wire res_en;
  input wire [ACT_W-1:0] res_act;
  input wire start_snp;
  input wire [ACT_W-1:0] act;
  input wire [OP_W-1:0] op;

  // Progress of the shared flow
  input wire snp_complete;
  input wire vic_done;
  input wire snp_data;
  input wire r_got;
  input wire r_err;
  input wire arr_sent;
  input wire buf_quiet;
  input wire arr_done;

  // Operand arrival, grants and completions
  input wire at_in_en;
  input wire at_in_bad;
  input wire gnt_drsp;
  input wire gnt_sdat;
  input wire mrg_done_en;
  input wire mrg_wrote;
  input wire mrg_refetch;
  input wire gnt_aerr;
  input wire ans_done_en;

  // Requests and state
  output wire at_op;
  output wire rq_go;
  output wire at_expect;
  output wire at_ready;
  output reg f_amrg;
  output reg buf_arr_go;
  output wire rq_aerr;
  output wire at_final;
  output wire at_end;
  output reg at_wrote;
  output wire at_refetch;

  localparam AS_W = 3;
  localparam [AS_W-1:0] AS_WAIT = 3'd0;
  localparam [AS_W-1:0] AS_CORE = 3'd1;
  localparam [AS_W-1:0] AS_OPND = 3'd2;
  localparam [AS_W-1:0] AS_MERGE = 3'd3;
  localparam [AS_W-1:0] AS_ANSWER = 3'd4;
  localparam [AS_W-1:0] AS_HANDED = 3'd5;
  localparam [AS_W-1:0] AS_END = 3'd6;
  localparam [AS_W-1:0] AS_REFETCH = 3'd7;

  reg [AS_W-1:0] step;
  reg [AS_W-1:0] step_next;
  reg go_sent;
  reg at_got;
  reg at_bad;
  reg amrg_set;

  wire at_fill = act == ACT_AT_FILL;
  wire at_hit = act == ACT_AT_HIT;

  assign at_op = op == OP_ATOMIC;
  assign rq_go = active & at_op & ~go_sent;
  assign at_expect = active & at_op & go_sent & ~at_got;
  assign at_ready = at_got & ~at_bad;
  assign rq_aerr = run & (step == AS_ANSWER);
  assign at_final = (step == AS_ANSWER) | (step == AS_HANDED) | (step == AS_END) |
      (step == AS_REFETCH);

  // Count the operand and the answer in the cycle they arrive, so that the
  // tracker retires as soon after them as after a COMP_ACK
  wire at_now = at_got | at_in_en;
  wire bad_now = at_got ? at_bad : at_in_bad;
  wire answered = (step == AS_END) | (((step == AS_HANDED) | (step == AS_MERGE)) & ans_done_en) |
      ((step == AS_ANSWER) & gnt_aerr);
  assign at_end = (answered & at_now) | (step == AS_REFETCH);
  assign at_refetch = step == AS_REFETCH;

  // Advance the step. The line is written to the array before the
  // read-modify-write, which then finds it current there.
  always @* begin
    step_next  = step;
    buf_arr_go = 1'b0;
    amrg_set   = 1'b0;
    if (run & (at_hit | at_fill)) begin
      case (step)
        AS_WAIT:
        if (snp_complete & vic_done & (at_hit | r_got)) begin
          if (at_fill & r_err) begin
            step_next = AS_ANSWER;
          end else if (at_fill | snp_data) begin
            buf_arr_go = ~(at_fill & arr_sent);
            step_next  = AS_CORE;
          end else begin
            step_next = AS_OPND;
          end
        end
        AS_CORE: if (buf_quiet & arr_done) step_next = AS_OPND;
        AS_OPND:
        if (at_now) begin
          amrg_set  = ~bad_now;
          step_next = bad_now ? AS_ANSWER : AS_MERGE;
        end
        // Data out can take the answer in the cycle the result comes
        AS_MERGE:
        if (mrg_done_en) step_next = mrg_refetch ? AS_REFETCH : (ans_done_en ? AS_END : AS_HANDED);
        AS_ANSWER: if (gnt_aerr) step_next = AS_END;
        AS_HANDED: if (ans_done_en) step_next = AS_END;
        default: ;
      endcase
    end
  end

  // A hit that no core holds, with its operand in, asks for the merge with
  // its lookup result, which saves the steps on the hot line
  wire res_direct = (res_act == ACT_AT_HIT) & ~start_snp & at_now & ~bad_now;

  // Step registers, cleared again for a re-run as a miss
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= AS_WAIT;
      f_amrg <= 1'b0;
      at_wrote <= 1'b0;
    end else if (~active | retiring | restart) begin
      step <= AS_WAIT;
      f_amrg <= 1'b0;
      at_wrote <= 1'b0;
    end else if (res_en) begin
      step <= res_direct ? AS_MERGE : AS_WAIT;
      f_amrg <= res_direct;
      at_wrote <= 1'b0;
    end else begin
      step <= step_next;
      if (amrg_set) begin
        f_amrg <= 1'b1;
      end else if (gnt_sdat) begin
        f_amrg <= 1'b0;
      end
      if (mrg_done_en & (step == AS_MERGE)) at_wrote <= mrg_wrote;
    end
  end

  // AT_GO and the operand, kept over a re-run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_sent <= 1'b0;
      at_got  <= 1'b0;
      at_bad  <= 1'b0;
    end else if (~active | retiring) begin
      go_sent <= 1'b0;
      at_got  <= 1'b0;
      at_bad  <= 1'b0;
    end else begin
      if (gnt_drsp & at_op) go_sent <= 1'b1;
      if (at_in_en) begin
        at_got <= 1'b1;
        at_bad <= at_in_bad;
      end
    end
  end

endmodule

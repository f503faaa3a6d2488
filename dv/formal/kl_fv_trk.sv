// Tracker allocation, retirement and chain order properties

module kl_fv_trk #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    trk_free_valid,
    trk_free_idx,
    ing_alloc_valid,
    ing_alloc_trk,
    ing_alloc_pool,
    pipe_cmp_valid_p1,
    pipe_cmp_trk_p1,
    trk_cmp_hit_p2,
    trk_cmp_pred_p2,
    pipe_res_valid_p4,
    pipe_res_trk_p4,
    pipe_res_kind_p4,
    res_vic_chain,
    vic_gone,
    trk_reent_valid,
    trk_reent_trk,
    ing_reent_take,
    trk_retire_valid,
    trk_retire_idx,
    busy,
    wait_pred
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [2:0] trk_free_valid;
  input logic [3*TRK_W-1:0] trk_free_idx;
  input logic ing_alloc_valid;
  input logic [TRK_W-1:0] ing_alloc_trk;
  input logic [POOL_W-1:0] ing_alloc_pool;
  input logic pipe_cmp_valid_p1;
  input logic [TRK_W-1:0] pipe_cmp_trk_p1;
  input logic trk_cmp_hit_p2;
  input logic [TRK_W-1:0] trk_cmp_pred_p2;
  input logic pipe_res_valid_p4;
  input logic [TRK_W-1:0] pipe_res_trk_p4;
  input logic [RES_W-1:0] pipe_res_kind_p4;
  input logic res_vic_chain;
  input logic [TRK_NUM-1:0] vic_gone;
  input logic trk_reent_valid;
  input logic [TRK_W-1:0] trk_reent_trk;
  input logic ing_reent_take;
  input logic trk_retire_valid;
  input logic [TRK_W-1:0] trk_retire_idx;
  output logic [TRK_NUM-1:0] busy;
  output logic [TRK_NUM-1:0] wait_pred;

  logic offered;
  logic chain;
  logic reent;
  logic cmp_valid_p2;
  logic [TRK_W-1:0] cmp_trk_p2;
  logic cmp_valid_p3;
  logic [TRK_W-1:0] cmp_trk_p3;
  logic [TRK_W-1:0] cmp_pred_p3;
  logic cmp_gone_p3;
  logic cmp_valid_p4;
  logic [TRK_W-1:0] cmp_trk_p4;
  logic [TRK_W-1:0] cmp_pred_p4;
  logic cmp_gone_p4;
  logic pred_left;
  logic pred_free;
  logic [TRK_NUM-1:0] waited;

  // Carry each tracker compare from P1 to P4, and note whether the
  // predecessor it found retires from P2 on. A tracker retiring at P1 is
  // never found.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_p2 <= 1'b0;
      cmp_valid_p3 <= 1'b0;
      cmp_valid_p4 <= 1'b0;
    end else begin
      cmp_valid_p2 <= pipe_cmp_valid_p1;
      cmp_valid_p3 <= cmp_valid_p2 && trk_cmp_hit_p2;
      cmp_valid_p4 <= cmp_valid_p3;
    end
  end

  always_ff @(posedge clk) begin
    cmp_trk_p2  <= pipe_cmp_trk_p1;
    cmp_trk_p3  <= cmp_trk_p2;
    cmp_pred_p3 <= trk_cmp_pred_p2;
    cmp_gone_p3 <= trk_retire_valid && trk_retire_idx == trk_cmp_pred_p2;
    cmp_trk_p4  <= cmp_trk_p3;
    cmp_pred_p4 <= cmp_pred_p3;
    cmp_gone_p4 <= cmp_gone_p3 || (trk_retire_valid && trk_retire_idx == cmp_pred_p3);
  end

  assign pred_left = cmp_gone_p4 || (trk_retire_valid && trk_retire_idx == cmp_pred_p4);
  assign pred_free = pred_left || (res_vic_chain && vic_gone[cmp_pred_p4]);

  assign offered = ing_alloc_pool < 2'd3 && trk_free_valid[ing_alloc_pool] &&
      ing_alloc_trk == trk_free_idx[ing_alloc_pool*TRK_W+:TRK_W];
  assign chain = pipe_res_valid_p4 && pipe_res_kind_p4 == RES_CHAIN;
  assign reent = trk_reent_valid && ing_reent_take;

  // Take every admitted request into the tracker that was offered for it
  a_trk_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n) !ing_alloc_valid || offered);

  for (genvar t = 0; t < TRK_NUM; t++) begin : g_trk
    logic alloc_here;
    logic retire_here;
    logic chain_here;
    logic reent_here;
    logic [TRK_W-1:0] pred;
    logic wait_vic;

    assign alloc_here = ing_alloc_valid && ing_alloc_trk == TRK_W'(t);
    assign retire_here = trk_retire_valid && trk_retire_idx == TRK_W'(t);
    assign chain_here = chain && cmp_valid_p4 && cmp_trk_p4 == TRK_W'(t) &&
        pipe_res_trk_p4 == TRK_W'(t);
    assign reent_here = reent && trk_reent_trk == TRK_W'(t);

    // Follow each tracker from allocation to retirement, and each chained
    // tracker until its predecessor has retired or, when it waits for the
    // predecessor's victim line, has let that line go
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy[t] <= 1'b0;
        wait_pred[t] <= 1'b0;
        waited[t] <= 1'b0;
        pred <= '0;
        wait_vic <= 1'b0;
      end else begin
        if (alloc_here) busy[t] <= 1'b1;
        else if (retire_here) busy[t] <= 1'b0;
        if (alloc_here) waited[t] <= 1'b0;
        else if (chain_here && !pred_free) waited[t] <= 1'b1;
        if (chain_here) begin
          wait_pred[t] <= !pred_free;
          wait_vic <= res_vic_chain;
          pred <= cmp_pred_p4;
        end else if ((trk_retire_valid && trk_retire_idx == pred) || (wait_vic && vic_gone[pred])) begin
          wait_pred[t] <= 1'b0;
        end
      end
    end

    // Allocate only an idle tracker, and retire each allocation once
    a_trk_alloc_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !alloc_here || !busy[t]);

    a_trk_retire_once :
    assert property (@(posedge clk) disable iff (!rst_n) !retire_here || busy[t]);

    // Look up a chained request again only after its predecessor retired or
    // released the victim line it waits for
    a_trk_chain_order :
    assert property (@(posedge clk) disable iff (!rst_n) !reent_here || !wait_pred[t])
    else $error("kl_fv_trk: tracker %0d looks up again before tracker %0d retires", t, pred);

    // Give results and re-entries only to allocated trackers
    a_trk_res_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(pipe_res_valid_p4 && pipe_res_trk_p4 == TRK_W'(t)) || busy[t]);
  end

  // Show a chained request that waited for its predecessor and looked up again
  c_trk_chain_reent :
  cover property (@(posedge clk) disable iff (!rst_n) reent && waited[trk_reent_trk]);

endmodule

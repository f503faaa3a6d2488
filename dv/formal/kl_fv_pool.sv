// Tracker pool offer and allocation properties

module kl_fv_pool #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    active,
    ing_alloc_valid,
    ing_alloc_pool,
    alloc_bit,
    trk_free_valid,
    trk_free_idx
);

  `include "kl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [TRK_NUM-1:0] active;
  input logic ing_alloc_valid;
  input logic [POOL_W-1:0] ing_alloc_pool;
  input logic [TRK_NUM-1:0] alloc_bit;
  input logic [2:0] trk_free_valid;
  input logic [3*TRK_W-1:0] trk_free_idx;

  localparam int FIRST[3] = '{TRK_GEN_BASE, TRK_WB_BASE, TRK_SNP_BASE};
  localparam int LAST[3] = '{TRK_WB_BASE - 1, TRK_SNP_BASE - 1, TRK_NUM - 1};

  logic [  TRK_W-1:0] taken_idx;
  logic [TRK_NUM-1:0] taken;

  assign taken_idx = trk_free_idx[ing_alloc_pool*TRK_W+:TRK_W];
  assign taken = (ing_alloc_valid && ing_alloc_pool < 2'd3) ? TRK_NUM'(1) << taken_idx : '0;

  // Offer only an idle tracker of the pool
  for (genvar p = 0; p < 3; p++) begin : g_pool
    logic [TRK_W-1:0] idx;

    assign idx = trk_free_idx[p*TRK_W+:TRK_W];

    a_pool_offer_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !trk_free_valid[p] || (!active[idx] && idx >= FIRST[p] && idx <= LAST[p]));
  end

  // Give each admitted request exactly the tracker offered for its pool
  a_pool_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_bit == taken);

  a_pool_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_bit & active) == '0);

endmodule

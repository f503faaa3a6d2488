// Tracker entries and ingress around the pools

module kl_fv_pool_env #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    active,
    retiring,
    ing_alloc_valid,
    ing_alloc_pool,
    alloc_bit,
    trk_free_valid
);

  `include "kl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [TRK_NUM-1:0] active;
  input logic [TRK_NUM-1:0] retiring;
  input logic ing_alloc_valid;
  input logic [POOL_W-1:0] ing_alloc_pool;
  input logic [TRK_NUM-1:0] alloc_bit;
  input logic [2:0] trk_free_valid;

  logic [TRK_NUM-1:0] active_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_next <= '0;
    else active_next <= (active | alloc_bit) & ~retiring;
  end

  // Become active on allocation and idle on retirement, as every entry does
  m_active :
  assume property (@(posedge clk) disable iff (!rst_n) active == active_next);

  m_retire_active :
  assume property (@(posedge clk) disable iff (!rst_n) (retiring & ~active) == '0);

  // Admit a request only into a pool with an offer
  m_alloc_offered :
  assume property (@(posedge clk) disable iff (!rst_n)
      !ing_alloc_valid || (ing_alloc_pool < 2'd3 && trk_free_valid[ing_alloc_pool]));

endmodule

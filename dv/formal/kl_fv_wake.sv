// Re-entry order and wake-up bound

module kl_fv_wake #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16,
    parameter LIVE       = 0,
    parameter TAKE_BOUND = 8,
    parameter WAKE_BOUND = 64
) (
    clk,
    rst_n,
    alloc_bit,
    retiring,
    reent_ready,
    rechain,
    trk_reent_valid,
    trk_reent_trk,
    ing_reent_take,
    trk_set_block_valid
);

  `include "kl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [TRK_NUM-1:0] alloc_bit;
  input logic [TRK_NUM-1:0] retiring;
  input logic [TRK_NUM-1:0] reent_ready;
  input logic [TRK_NUM-1:0] rechain;
  input logic trk_reent_valid;
  input logic [TRK_W-1:0] trk_reent_trk;
  input logic ing_reent_take;
  input logic trk_set_block_valid;

  localparam int N = (LIVE == 0) ? TRK_NUM : LIVE;
  localparam int MAX_BOUND = (WAKE_BOUND > TAKE_BOUND) ? WAKE_BOUND : TAKE_BOUND;
  localparam int CNT_W = $clog2(MAX_BOUND + 2) + 1;

  logic [CNT_W-1:0] pend_count;
  logic rule_kept;
  logic [N-1:0] taken;

  // The bound holds while the ingress takes an offered re-entry within
  // TAKE_BOUND cycles and no set is blocked. Outside that, waits restart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_count <= '0;
    else if (!trk_reent_valid || ing_reent_take) pend_count <= '0;
    else if (pend_count != '1) pend_count <= pend_count + 1'b1;
  end

  assign rule_kept = pend_count < CNT_W'(TAKE_BOUND) && !trk_set_block_valid;

  always_comb begin
    for (int t = 0; t < N; t++) begin
      taken[t] = trk_reent_valid && ing_reent_take && trk_reent_trk == TRK_W'(t);
    end
  end

  // Allocation order: row t holds the trackers that were busy when t was
  // allocated and are still busy
  logic [N-1:0] busy;
  logic [N-1:0][N-1:0] prior;
  logic [N-1:0] cand;
  logic [N-1:0] oldest;
  logic exp_valid;
  logic [TRK_W-1:0] exp_trk;
  logic exp_check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      for (int t = 0; t < N; t++) prior[t] <= '0;
    end else begin
      busy <= (busy & ~retiring[N-1:0]) | alloc_bit[N-1:0];
      for (int t = 0; t < N; t++) begin
        if (alloc_bit[t]) prior[t] <= busy & ~retiring[N-1:0];
        else prior[t] <= prior[t] & ~retiring[N-1:0];
      end
    end
  end

  // Offer the oldest tracker that is ready, not taken and not held back
  always_comb begin
    for (int t = 0; t < N; t++) cand[t] = reent_ready[t] && !taken[t] && !rechain[t];
    for (int t = 0; t < N; t++) oldest[t] = cand[t] && (cand & prior[t]) == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_check <= 1'b0;
      exp_valid <= 1'b0;
      exp_trk   <= '0;
    end else begin
      exp_check <= !trk_set_block_valid;
      exp_valid <= cand != '0;
      exp_trk   <= '0;
      for (int t = 0; t < N; t++) if (oldest[t]) exp_trk <= TRK_W'(t);
    end
  end

  a_wake_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !exp_check || (trk_reent_valid == exp_valid && (!exp_valid || trk_reent_trk == exp_trk)))
  else
    $error(
        "kl_fv_wake: re-entry offer %0b of tracker %0d, oldest ready %0b %0d",
        trk_reent_valid,
        trk_reent_trk,
        exp_valid,
        exp_trk
    );

  for (genvar t = 0; t < N; t++) begin : g_trk
    logic [CNT_W-1:0] ready_count;

    if (WAKE_BOUND != 0) begin : g_ready
      // Count the cycles that a ready tracker waits for its re-entry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) ready_count <= '0;
        else if (!reent_ready[t] || taken[t] || !rule_kept) ready_count <= '0;
        else if (ready_count != '1) ready_count <= ready_count + 1'b1;
      end

      a_wake_bound :
      assert property (@(posedge clk) disable iff (!rst_n) ready_count <= CNT_W'(WAKE_BOUND))
      else $error("kl_fv_wake: tracker %0d ready for %0d cycles without re-entry", t, ready_count);
    end
  end

endmodule

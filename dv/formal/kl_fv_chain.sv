// Tracker pool and chain order properties

module kl_fv_chain #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16,
    parameter LIVE       = 0,
    parameter CHECKS     = 15
) (
    clk,
    rst_n,
    cfg_quota,
    active,
    cls_all,
    op_all,
    line_all,
    retiring,
    retire_valid,
    retire_idx,
    ing_alloc_valid,
    ing_alloc_pool,
    ing_alloc_cls,
    alloc_bit,
    trk_free_valid,
    trk_free_idx,
    trk_cls_open,
    pipe_cmp_valid_p1,
    pipe_cmp_line_p1,
    pipe_cmp_trk_p1,
    trk_cmp_hit_p2,
    trk_cmp_pred_p2,
    pipe_res_valid_p4,
    pipe_res_trk_p4,
    pipe_res_kind_p4,
    pipe_res_vic_valid_p4,
    pipe_res_vic_line_p4,
    res_now,
    res_vic_chain,
    vic_gone,
    rechain,
    rechain_trk,
    trk_reent_valid,
    trk_reent_trk,
    ing_reent_take
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_CLASSES*QUOTA_W-1:0] cfg_quota;
  input logic [TRK_NUM-1:0] active;
  input logic [TRK_NUM*CLS_W-1:0] cls_all;
  input logic [TRK_NUM*OP_W-1:0] op_all;
  input logic [TRK_NUM*LINE_W-1:0] line_all;
  input logic [TRK_NUM-1:0] retiring;
  input logic retire_valid;
  input logic [TRK_W-1:0] retire_idx;
  input logic ing_alloc_valid;
  input logic [POOL_W-1:0] ing_alloc_pool;
  input logic [CLS_W-1:0] ing_alloc_cls;
  input logic [TRK_NUM-1:0] alloc_bit;
  input logic [2:0] trk_free_valid;
  input logic [3*TRK_W-1:0] trk_free_idx;
  input logic [NUM_CLASSES-1:0] trk_cls_open;
  input logic pipe_cmp_valid_p1;
  input logic [LINE_W-1:0] pipe_cmp_line_p1;
  input logic [TRK_W-1:0] pipe_cmp_trk_p1;
  input logic trk_cmp_hit_p2;
  input logic [TRK_W-1:0] trk_cmp_pred_p2;
  input logic pipe_res_valid_p4;
  input logic [TRK_W-1:0] pipe_res_trk_p4;
  input logic [RES_W-1:0] pipe_res_kind_p4;
  input logic pipe_res_vic_valid_p4;
  input logic [LINE_W-1:0] pipe_res_vic_line_p4;
  input logic res_now;
  input logic res_vic_chain;
  input logic [TRK_NUM-1:0] vic_gone;
  input logic [TRK_NUM-1:0] rechain;
  input logic [TRK_W-1:0] rechain_trk;
  input logic trk_reent_valid;
  input logic [TRK_W-1:0] trk_reent_trk;
  input logic ing_reent_take;

  // Trackers followed by the chain model, counted from tracker 0
  localparam int N = (LIVE == 0) ? TRK_NUM : LIVE;
  localparam int SLOTS = 2 * N;
  localparam int GEN_N = (N < TRK_GEN_NUM) ? N : TRK_GEN_NUM;

  localparam [TRK_NUM-1:0] ONE = TRK_NUM'(1);

  logic started;
  logic [TRK_NUM-1:0] busy;
  logic [TRK_NUM-1:0] reent_bit;

  // Note the first cycle after reset, in which the class flags still hold
  // their reset value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  // Follow each tracker from allocation to its retirement grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      busy <= (busy & ~retiring) | alloc_bit;
    end
  end

  assign reent_bit = (trk_reent_valid && ing_reent_take) ? ONE << trk_reent_trk : '0;

  // Keep the re-entry of the last cycle, which alone can find itself as a
  // tail in its compare. A probe names a tracker that may be a busy tail.
  logic [TRK_NUM-1:0] reent_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reent_bit_q <= '0;
    else reent_bit_q <= reent_bit;
  end

  logic [NUM_CLASSES*QUOTA_W-1:0] quota_q;

  always_ff @(posedge clk) begin
    quota_q <= cfg_quota;
  end

  // Pool checks
  if (CHECKS % 2 != 0) begin : g_pool_checks
    // Allocate and offer only idle trackers, and free each allocation once
    a_chain_alloc_idle :
    assert property (@(posedge clk) disable iff (!rst_n) (alloc_bit & busy) == '0);

    a_chain_alloc_one :
    assert property (@(posedge clk) disable iff (!rst_n) (alloc_bit & (alloc_bit - 1'b1)) == '0 &&
        (alloc_bit != '0) == ing_alloc_valid);

    for (genvar p = 0; p < 3; p++) begin : g_pool
      a_chain_offer_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !trk_free_valid[p] || !busy[trk_free_idx[p*TRK_W+:TRK_W]]);
    end

    a_chain_free_once :
    assert property (@(posedge clk) disable iff (!rst_n) (retiring & ~busy) == '0);

    // Name every retirement grant on the retirement output of its cycle
    a_chain_retire_named :
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_valid == (retiring != '0) && (!retire_valid || retiring == ONE << retire_idx));
  end

  // Open a class while a general tracker is offered and its active general
  // trackers stay below its quota
  if (CHECKS / 8 % 2 != 0) begin : g_cls_checks
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      logic [7:0] count;

      always_comb begin
        count = '0;
        for (int t = 0; t < GEN_N; t++) begin
          count = count + 8'(active[t] && cls_all[t*CLS_W+:CLS_W] == CLS_W'(c));
        end
      end

      a_chain_cls_open :
      assert property (@(posedge clk) disable iff (!rst_n)
          !started || trk_cls_open[c] ==
          (trk_free_valid[POOL_GEN] && count < 8'(quota_q[c*QUOTA_W+:QUOTA_W])));
    end
  end

  // Chain model. Slot t stands for the line that tracker t requested and
  // slot N + t for the victim line that tracker t took, each a member of
  // that line's chain until the tracker retires, or for a victim line until
  // the victim has left its way. Row s of after holds the slots that were
  // members when slot s joined.
  logic [SLOTS-1:0] member;
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0][SLOTS-1:0] after;
  logic [N-1:0][LINE_W-1:0] vic_line;
  logic [N-1:0] looked;
  logic [N-1:0] hold;
  logic [N-1:0][LINE_W-1:0] hold_line;
  logic [N-1:0] wait_pred;
  logic [N-1:0] wait_vic;
  logic [N-1:0] waited;
  logic [N-1:0][TRK_W-1:0] pred;

  // Members that still hold their line
  always_comb begin
    for (int s = 0; s < SLOTS; s++) live[s] = member[s] && !(s >= N && vic_gone[s%N]);
  end

  function automatic logic is_sw(input logic [OP_W-1:0] op);
    is_sw = op == OP_SW_CLEAN || op == OP_SW_INV || op == OP_SW_CLEAN_INV || op == OP_SCRUB;
  endfunction

  function automatic logic [LINE_W-1:0] slot_line(input int s);
    slot_line = (s < N) ? line_all[s*LINE_W+:LINE_W] : vic_line[s-N];
  endfunction

  // Members of a line, retiring trackers and the trackers in skip excluded
  function automatic logic [SLOTS-1:0] members_of(input logic [LINE_W-1:0] line,
                                                  input logic [TRK_NUM-1:0] skip);
    for (int s = 0; s < SLOTS; s++) begin
      members_of[s] = live[s] && slot_line(s) == line && !retiring[s%N] && !skip[s%N];
    end
  endfunction

  // Youngest slot of a set of members: no other member joined after it
  function automatic logic [SLOTS-1:0] youngest(input logic [SLOTS-1:0] cand);
    logic [SLOTS-1:0] older_than_one;
    older_than_one = '0;
    for (int u = 0; u < SLOTS; u++) if (cand[u]) older_than_one = older_than_one | after[u];
    youngest = cand & ~older_than_one;
  endfunction

  // Join a request's line at its first result. A set and way operation has
  // no line of its own and joins only through the victim rule below.
  logic [N-1:0] res_bit;
  logic [N-1:0] join_req;

  always_comb begin
    for (int t = 0; t < N; t++) begin
      res_bit[t]  = pipe_res_valid_p4 && pipe_res_trk_p4 == TRK_W'(t);
      join_req[t] = res_bit[t] && !looked[t] && !is_sw(op_all[t*OP_W+:OP_W]);
    end
  end

  // A tracker that takes a victim or acts on a way holds that line from P5
  // until it retires, and joins its chain when the line has no members
  logic vic_p5;
  logic [TRK_W-1:0] vic_trk_p5;
  logic [LINE_W-1:0] vic_line_p5;
  logic [SLOTS-1:0] vic_members;
  logic [N-1:0] join_vic;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vic_p5 <= 1'b0;
    else
      vic_p5 <= pipe_res_valid_p4 && pipe_res_vic_valid_p4 &&
        (pipe_res_kind_p4 == RES_MISS || pipe_res_kind_p4 == RES_MNT);
  end

  always_ff @(posedge clk) begin
    vic_trk_p5  <= pipe_res_trk_p4;
    vic_line_p5 <= pipe_res_vic_line_p4;
  end

  assign vic_members = members_of(vic_line_p5, ONE << vic_trk_p5);

  always_comb begin
    for (int t = 0; t < N; t++) begin
      join_vic[t] = vic_p5 && vic_trk_p5 == TRK_W'(t) && vic_members == '0 && !retiring[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member <= '0;
      looked <= '0;
      hold   <= '0;
      for (int s = 0; s < SLOTS; s++) after[s] <= '0;
    end else begin
      for (int t = 0; t < N; t++) begin
        if (alloc_bit[t]) looked[t] <= 1'b0;
        else if (res_bit[t]) looked[t] <= 1'b1;

        if (retiring[t]) hold[t] <= 1'b0;
        else if (vic_p5 && vic_trk_p5 == TRK_W'(t)) hold[t] <= 1'b1;
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (s < N ? join_req[s] : join_vic[s-N]) begin
          member[s] <= 1'b1;
          after[s]  <= member;
          for (int u = 0; u < SLOTS; u++) after[u][s] <= 1'b0;
        end else if (retiring[s%N] || !live[s]) begin
          member[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < N; t++) begin
      if (join_vic[t]) vic_line[t] <= vic_line_p5;
      if (vic_p5 && vic_trk_p5 == TRK_W'(t)) hold_line[t] <= vic_line_p5;
    end
  end

  // Expected compare result: the youngest requester of the line, else the
  // youngest tracker that took it as victim
  logic [SLOTS-1:0] cmp_members;
  logic [SLOTS-1:0] cmp_young;
  logic [SLOTS-1:0] cmp_pick;
  logic exp_hit;
  logic [TRK_W-1:0] exp_pred;
  logic exp_vic;
  logic exp_valid_p2;
  logic exp_hit_p2;
  logic exp_vic_p2;
  logic [TRK_W-1:0] exp_pred_p2;

  assign cmp_members = members_of(pipe_cmp_line_p1, reent_bit_q);
  assign cmp_young = (cmp_members[N-1:0] != '0) ? youngest(
      {{N{1'b0}}, cmp_members[N-1:0]}
  ) : youngest(
      cmp_members
  );
  assign exp_hit = cmp_members != '0;
  assign exp_vic = exp_hit && cmp_members[N-1:0] == '0;

  always_comb begin
    exp_pred = '0;
    cmp_pick = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (cmp_young[s]) begin
        exp_pred = TRK_W'(s % N);
        cmp_pick = SLOTS'(1) << s;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) exp_valid_p2 <= 1'b0;
    else exp_valid_p2 <= pipe_cmp_valid_p1 && int'(pipe_cmp_trk_p1) < N;
  end

  always_ff @(posedge clk) begin
    exp_hit_p2  <= exp_hit;
    exp_vic_p2  <= exp_vic;
    exp_pred_p2 <= exp_pred;
  end

  // Carry each compare to P4 with the retirements of its predecessor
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
  logic cmp_exp_p3;
  logic cmp_vic_p3;
  logic cmp_exp_p4;
  logic cmp_vic_p4;
  logic pred_left;
  logic pred_free;
  logic chain_res;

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
    cmp_gone_p3 <= retiring[trk_cmp_pred_p2];
    cmp_trk_p4  <= cmp_trk_p3;
    cmp_pred_p4 <= cmp_pred_p3;
    cmp_gone_p4 <= cmp_gone_p3 || retiring[cmp_pred_p3];
    cmp_exp_p3  <= exp_valid_p2;
    cmp_vic_p3  <= exp_vic_p2;
    cmp_exp_p4  <= cmp_exp_p3;
    cmp_vic_p4  <= cmp_vic_p3;
  end

  assign pred_left = cmp_gone_p4 || retiring[cmp_pred_p4];
  // Take the victim flag of the wait from the result, which the order checks
  // hold to the model, so that the wait checks need no model of the compare
  assign pred_free = pred_left || (res_vic_chain && vic_gone[cmp_pred_p4]);
  assign chain_res = pipe_res_valid_p4 && pipe_res_kind_p4 == RES_CHAIN && cmp_valid_p4 &&
      cmp_trk_p4 == pipe_res_trk_p4;

  // Follow each chained or held-back tracker until its predecessor retires
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_pred <= '0;
      wait_vic <= '0;
      waited <= '0;
      for (int t = 0; t < N; t++) pred[t] <= '0;
    end else begin
      for (int t = 0; t < N; t++) begin
        if (alloc_bit[t]) waited[t] <= 1'b0;
        if (chain_res && pipe_res_trk_p4 == TRK_W'(t)) begin
          wait_pred[t] <= !pred_free;
          wait_vic[t] <= res_vic_chain;
          waited[t] <= waited[t] || !pred_free;
          pred[t] <= cmp_pred_p4;
        end else if (rechain[t]) begin
          wait_pred[t] <= 1'b1;
          wait_vic[t] <= 1'b1;
          waited[t] <= 1'b1;
          pred[t] <= rechain_trk;
        end else if ((retire_valid && retire_idx == pred[t]) || (wait_vic[t] && vic_gone[pred[t]])) begin
          wait_pred[t] <= 1'b0;
        end
      end
    end
  end

  // Members of the re-entering tracker's line that joined before it, and
  // trackers that hold that line as their victim. A set and way operation
  // has no line before its result.
  logic [TRK_W-1:0] reent_trk;
  logic [LINE_W-1:0] reent_line;
  logic reent_here;
  logic reent_member;
  logic reent_sw;
  logic [SLOTS-1:0] reent_older;
  logic [N-1:0] reent_holders;

  assign reent_here = trk_reent_valid && ing_reent_take && int'(trk_reent_trk) < N;
  assign reent_trk = trk_reent_trk;
  assign reent_line = line_all[reent_trk*LINE_W+:LINE_W];
  assign reent_member = member[reent_trk%N];
  assign reent_sw = is_sw(op_all[reent_trk*OP_W+:OP_W]);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      reent_older[s] = live[s] && after[reent_trk%N][s] && slot_line(s) == reent_line &&
          TRK_W'(s % N) != reent_trk;
    end
    for (int u = 0; u < N; u++) begin
      reent_holders[u] = hold[u] && !vic_gone[u] && hold_line[u] == reent_line &&
          TRK_W'(u) != reent_trk;
    end
  end

  // Wait checks
  if (CHECKS / 2 % 2 != 0) begin : g_wait_checks
    // Release a chained request at once only when its predecessor has retired
    a_chain_now :
    assert property (@(posedge clk) disable iff (!rst_n) !chain_res || res_now == pred_left);


    // Offer a chained request only after its predecessor retired, or after
    // the victim it waits for has left its way
    a_chain_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(trk_reent_valid && int'(trk_reent_trk) < N && wait_pred[trk_reent_trk%N]))
    else
      $error(
          "kl_fv_chain: tracker %0d offered before its predecessor retires", $sampled(trk_reent_trk)
      );
  end

  // Chain model checks
  if (CHECKS / 4 % 2 != 0) begin : g_order_checks
    // Find one youngest member of a line
    a_chain_young_one :
    assert property (@(posedge clk) disable iff (!rst_n) cmp_young == cmp_pick);

    // Chain a request behind the youngest tracker of its line
    a_chain_cmp_hit :
    assert property (@(posedge clk) disable iff (!rst_n) !exp_valid_p2 || trk_cmp_hit_p2 == exp_hit_p2)
    else $error("kl_fv_chain: compare hit %0b, model %0b", trk_cmp_hit_p2, exp_hit_p2);

    a_chain_cmp_pred :
    assert property (@(posedge clk) disable iff (!rst_n)
        !exp_valid_p2 || !exp_hit_p2 || trk_cmp_pred_p2 == exp_pred_p2)
    else $error("kl_fv_chain: chained behind tracker %0d, model %0d", trk_cmp_pred_p2, exp_pred_p2);

    // Tell a chained request whether it waits for its predecessor's victim
    a_chain_vic :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(chain_res && cmp_exp_p4) || res_vic_chain == cmp_vic_p4)
    else $error("kl_fv_chain: victim wait flag %0b, model %0b", res_vic_chain, cmp_vic_p4);

    // Re-enter only after every older member of the line has retired and
    // every tracker that held the line as its victim has let it go
    a_chain_fifo :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(reent_here && reent_member && reent_older != '0))
    else
      $error(
          "kl_fv_chain: tracker %0d re-enters ahead of an older tracker of its line",
          $sampled(reent_trk)
      );

    a_chain_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(reent_here && !reent_sw && reent_holders != '0))
    else
      $error(
          "kl_fv_chain: tracker %0d re-enters while its line is being evicted", $sampled(reent_trk)
      );
  end

  // Trackers outside the model never start work
  if (N < TRK_NUM) begin : g_unused
    a_chain_unused :
    assert property (@(posedge clk) disable iff (!rst_n) (alloc_bit >> N) == '0);
  end

  // Show a chained request that waited and re-entered, one that waited
  // behind a chained predecessor, and one held back by an eviction
  logic [N-1:0] pred_waited;

  always_comb begin
    for (int t = 0; t < N; t++) pred_waited[t] = waited[pred[t]%N];
  end

  c_chain_reent :
  cover property (@(posedge clk) disable iff (!rst_n) (reent_bit[N-1:0] & waited) != '0);

  c_chain_second :
  cover property (@(posedge clk) disable iff (!rst_n) (reent_bit[N-1:0] & waited & pred_waited) != '0);

  c_chain_rechain :
  cover property (@(posedge clk) disable iff (!rst_n) rechain[N-1:0] != '0);

  // Show a request chained for a victim line that re-enters once the victim
  // has left its way, before its predecessor retires
  logic [N-1:0] pred_busy;

  always_comb begin
    for (int t = 0; t < N; t++) pred_busy[t] = busy[pred[t]];
  end

  c_chain_vic_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      (reent_bit[N-1:0] & waited & wait_vic & pred_busy) != '0);

endmodule

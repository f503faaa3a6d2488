// Abstract tracker entries, pipeline and ingress around the chain unit

module kl_fv_chain_env #(
    parameter NUM_SLICES = 1,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4,
    parameter LIVE       = 3,
    parameter PROGRESS   = 0,
    parameter RUN_BOUND  = 4,
    parameter TAKE_BOUND = 8,
    parameter SETS       = 2
) (
    clk,
    rst_n,
    pick_alloc,
    pick_reent,
    pick_line,
    pick_sw,
    pick_cls,
    pick_kind,
    pick_vic,
    pick_vic_tag,
    pick_wake,
    pick_done,
    pick_block,
    pick_gone,
    pick_evb,
    pick_grant,
    pick_grant_trk,
    trk_free_valid,
    trk_free_idx,
    trk_cmp_hit_p2,
    trk_cmp_pred_p2,
    res_now,
    res_vic_chain,
    rechain,
    rechain_trk,
    pred_vic_gone,
    trk_reent_valid,
    trk_reent_trk,
    retiring,
    retire_valid,
    retire_idx,
    active,
    own_valid,
    fresh,
    reent_ready,
    evb_waiting,
    way_waiting,
    block_want,
    vic_gone,
    pred_all,
    line_all,
    vic_line_all,
    set_all,
    cls_all,
    op_all,
    ing_alloc_valid,
    ing_alloc_pool,
    ing_alloc_cls,
    ing_reent_take,
    pipe_cmp_valid_p1,
    pipe_cmp_line_p1,
    pipe_cmp_trk_p1,
    pipe_res_valid_p4,
    pipe_res_trk_p4,
    pipe_res_kind_p4,
    pipe_res_vic_valid_p4,
    pipe_res_vic_line_p4,
    pipe_res_evb_p4
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic pick_alloc;
  input logic pick_reent;
  input logic [1:0] pick_line;
  input logic pick_sw;
  input logic [CLS_W-1:0] pick_cls;
  input logic [RES_W-1:0] pick_kind;
  input logic pick_vic;
  input logic pick_vic_tag;
  input logic [LIVE-1:0] pick_wake;
  input logic [LIVE-1:0] pick_done;
  input logic [LIVE-1:0] pick_block;
  input logic [LIVE-1:0] pick_gone;
  input logic pick_evb;
  input logic pick_grant;
  input logic [1:0] pick_grant_trk;
  input logic [2:0] trk_free_valid;
  input logic [3*TRK_W-1:0] trk_free_idx;
  input logic trk_cmp_hit_p2;
  input logic [TRK_W-1:0] trk_cmp_pred_p2;
  input logic res_now;
  input logic res_vic_chain;
  input logic [TRK_NUM-1:0] rechain;
  input logic [TRK_W-1:0] rechain_trk;
  input logic [TRK_NUM-1:0] pred_vic_gone;
  input logic trk_reent_valid;
  input logic [TRK_W-1:0] trk_reent_trk;
  output logic [TRK_NUM-1:0] retiring;
  output logic retire_valid;
  output logic [TRK_W-1:0] retire_idx;
  output logic [TRK_NUM-1:0] active;
  output logic [TRK_NUM-1:0] own_valid;
  output logic [TRK_NUM-1:0] fresh;
  output logic [TRK_NUM-1:0] reent_ready;
  output logic [TRK_NUM-1:0] evb_waiting;
  output logic [TRK_NUM-1:0] way_waiting;
  output logic [TRK_NUM-1:0] block_want;
  output logic [TRK_NUM-1:0] vic_gone;
  output logic [TRK_NUM*TRK_W-1:0] pred_all;
  output logic [TRK_NUM*LINE_W-1:0] line_all;
  output logic [TRK_NUM*LINE_W-1:0] vic_line_all;
  output logic [TRK_NUM*SET_W-1:0] set_all;
  output logic [TRK_NUM*CLS_W-1:0] cls_all;
  output logic [TRK_NUM*OP_W-1:0] op_all;
  output logic ing_alloc_valid;
  output logic [POOL_W-1:0] ing_alloc_pool;
  output logic [CLS_W-1:0] ing_alloc_cls;
  output logic ing_reent_take;
  output logic pipe_cmp_valid_p1;
  output logic [LINE_W-1:0] pipe_cmp_line_p1;
  output logic [TRK_W-1:0] pipe_cmp_trk_p1;
  output logic pipe_res_valid_p4;
  output logic [TRK_W-1:0] pipe_res_trk_p4;
  output logic [RES_W-1:0] pipe_res_kind_p4;
  output logic pipe_res_vic_valid_p4;
  output logic [LINE_W-1:0] pipe_res_vic_line_p4;
  output logic [EVB_W-1:0] pipe_res_evb_p4;

  // Lines are two bits: a set bit and a tag bit of one slice. With one set
  // every lookup waits for the one before it to leave P5.
  function automatic logic [LINE_W-1:0] full_line(input logic [1:0] line);
    full_line = LINE_W'({line[1], 5'd0, line[0]});
  endfunction

  // Entry states
  typedef enum logic [2:0] {
    E_IDLE,
    E_PIPE,
    E_WAIT_CHAIN,
    E_WAIT_OTHER,
    E_READY,
    E_RUN,
    E_DONE
  } entry_t;

  entry_t [LIVE-1:0] st;
  logic [LIVE-1:0][1:0] line;
  logic [LIVE-1:0][CLS_W-1:0] cls;
  logic [LIVE-1:0] sw;
  logic [LIVE-1:0] fresh_q;
  logic [LIVE-1:0] own;
  logic [LIVE-1:0] wait_evb;
  logic [LIVE-1:0] hold;
  logic [LIVE-1:0][1:0] hold_line;
  logic [LIVE-1:0] gone;
  logic [LIVE-1:0][TRK_W-1:0] pred;
  logic [LIVE-1:0] vic_wait;
  logic [LIVE-1:0] wait_new;
  logic [LIVE-1:0][7:0] run_count;

  // Pipeline stages P1 to P5
  logic [5:1] pv;
  logic [5:1][TRK_W-1:0] ptrk;
  logic [5:1][1:0] pline;
  logic [5:1] preent;
  logic [5:1] psw;
  logic p3_chain;
  logic p4_chain;
  logic [TRK_W-1:0] p3_pred;
  logic [TRK_W-1:0] p4_pred;

  // Hold back a lookup of a set that is in P1 to P5
  function automatic logic in_flight(input logic set);
    in_flight = 1'b0;
    for (int k = 1; k <= 5; k++) if (pv[k] && pline[k][0] == set) in_flight = 1'b1;
  endfunction

  // Ingress: a re-entry or an allocation of a modelled general tracker
  logic [TRK_W-1:0] gen_offer;
  logic [1:0] new_line;
  logic [1:0] reent_line;
  logic [7:0] pend_count;

  assign gen_offer = trk_free_idx[POOL_GEN*TRK_W+:TRK_W];
  assign new_line  = {pick_line[1], pick_line[0] && SETS > 1};

  // Keep tracker numbers in the pipeline below LIVE_W bits, so that the
  // trackers outside the model drop out of the chain unit
  localparam int LIVE_W = (LIVE > 1) ? $clog2(LIVE) : 1;

  function automatic logic [TRK_W-1:0] live_trk(input logic [TRK_W-1:0] trk);
    live_trk = TRK_W'(trk[LIVE_W-1:0]);
  endfunction
  assign reent_line = line[trk_reent_trk%LIVE];
  assign ing_reent_take = pick_reent && trk_reent_valid && !in_flight(reent_line[0]);
  assign ing_alloc_valid = pick_alloc && !ing_reent_take && trk_free_valid[POOL_GEN] &&
      int'(gen_offer) < LIVE && !in_flight(
      new_line[0]
  );
  assign ing_alloc_pool = POOL_GEN;
  assign ing_alloc_cls = pick_cls;

  // Count cycles with a re-entry offer and no take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_count <= '0;
    else if (!trk_reent_valid || ing_reent_take) pend_count <= '0;
    else if (pend_count != 8'hff) pend_count <= pend_count + 1'b1;
  end

  if (PROGRESS != 0) begin : g_take
    // Take a re-entry offer within TAKE_BOUND cycles
    m_take_bound :
    assume property (@(posedge clk) disable iff (!rst_n) pend_count < 8'(TAKE_BOUND));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv <= '0;
    end else begin
      pv <= {pv[4:1], ing_alloc_valid || ing_reent_take};
    end
  end

  always_ff @(posedge clk) begin
    ptrk[1]   <= live_trk(ing_reent_take ? trk_reent_trk : gen_offer);
    pline[1]  <= ing_reent_take ? reent_line : new_line;
    preent[1] <= ing_reent_take;
    psw[1]    <= ing_reent_take ? sw[trk_reent_trk%LIVE] : pick_sw && PROGRESS == 0;
    for (int k = 2; k <= 5; k++) begin
      ptrk[k]   <= ptrk[k-1];
      pline[k]  <= pline[k-1];
      preent[k] <= preent[k-1];
      psw[k]    <= psw[k-1];
    end
    p3_chain <= trk_cmp_hit_p2 && !preent[2] && !psw[2];
    p3_pred  <= trk_cmp_pred_p2;
    p4_chain <= p3_chain;
    p4_pred  <= p3_pred;
  end

  assign pipe_cmp_valid_p1 = pv[1] && !psw[1];
  assign pipe_cmp_line_p1  = full_line(pline[1]);
  assign pipe_cmp_trk_p1   = ptrk[1];

  // Lookup result. A victim or a way of a set and way operation may hold a
  // line only when no tracker owns it or evicts it still and every tracker
  // of the line waits in its chain, for the eviction buffer or to re-enter.
  // A tracker that waits for a way has a line that is in no way, and so has
  // one that waits for a victim of its line, because that victim has left
  // its way and only the waiting tracker can fill the line again.
  logic [1:0] res_line;
  logic [1:0] vic_line;
  logic vic_ok;
  logic [RES_W-1:0] kind;

  assign res_line = pline[4];
  assign vic_line = {pick_vic_tag, res_line[0]};

  always_comb begin
    vic_ok = psw[4] || vic_line != res_line;
    for (int u = 0; u < LIVE; u++) begin
      if (st[u] != E_IDLE && TRK_W'(u) != ptrk[4]) begin
        if (line[u] == vic_line && !(st[u] == E_READY || st[u] == E_WAIT_CHAIN ||
                                     (st[u] == E_WAIT_OTHER && wait_evb[u])))
          vic_ok = 1'b0;
        if (hold[u] && !gone[u] && hold_line[u] == vic_line) vic_ok = 1'b0;
        if (st[u] == E_WAIT_CHAIN && vic_wait[u] && line[u] == vic_line) vic_ok = 1'b0;
      end
    end
  end

  always_comb begin
    kind = pick_kind;
    if (p4_chain) begin
      kind = RES_CHAIN;
    end else if (psw[4]) begin
      kind = (pick_kind == RES_MNT && vic_ok) ? RES_MNT : RES_NO_WAY;
    end else if (PROGRESS != 0) begin
      kind = (pick_kind == RES_MISS) ? RES_MISS : (pick_kind == RES_NOALLOC_MISS) ?
          RES_NOALLOC_MISS : RES_HIT;
    end else if (pick_kind == RES_CHAIN || pick_kind == RES_MNT) begin
      kind = RES_HIT;
    end
  end

  assign pipe_res_valid_p4 = pv[4];
  assign pipe_res_trk_p4 = ptrk[4];
  assign pipe_res_kind_p4 = kind;
  assign pipe_res_vic_valid_p4 = PROGRESS == 0 && (pick_vic || psw[4]) && vic_ok &&
      (kind == RES_MISS || kind == RES_MNT);
  assign pipe_res_vic_line_p4 = full_line(vic_line);
  assign pipe_res_evb_p4 = EVB_W'(pick_evb);

  // Retire one finished tracker per cycle: a free pick, or the lowest one
  // when the wake-up bound is proved
  logic [LIVE-1:0] done;
  logic [LIVE-1:0] grant;

  always_comb begin
    grant = '0;
    if (PROGRESS != 0) begin
      for (int t = LIVE - 1; t >= 0; t--) if (done[t]) grant = LIVE'(1) << t;
    end else if (pick_grant && int'(pick_grant_trk) < LIVE && done[pick_grant_trk]) begin
      grant[pick_grant_trk] = 1'b1;
    end
  end

  always_comb begin
    retiring   = '0;
    retire_idx = '0;
    for (int t = 0; t < LIVE; t++) begin
      retiring[t] = grant[t];
      if (grant[t]) retire_idx = TRK_W'(t);
    end
  end

  assign retire_valid = grant != '0;

  // Entries
  logic [TRK_NUM-1:0] alloc_bit;
  logic [TRK_NUM-1:0] reent_bit;

  always_comb begin
    alloc_bit = '0;
    reent_bit = '0;
    if (ing_alloc_valid) alloc_bit[gen_offer] = 1'b1;
    if (ing_reent_take) reent_bit[trk_reent_trk] = 1'b1;
  end

  for (genvar t = 0; t < LIVE; t++) begin : g_entry
    logic res_here;
    logic vic_here;

    assign res_here = pv[4] && ptrk[4] == TRK_W'(t);
    assign vic_here = res_here && pipe_res_vic_valid_p4;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        st[t] <= E_IDLE;
        line[t] <= '0;
        cls[t] <= '0;
        sw[t] <= 1'b0;
        fresh_q[t] <= 1'b0;
        own[t] <= 1'b0;
        wait_evb[t] <= 1'b0;
        hold[t] <= 1'b0;
        hold_line[t] <= '0;
        gone[t] <= 1'b0;
        pred[t] <= '0;
        vic_wait[t] <= 1'b0;
        wait_new[t] <= 1'b0;
        run_count[t] <= '0;
      end else begin
        wait_new[t] <= res_here || rechain[t];

        // A fill lets its victim line go once the victim has left its way,
        // at a free time; set and way operations never do
        if (retiring[t] || res_here || st[t] == E_IDLE) gone[t] <= 1'b0;
        else if (st[t] == E_RUN && hold[t] && !sw[t] && pick_gone[t] && PROGRESS == 0)
          gone[t] <= 1'b1;

        if (st[t] == E_IDLE) fresh_q[t] <= 1'b1;
        else if (reent_bit[t]) fresh_q[t] <= 1'b0;

        if (retiring[t]) begin
          st[t]   <= E_IDLE;
          own[t]  <= 1'b0;
          hold[t] <= 1'b0;
        end else if (alloc_bit[t]) begin
          st[t]   <= E_PIPE;
          line[t] <= new_line;
          cls[t]  <= pick_cls;
          sw[t]   <= pick_sw && PROGRESS == 0;
        end else if (reent_bit[t]) begin
          st[t] <= E_PIPE;
        end else if (res_here) begin
          if (vic_here) begin
            hold[t] <= 1'b1;
            hold_line[t] <= vic_line;
          end
          case (kind)
            RES_CHAIN: begin
              st[t] <= res_now ? E_READY : E_WAIT_CHAIN;
              pred[t] <= p4_pred;
              vic_wait[t] <= res_vic_chain;
            end
            RES_EVB_WAIT, RES_NO_WAY: begin
              st[t] <= res_now ? E_READY : E_WAIT_OTHER;
              wait_evb[t] <= kind == RES_EVB_WAIT;
            end
            RES_REPLAY: begin
              st[t] <= E_READY;
            end
            default: begin
              st[t] <= E_RUN;
              own[t] <= kind != RES_NOALLOC_MISS;
              run_count[t] <= '0;
              if (kind == RES_MNT) line[t] <= vic_line;
            end
          endcase
        end else if (rechain[t]) begin
          st[t] <= E_WAIT_CHAIN;
          pred[t] <= rechain_trk;
          vic_wait[t] <= 1'b1;
        end else if (st[t] == E_WAIT_CHAIN && ((retire_valid && retire_idx == pred[t]) ||
                                               (vic_wait[t] && !wait_new[t] && pred_vic_gone[t]))) begin
          st[t] <= E_READY;
        end else if (st[t] == E_WAIT_OTHER && pick_wake[t] && PROGRESS == 0) begin
          st[t] <= E_READY;
        end else if (st[t] == E_RUN) begin
          run_count[t] <= run_count[t] + 1'b1;
          if (pick_done[t] || (PROGRESS != 0 && run_count[t] >= 8'(RUN_BOUND - 1))) st[t] <= E_DONE;
        end
      end
    end

    assign active[t] = st[t] != E_IDLE;
    assign own_valid[t] = active[t] && own[t];
    assign fresh[t] = fresh_q[t];
    assign reent_ready[t] = st[t] == E_READY;
    assign evb_waiting[t] = st[t] == E_WAIT_OTHER && wait_evb[t];
    assign way_waiting[t] = st[t] == E_WAIT_OTHER && !wait_evb[t];
    assign block_want[t] = PROGRESS == 0 && pick_block[t] && active[t] && st[t] != E_RUN &&
        st[t] != E_DONE;
    assign vic_gone[t] = gone[t];
    assign pred_all[t*TRK_W+:TRK_W] = pred[t];
    assign line_all[t*LINE_W+:LINE_W] = full_line(line[t]);
    assign vic_line_all[t*LINE_W+:LINE_W] = full_line(hold_line[t]);
    assign set_all[t*SET_W+:SET_W] = SET_W'(line[t][0]);
    assign cls_all[t*CLS_W+:CLS_W] = cls[t];
    assign op_all[t*OP_W+:OP_W] = sw[t] ? OP_SW_INV : OP_RD_SHARED;
    assign done[t] = st[t] == E_DONE;
  end

  // Trackers outside the model stay idle
  for (genvar t = LIVE; t < TRK_NUM; t++) begin : g_idle
    assign active[t] = 1'b0;
    assign own_valid[t] = 1'b0;
    assign fresh[t] = 1'b1;
    assign reent_ready[t] = 1'b0;
    assign evb_waiting[t] = 1'b0;
    assign way_waiting[t] = 1'b0;
    assign block_want[t] = 1'b0;
    assign vic_gone[t] = 1'b0;
    assign pred_all[t*TRK_W+:TRK_W] = '0;
    assign line_all[t*LINE_W+:LINE_W] = '0;
    assign vic_line_all[t*LINE_W+:LINE_W] = '0;
    assign set_all[t*SET_W+:SET_W] = '0;
    assign cls_all[t*CLS_W+:CLS_W] = '0;
    assign op_all[t*OP_W+:OP_W] = OP_RD_SHARED;
  end

  // Offer re-entries of modelled trackers only
  a_env_reent_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ing_reent_take || int'(trk_reent_trk) < LIVE);

endmodule

// Tracker checker

module kl_chk_trk #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS = 2048,
    parameter NUM_WAYS = 16,
    parameter NUM_CORES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [63:0] active,
    input logic [63:0] own_valid,
    input logic [64*$clog2(NUM_SETS)-1:0] own_set,
    input logic [64*$clog2(NUM_WAYS)-1:0] own_way,
    input logic [2:0] trk_free_valid,
    input logic [17:0] trk_free_idx,
    input logic ing_alloc_valid,
    input logic [5:0] ing_alloc_trk,
    input logic [1:0] ing_alloc_pool,
    input logic pipe_res_valid_p4,
    input logic [5:0] pipe_res_trk_p4,
    input logic trk_reent_valid,
    input logic [5:0] trk_reent_trk,
    input logic ing_reent_take,
    input logic trk_retire_valid,
    input logic [5:0] trk_retire_idx,
    input logic trk_tag_wr_valid,
    input logic tag_trk_wr_ready,
    input logic [$clog2(NUM_SETS)-1:0] trk_tag_wr_set,
    input logic [$clog2(NUM_WAYS)-1:0] trk_tag_wr_way,
    input logic trk_dat_rd_valid,
    input logic dat_trk_rd_ready,
    input logic trk_dat_wr_valid,
    input logic dat_trk_wr_ready,
    input logic trk_dout_valid,
    input logic dout_trk_ready,
    input logic trk_ar_valid,
    input logic axim_ar_ready,
    input logic [37:0] trk_ar_line,
    input logic [5:0] trk_ar_id,
    input logic [63:0] rq_mem,
    input logic [63:0] mem_rd,
    input logic [63:0] mem_wr,
    input logic [63:0] gnt_mem,
    input logic [64*4-1:0] cls_all,
    input logic [15:0] mbw_allow,
    input logic mbw_gnt_valid,
    input logic [3:0] mbw_gnt_cls,
    input logic mbw_gnt_rd,
    input logic mbw_gnt_wr,
    input logic [5:0] mbw_gnt_trk,
    input logic [15:0] mbw_ask_cls,
    input logic slice_drsp_valid,
    input logic fab_drsp_ready,
    input logic [15:0] slice_drsp_flit,
    input logic trk_evb_alloc_valid,
    input logic evb_alloc_ready,
    input logic buf_r_line_valid,
    input logic buf_skid_valid,
    input logic vq_valid,
    input logic vq_empty,
    input logic [63:0] at_op,
    input logic [63:0] ack_expect,
    input logic at_in_valid,
    input logic [5:0] at_in_trk,
    input logic trk_at_valid,
    input logic dout_at_take,
    input logic [5:0] at_take_trk,
    input logic at_queued,
    input logic at_head_done,
    input logic [63:0] ans_done_bit,
    input logic mrg_done_valid,
    input logic [5:0] mrg_done_trk,
    input logic mrg_done_refetch
);

  `include "kl_params.vh"
  `include "kl_msg.vh"

  // Asks of each class
  logic [15:0] ask_now;
  logic [15:0] ask_last;

  always_comb begin
    ask_now = '0;
    for (int t = 0; t < 64; t++) if (rq_mem[t]) ask_now[cls_all[t*4+:4]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ask_last <= '0;
    else ask_last <= ask_now;
  end

  // Measure the ingress take limit of re-entries as the run shows it, since
  // the specification gives it no bound. An offer left untaken for n cycles
  // makes it n + 1.
  longint take_wait;
  longint take_limit;
  bit atomics_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_wait <= 0;
      take_limit <= 1;
      atomics_seen <= 1'b0;
    end else begin
      if (trk_reent_valid && !ing_reent_take) take_wait <= take_wait + 1;
      else take_wait <= 0;
      if (take_wait + 1 > take_limit) take_limit <= take_wait + 1;
      if (|at_op) atomics_seen <= 1'b1;
    end
  end

  // Retirement bound from the environment limits that the testbench set
  longint retire_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retire_bound <= 0;
    else
      retire_bound <= kl_chk_limits_pkg::retire_bound(
          NUM_SLICES, NUM_CORES, TRK_NUM, EVB_NUM, take_limit, atomics_seen
      );
  end

  // Cycles each tracker has been active
  longint age[64];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 64; t++) age[t] <= 0;
    end else begin
      for (int t = 0; t < 64; t++) begin
        if (!active[t]) age[t] <= 0;
        else age[t] <= age[t] + 1;
      end
    end
  end

  logic over_bound;
  logic own_twice;
  longint oldest;

  always_comb begin
    oldest = 0;
    for (int t = 0; t < 64; t++) if (age[t] > oldest) oldest = age[t];
    over_bound = retire_bound != 0 && oldest > retire_bound;
    own_twice = 1'b0;
    for (int i = 0; i < 64; i++) begin
      for (int j = i + 1; j < 64; j++) begin
        if (own_valid[i] && own_valid[j] && own_set[i*SET_W+:SET_W] == own_set[j*SET_W+:SET_W] &&
            own_way[i*WAY_W+:WAY_W] == own_way[j*WAY_W+:WAY_W])
          own_twice = 1'b1;
      end
    end
  end

  // Every tracker retires within the bound
  a_retire_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !over_bound)
  else
    $error(
        "kl_chk_trk: a tracker stayed active for %0d cycles, past the retirement bound of %0d in %m",
        oldest,
        retire_bound
    );

  // One owner per way
  a_own_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !own_twice)
  else $error("kl_chk_trk: two trackers own one way");

  // Allocation takes a free tracker of the named pool
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) ing_alloc_valid |-> !active[ing_alloc_trk])
  else $error("kl_chk_trk: allocation of active tracker %0d", ing_alloc_trk);

  // The tracker file allocates from its pool's offer by pool alone, so
  // ingress must name exactly the offered index of a pool that has one
  a_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_alloc_valid |-> trk_free_valid[ing_alloc_pool] &&
      (ing_alloc_trk == trk_free_idx[ing_alloc_pool*6+:6]))
  else
    $error(
        "kl_chk_trk: allocation of tracker %0d is not the offer of pool %0d",
        ing_alloc_trk,
        ing_alloc_pool
    );

  a_offer_free_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_valid[0] |-> !active[trk_free_idx[0+:6]] && trk_free_idx[0+:6] < TRK_WB_BASE)
  else $error("kl_chk_trk: general offer is busy or outside its pool");

  a_offer_free_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_valid[1] |-> !active[trk_free_idx[6+:6]] && trk_free_idx[6+:6] >= TRK_WB_BASE &&
      trk_free_idx[6+:6] < TRK_SNP_BASE)
  else $error("kl_chk_trk: write-back offer is busy or outside its pool");

  a_offer_free_snp :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_valid[2] |-> !active[trk_free_idx[12+:6]] && trk_free_idx[12+:6] >= TRK_SNP_BASE)
  else $error("kl_chk_trk: snoop offer is busy or outside its pool");

  // Results, re-entries and retirements name active trackers
  a_res_active :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_res_valid_p4 |-> active[pipe_res_trk_p4])
  else $error("kl_chk_trk: result for idle tracker %0d", pipe_res_trk_p4);

  a_reent_active :
  assert property (@(posedge clk) disable iff (!rst_n) trk_reent_valid |-> active[trk_reent_trk])
  else $error("kl_chk_trk: re-entry offered for idle tracker %0d", trk_reent_trk);

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ing_reent_take |-> trk_reent_valid)
  else $error("kl_chk_trk: re-entry taken with nothing offered");

  a_retire_active :
  assert property (@(posedge clk) disable iff (!rst_n) trk_retire_valid |-> active[trk_retire_idx])
  else $error("kl_chk_trk: retirement of idle tracker %0d", trk_retire_idx);

  // Requests hold until taken
  a_tag_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_tag_wr_valid && !tag_trk_wr_ready |=> trk_tag_wr_valid && $stable(
      {trk_tag_wr_set, trk_tag_wr_way}
  ))
  else $error("kl_chk_trk: finish write withdrawn");

  a_dat_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dat_rd_valid && !dat_trk_rd_ready |=> trk_dat_rd_valid)
  else $error("kl_chk_trk: array read withdrawn");

  a_dat_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dat_wr_valid && !dat_trk_wr_ready |=> trk_dat_wr_valid)
  else $error("kl_chk_trk: array write withdrawn");

  a_dout_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dout_valid && !dout_trk_ready |=> trk_dout_valid)
  else $error("kl_chk_trk: data-out line withdrawn");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ar_valid && !axim_ar_ready |=> trk_ar_valid && $stable(
      {trk_ar_line, trk_ar_id}
  ))
  else $error("kl_chk_trk: read request withdrawn");

  a_drsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_drsp_valid && !fab_drsp_ready |=> slice_drsp_valid && $stable(
      slice_drsp_flit
  ))
  else $error("kl_chk_trk: RSP down flit withdrawn");

  a_ealloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_evb_alloc_valid && !evb_alloc_ready |=> trk_evb_alloc_valid)
  else $error("kl_chk_trk: eviction-buffer reservation withdrawn");

  // One memory grant at a time, named on the grant outputs, for a raised
  // ask of an allowed class, with the charge that the ask holds
  a_mbw_gnt_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      gnt_mem == (mbw_gnt_valid ? 64'd1 << mbw_gnt_trk : 64'd0))
  else $error("kl_chk_trk: memory grants %h do not match the grant outputs", gnt_mem);

  a_mbw_gnt_ask :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbw_gnt_valid |-> rq_mem[mbw_gnt_trk] && mbw_allow[mbw_gnt_cls] &&
      cls_all[mbw_gnt_trk*4+:4] == mbw_gnt_cls && mem_rd[mbw_gnt_trk] == mbw_gnt_rd &&
      mem_wr[mbw_gnt_trk] == mbw_gnt_wr && (mbw_gnt_rd || mbw_gnt_wr))
  else $error("kl_chk_trk: memory grant of tracker %0d does not match its ask", mbw_gnt_trk);

  // A read's grant is its AR handshake
  a_mbw_gnt_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_ar_valid && axim_ar_ready) == (mbw_gnt_valid && mbw_gnt_rd) &&
      (!(trk_ar_valid && axim_ar_ready) || trk_ar_id == mbw_gnt_trk))
  else $error("kl_chk_trk: AR handshake of tracker %0d without its read grant", trk_ar_id);

  // Flag a class that asked for two cycles, and only one that asked
  a_mbw_ask_cls :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ask_now & ask_last) & ~mbw_ask_cls) == '0 && (mbw_ask_cls & ~(ask_now | ask_last)) == '0)
  else $error("kl_chk_trk: classes with asks %h flagged as %h", ask_now, mbw_ask_cls);

  // Atomic messages of each tracker since its allocation
  logic [63:0] at_go_seen;
  logic [63:0] at_opnd_seen;
  logic [63:0] at_answer_seen;
  logic drsp_take;
  logic [5:0] drsp_trk;
  logic drsp_at_go;

  assign drsp_take  = slice_drsp_valid && fab_drsp_ready;
  assign drsp_trk   = slice_drsp_flit[DRSP_TRK_LSB+:6];
  assign drsp_at_go = slice_drsp_flit[DRSP_OP_LSB+:DRSP_OP_W] == DRSP_AT_GO;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_go_seen <= '0;
      at_opnd_seen <= '0;
      at_answer_seen <= '0;
    end else begin
      for (int t = 0; t < 64; t++) begin
        if (ing_alloc_valid && ing_alloc_trk == t) begin
          at_go_seen[t] <= 1'b0;
          at_opnd_seen[t] <= 1'b0;
          at_answer_seen[t] <= 1'b0;
        end else begin
          if (drsp_take && drsp_at_go && drsp_trk == t) at_go_seen[t] <= 1'b1;
          if (at_in_valid && at_in_trk == t) at_opnd_seen[t] <= 1'b1;
          if (dout_at_take && at_take_trk == t) at_answer_seen[t] <= 1'b1;
        end
      end
    end
  end

  // AT_GO once, and only for an atomic
  a_at_go_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      drsp_take && drsp_at_go |-> at_op[drsp_trk] && !at_go_seen[drsp_trk])
  else $error("kl_chk_trk: AT_GO from tracker %0d that is no atomic or sent one", drsp_trk);

  // Take an operand only after AT_GO and only once
  a_at_opnd_after_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_in_valid |-> at_op[at_in_trk] && at_go_seen[at_in_trk] && !at_opnd_seen[at_in_trk])
  else $error("kl_chk_trk: operand taken by tracker %0d out of turn", at_in_trk);

  // DATA_AT once per atomic
  a_at_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      dout_at_take |-> at_op[at_take_trk] && !at_answer_seen[at_take_trk])
  else $error("kl_chk_trk: second DATA_AT from tracker %0d", at_take_trk);

  // An atomic retires only after its AT_DATA and its DATA_AT
  a_at_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_retire_valid && at_op[trk_retire_idx] |->
      at_opnd_seen[trk_retire_idx] && at_answer_seen[trk_retire_idx])
  else
    $error("kl_chk_trk: atomic tracker %0d retires before its AT_DATA or DATA_AT", trk_retire_idx);

  // No COMP_ACK is waited for after DATA_AT
  a_at_no_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(at_op & ack_expect)))
  else $error("kl_chk_trk: an atomic tracker waits for a COMP_ACK");

  // The answer is held until data out takes it
  a_at_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_at_valid && !dout_at_take |=> trk_at_valid)
  else $error("kl_chk_trk: DATA_AT withdrawn");

  // The tracker told that its answer is taken is the one whose result or
  // queued answer data out takes, and no other
  a_at_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ans_done_bit == ((dout_at_take && at_queued) ? (64'd1 << at_take_trk) : 64'd0))
  else $error("kl_chk_trk: answer strobe %h does not match the DATA_AT taken", ans_done_bit);

  // Every merge result of an atomic meets the oldest atomic in flight
  a_at_result_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_done_valid && at_op[mrg_done_trk] |-> at_head_done)
  else $error("kl_chk_trk: merge result of tracker %0d is not the oldest in flight", mrg_done_trk);

  // Count the merge results that found an uncorrectable word in a clean
  // line, per allocation. The first sends the request round again, the
  // second ends it.
  logic [63:0] refetch_once;
  logic [63:0] refetch_twice;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refetch_once  <= '0;
      refetch_twice <= '0;
    end else begin
      if (mrg_done_valid && mrg_done_refetch) begin
        if (refetch_once[mrg_done_trk]) refetch_twice[mrg_done_trk] <= 1'b1;
        refetch_once[mrg_done_trk] <= 1'b1;
      end
      if (ing_alloc_valid) begin
        refetch_once[ing_alloc_trk]  <= 1'b0;
        refetch_twice[ing_alloc_trk] <= 1'b0;
      end
    end
  end

  a_refetch_at_most_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_done_valid && mrg_done_refetch |-> !refetch_twice[mrg_done_trk])
  else $error("kl_chk_trk: tracker %0d found an uncorrectable word in a third merge", mrg_done_trk);

  a_no_reent_after_second_refetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_reent_valid |-> !refetch_twice[trk_reent_trk])
  else $error("kl_chk_trk: tracker %0d re-enters after its re-run found an uncorrectable word",
              trk_reent_trk);

  // The registered valid of the victim queue follows its count
  a_vq_valid :
  assert property (@(posedge clk) disable iff (!rst_n) vq_valid == !vq_empty)
  else $error("kl_chk_trk: victim queue valid %0b with empty %0b", vq_valid, vq_empty);

  // R and DAT up always sink: an R line never finds the skid busy
  a_buf_sink :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_r_line_valid && buf_skid_valid))
  else $error("kl_chk_trk: buffer write port overrun");

endmodule

bind kl_trk kl_chk_trk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_trk (
    .clk                (clk),
    .rst_n              (rst_n),
    .active             (active),
    .own_valid          (own_valid),
    .own_set            (set_all),
    .own_way            (own_way_all),
    .trk_free_valid     (trk_free_valid),
    .trk_free_idx       (trk_free_idx),
    .ing_alloc_valid    (ing_alloc_valid),
    .ing_alloc_trk      (ing_alloc_trk),
    .ing_alloc_pool     (ing_alloc_pool),
    .pipe_res_valid_p4  (pipe_res_valid_p4),
    .pipe_res_trk_p4    (pipe_res_trk_p4),
    .trk_reent_valid    (trk_reent_valid),
    .trk_reent_trk      (trk_reent_trk),
    .ing_reent_take     (ing_reent_take),
    .trk_retire_valid   (trk_retire_valid),
    .trk_retire_idx     (trk_retire_idx),
    .trk_tag_wr_valid   (trk_tag_wr_valid),
    .tag_trk_wr_ready   (tag_trk_wr_ready),
    .trk_tag_wr_set     (trk_tag_wr_set),
    .trk_tag_wr_way     (trk_tag_wr_way),
    .trk_dat_rd_valid   (trk_dat_rd_valid),
    .dat_trk_rd_ready   (dat_trk_rd_ready),
    .trk_dat_wr_valid   (trk_dat_wr_valid),
    .dat_trk_wr_ready   (dat_trk_wr_ready),
    .trk_dout_valid     (trk_dout_valid),
    .dout_trk_ready     (dout_trk_ready),
    .trk_ar_valid       (trk_ar_valid),
    .axim_ar_ready      (axim_ar_ready),
    .trk_ar_line        (trk_ar_line),
    .trk_ar_id          (trk_ar_id),
    .rq_mem             (rq_mem),
    .mem_rd             (mem_rd_all),
    .mem_wr             (mem_wr_all),
    .gnt_mem            (gnt_mem),
    .cls_all            (cls_all),
    .mbw_allow          (mbw_allow),
    .mbw_gnt_valid      (mbw_gnt_valid),
    .mbw_gnt_cls        (mbw_gnt_cls),
    .mbw_gnt_rd         (mbw_gnt_rd),
    .mbw_gnt_wr         (mbw_gnt_wr),
    .mbw_gnt_trk        (mbw_gnt_trk),
    .mbw_ask_cls        (mbw_ask_cls),
    .slice_drsp_valid   (slice_drsp_valid),
    .fab_drsp_ready     (fab_drsp_ready),
    .slice_drsp_flit    (slice_drsp_flit),
    .trk_evb_alloc_valid(trk_evb_alloc_valid),
    .evb_alloc_ready    (evb_alloc_ready),
    .buf_r_line_valid   (u_buf.r_line_valid),
    .buf_skid_valid     (u_buf.skid_valid),
    .vq_valid           (u_buf.vq_valid),
    .vq_empty           (u_buf.vq_empty),
    .at_op              (at_op_all),
    .ack_expect         (u_table.ack_expect),
    .at_in_valid        (at_in_valid),
    .at_in_trk          (at_in_trk),
    .trk_at_valid       (trk_at_valid),
    .dout_at_take       (trk_at_valid && dout_at_ready),
    .at_take_trk        (trk_at_tag[DT_TRK_LSB+:TRK_W]),
    .at_queued          (u_ans.queued),
    .at_head_done       (u_ans.done_at),
    .ans_done_bit       (u_table.ans_done_bit),
    .mrg_done_valid     (dat_mrg_done_valid),
    .mrg_done_trk       (dat_mrg_done_trk),
    .mrg_done_refetch   (dat_mrg_done_refetch)
);

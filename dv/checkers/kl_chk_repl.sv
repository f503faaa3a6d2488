// Replacement engine checker

module kl_chk_repl #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    valid_p4,
    hit_p4,
    cand_p4,
    valid_ways_p4,
    pipe_rp_commit_p4,
    alloc_p4,
    policy_p4,
    rs_p4,
    release_lfsr,
    escape_taken_p4,
    escape_way_p4,
    repl_victim_valid_p4,
    repl_victim_way_p4,
    repl_rs_wr_valid_p5,
    repl_rs_wr_data_p5,
    repl_escape_points,
    epoch_end,
    epoch_log2,
    hist_next,
    epoch_end_p5,
    escape_mask_next
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  localparam int HIST_W = 16;

  input logic clk;
  input logic rst_n;
  input logic valid_p4;
  input logic hit_p4;
  input logic [NUM_WAYS-1:0] cand_p4;
  input logic [NUM_WAYS-1:0] valid_ways_p4;
  input logic pipe_rp_commit_p4;
  input logic alloc_p4;
  input logic [POLICY_W-1:0] policy_p4;
  input logic [RS_SET_W-1:0] rs_p4;
  input logic [15:0] release_lfsr;
  input logic escape_taken_p4;
  input logic [WAY_W-1:0] escape_way_p4;
  input logic repl_victim_valid_p4;
  input logic [WAY_W-1:0] repl_victim_way_p4;
  input logic repl_rs_wr_valid_p5;
  input logic [RS_SET_W-1:0] repl_rs_wr_data_p5;
  input logic [11:0] repl_escape_points;
  input logic epoch_end;
  input logic [4:0] epoch_log2;
  input logic [NUM_WAYS*HIST_W-1:0] hist_next;
  input logic epoch_end_p5;
  input logic [3*NUM_WAYS-1:0] escape_mask_next;

  localparam int EP1_RESET = NUM_WAYS / 4;
  localparam int EP2_RESET = NUM_WAYS / 2;

  // Release register as specified
  localparam logic [15:0] RELEASE_RESET = 16'hACE1;
  localparam logic [15:0] RELEASE_XOR = 16'hB400;

  int edge_now;
  int ep0_want;
  int rise_first;
  int rise_second;
  logic [3*NUM_WAYS-1:0] mask_want;
  logic [WAY_W-1:0] oldest_want;
  logic all_valid_p4;
  logic release_draw;
  logic [15:0] release_want;

  // One field of every way forms a permutation of 0 to NUM_WAYS-1
  function automatic bit field_permutation(logic [RS_SET_W-1:0] state, int lsb);
    logic [NUM_WAYS-1:0] seen = '0;
    for (int w = 0; w < NUM_WAYS; w++) seen[state[w*RS_WAY_W+lsb+:POS_W]] = 1'b1;
    return &seen;
  endfunction

  function automatic bit parity_good(logic [RS_SET_W-1:0] state);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (^state[w*RS_WAY_W+:RS_WAY_W]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [15:0] release_step(logic [15:0] value);
    return value[0] ? (value >> 1) ^ RELEASE_XOR : value >> 1;
  endfunction

  function automatic int escape_value(int count, int log2_n);
    if (count == 0) return log2_n + 1;
    if ($clog2(count) >= log2_n) return 0;
    return log2_n - $clog2(count);
  endfunction

  // Find the lower edge, and the first two rises of the escape value above ep0
  always_comb begin
    int seen;
    int here;
    int below;
    edge_now = 0;
    for (int k = NUM_WAYS - 1; k >= 1; k--) begin
      if (hist_next[k*HIST_W+:HIST_W] < hist_next[(k-1)*HIST_W+:HIST_W]) edge_now = k;
    end
    ep0_want = (edge_now > 2) ? edge_now - 1 : 1;

    seen = 0;
    rise_first = 0;
    rise_second = 0;
    for (int k = ep0_want + 1; k < NUM_WAYS; k++) begin
      here  = escape_value(hist_next[k*HIST_W+:HIST_W], epoch_log2);
      below = escape_value(hist_next[(k-1)*HIST_W+:HIST_W], epoch_log2);
      if (here > below) begin
        if (seen == 0) rise_first = k;
        if (seen == 1) rise_second = k;
        seen++;
      end
    end

    for (int k = 0; k < NUM_WAYS; k++) begin
      mask_want[k] = k >= ep0_want;
      mask_want[NUM_WAYS+k] = k >= ((rise_first != 0) ? rise_first : EP1_RESET);
      mask_want[2*NUM_WAYS+k] = k >= ((rise_second != 0) ? rise_second : EP2_RESET);
    end
  end

  // Find the candidate with the largest recency rank, the lowest way on a tie
  always_comb begin
    int rank_max;
    rank_max = -1;
    oldest_want = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (cand_p4[w] && int'(rs_p4[w*RS_WAY_W+RS_RECENCY_LSB+:POS_W]) > rank_max) begin
        rank_max = int'(rs_p4[w*RS_WAY_W+RS_RECENCY_LSB+:POS_W]);
        oldest_want = w[WAY_W-1:0];
      end
    end
  end

  assign all_valid_p4 = (cand_p4 != '0) && ((cand_p4 & ~valid_ways_p4) == '0);
  assign release_draw = release_lfsr[2:0] == 3'd0;
  assign release_want = alloc_p4 ? release_step(release_lfsr) : release_lfsr;

  // Written set state
  a_fill_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) repl_rs_wr_valid_p5 |-> field_permutation(
      repl_rs_wr_data_p5, RS_FILL_LSB
  ))
  else $error("kl_chk_repl: fill positions written are not a permutation in %m");

  a_recency_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) repl_rs_wr_valid_p5 |-> field_permutation(
      repl_rs_wr_data_p5, RS_RECENCY_LSB
  ))
  else $error("kl_chk_repl: recency ranks written are not a permutation in %m");

  a_parity_written :
  assert property (@(posedge clk) disable iff (!rst_n) repl_rs_wr_valid_p5 |-> parity_good(
      repl_rs_wr_data_p5
  ))
  else $error("kl_chk_repl: state written with bad parity in %m");

  // Victim choice
  a_victim_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    repl_victim_valid_p4 |-> cand_p4[repl_victim_way_p4])
  else $error("kl_chk_repl: victim %0d is not a candidate in %m", repl_victim_way_p4);

  a_invalid_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (repl_victim_valid_p4 && (cand_p4 & ~valid_ways_p4) != '0) |->
      !valid_ways_p4[repl_victim_way_p4])
  else $error("kl_chk_repl: valid victim chosen over an invalid candidate in %m");

  a_victim_when_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_p4 |-> (repl_victim_valid_p4 == (cand_p4 != '0)))
  else $error("kl_chk_repl: victim valid disagrees with the candidate mask in %m");

  // LRU, and P0 to P2 on a release draw, evict the oldest candidate
  a_victim_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_p4 && all_valid_p4 && (policy_p4 == POLICY_LRU || release_draw)) |->
      repl_victim_way_p4 == oldest_want)
  else
    $error(
        "kl_chk_repl: victim %0d under policy %0d with draw %0b, oldest candidate %0d in %m",
        $sampled(
            repl_victim_way_p4
        ),
        $sampled(
            policy_p4
        ),
        $sampled(
            release_draw
        ),
        $sampled(
            oldest_want
        )
    );

  // An allocation needs a victim
  a_alloc_has_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_p4 && pipe_rp_commit_p4 && !hit_p4) |-> repl_victim_valid_p4)
  else $error("kl_chk_repl: allocation committed without a victim in %m");

  // Escape points stay inside the set
  a_points_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (repl_escape_points[3:0] < NUM_WAYS) && (repl_escape_points[7:4] < NUM_WAYS) &&
      (repl_escape_points[11:8] < NUM_WAYS))
  else $error("kl_chk_repl: escape point out of range in %m");

  a_ep0_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) repl_escape_points[3:0] != 4'd0)
  else $error("kl_chk_repl: ep0 is 0 in %m");

  // The points an epoch end would take follow the counts with this cycle's
  // hits. They are checked in every cycle but the one after an end, in which
  // the counts clear.
  a_points_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    !epoch_end_p5 |-> escape_mask_next == mask_want)
  else
    $error(
        "kl_chk_repl: next escape masks %h, expected %h in %m",
        $sampled(
            escape_mask_next
        ),
        $sampled(
            mask_want
        )
    );

  // New points at an epoch end. Without a lower edge ep0_want is 1, its
  // reset value.
  a_ep0_below_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_end |=> repl_escape_points[3:0] == $past(
      ep0_want
  ))
  else $error("kl_chk_repl: ep0 %0d not below the lower edge in %m", repl_escape_points[3:0]);

  a_ep1_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    (epoch_end && rise_first != 0) |=> repl_escape_points[7:4] == $past(
      rise_first
  ))
  else $error("kl_chk_repl: ep1 %0d not the first rise above ep0 in %m", repl_escape_points[7:4]);

  a_ep1_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    (epoch_end && rise_first == 0) |=> repl_escape_points[7:4] == EP1_RESET)
  else $error("kl_chk_repl: ep1 %0d with no rise above ep0 in %m", repl_escape_points[7:4]);

  a_ep2_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    (epoch_end && rise_second != 0) |=> repl_escape_points[11:8] == $past(
      rise_second
  ))
  else $error("kl_chk_repl: ep2 %0d not the second rise above ep0 in %m", repl_escape_points[11:8]);

  a_ep2_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    (epoch_end && rise_second == 0) |=> repl_escape_points[11:8] == EP2_RESET)
  else
    $error("kl_chk_repl: ep2 %0d with under two rises above ep0 in %m", repl_escape_points[11:8]);

  // Release register. The seed is checked at the first edge out of reset,
  // because a two-state start can hold the reset low with no falling edge,
  // and the register then takes the seed only at the first clock of reset.
  a_release_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> release_lfsr == RELEASE_RESET)
  else $error("kl_chk_repl: release register %h out of reset in %m", $sampled(release_lfsr));

  a_release_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> release_lfsr == $past(release_want))
  else
    $error(
        "kl_chk_repl: release register %h, expected %h in %m",
        $sampled(
            release_lfsr
        ),
        $past(
            release_want
        )
    );

  // Release draw cases
  localparam int PICK_MOVED = 0;
  localparam int PICK_NONE = 1;
  localparam int PICK_SAME = 2;

  covergroup cg_release_draw with function sample (int policy, int pick);
    cp_policy: coverpoint policy {
      bins p0 = {POLICY_P0};
      bins p1 = {POLICY_P1};
      bins p2 = {POLICY_P2};
    }
    cp_pick: coverpoint pick {
      bins escape_moved = {PICK_MOVED};
      bins none_qualifies = {PICK_NONE};
    }
  endgroup

  covergroup cg_release_step with function sample (bit at_epoch_end);
    cp_epoch_end: coverpoint at_epoch_end {bins step_at_epoch_end = {1'b1};}
  endgroup

  cg_release_draw release_draw_cov = new;
  cg_release_step release_step_cov = new;

  // Sample allocations that chose among valid candidates with the draw set
  always @(posedge clk) begin
    if (rst_n && alloc_p4 && all_valid_p4 && release_draw && policy_p4 != POLICY_LRU) begin
      release_draw_cov.sample(
          int'(policy_p4),
          !escape_taken_p4 ? PICK_NONE : (escape_way_p4 != oldest_want) ? PICK_MOVED : PICK_SAME);
    end
    if (rst_n && alloc_p4) release_step_cov.sample(epoch_end);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {valid_p4, repl_victim_valid_p4, repl_rs_wr_valid_p5}
  ))
  else $error("kl_chk_repl: unknown control in %m");

endmodule

bind kl_repl kl_chk_repl #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_repl (
    .clk                 (clk),
    .rst_n               (rst_n),
    .valid_p4            (valid_p4),
    .hit_p4              (hit_p4),
    .cand_p4             (cand_p4),
    .valid_ways_p4       (valid_ways_p4),
    .pipe_rp_commit_p4   (pipe_rp_commit_p4),
    .alloc_p4            (alloc_p4),
    .policy_p4           (policy_p4),
    .rs_p4               (rs_p4),
    .release_lfsr        (release_lfsr),
    .escape_taken_p4     (u_victim.escape_taken),
    .escape_way_p4       (u_victim.escape_choice),
    .repl_victim_valid_p4(repl_victim_valid_p4),
    .repl_victim_way_p4  (repl_victim_way_p4),
    .repl_rs_wr_valid_p5 (repl_rs_wr_valid_p5),
    .repl_rs_wr_data_p5  (repl_rs_wr_data_p5),
    .repl_escape_points  (repl_escape_points),
    .epoch_end           (u_epoch.epoch_end),
    .epoch_log2          (u_epoch.epoch_log2),
    .hist_next           (u_epoch.hist_next),
    .epoch_end_p5        (u_epoch.epoch_end_p5),
    .escape_mask_next    (escape_mask_next)
);

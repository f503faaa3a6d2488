// Replacement engine

module kl_repl #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_epoch_log2,
    pipe_rp_valid_p3,
    pipe_rp_set_p3,
    pipe_rp_rs_p3,
    pipe_rp_valid_ways_p3,
    pipe_rp_cand_p3,
    pipe_rp_hit_p3,
    pipe_rp_hit_way_p3,
    pipe_rp_cls_p3,
    pipe_rp_demand_p3,
    repl_victim_valid_p4,
    repl_victim_way_p4,
    pipe_rp_commit_p4,
    repl_rs_wr_valid_p5,
    repl_rs_wr_set_p5,
    repl_rs_wr_data_p5,
    repl_escape_points,
    repl_winners,
    repl_err_valid,
    repl_err_type,
    repl_err_set,
    repl_err_way,
    repl_err_line,
    repl_err_syn
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [4:0] cfg_epoch_log2;
  input wire pipe_rp_valid_p3;
  input wire [SET_W-1:0] pipe_rp_set_p3;
  input wire [RS_SET_W-1:0] pipe_rp_rs_p3;
  input wire [NUM_WAYS-1:0] pipe_rp_valid_ways_p3;
  input wire [NUM_WAYS-1:0] pipe_rp_cand_p3;
  input wire pipe_rp_hit_p3;
  input wire [WAY_W-1:0] pipe_rp_hit_way_p3;
  input wire [CLS_W-1:0] pipe_rp_cls_p3;
  input wire pipe_rp_demand_p3;
  output wire repl_victim_valid_p4;
  output wire [WAY_W-1:0] repl_victim_way_p4;
  input wire pipe_rp_commit_p4;
  output wire repl_rs_wr_valid_p5;
  output wire [SET_W-1:0] repl_rs_wr_set_p5;
  output wire [RS_SET_W-1:0] repl_rs_wr_data_p5;
  output wire [3*4-1:0] repl_escape_points;
  output wire [NUM_CLASSES*2-1:0] repl_winners;
  output wire repl_err_valid;
  output wire [ERR_TYPE_W-1:0] repl_err_type;
  output wire [SET_W-1:0] repl_err_set;
  output wire [WAY_W-1:0] repl_err_way;
  output wire [LINE_W-1:0] repl_err_line;
  output wire [ERR_SYN_W-1:0] repl_err_syn;

  // Leader sets by set[5:0]
  localparam [5:0] LEADER_P0 = 6'd0;
  localparam [5:0] LEADER_P1 = 6'd21;
  localparam [5:0] LEADER_P2 = 6'd42;
  localparam [5:0] LEADER_LRU = 6'd63;

  // P3 checks
  wire [RS_SET_W-1:0] rs_fixed_p3;
  wire parity_bad_p3;
  wire [WAY_W-1:0] bad_way_p3;
  wire [NUM_WAYS*NUM_WAYS-1:0] fill_onehot_p3;
  wire [NUM_WAYS*NUM_WAYS-1:0] fill_before_p3;
  wire [NUM_WAYS*NUM_WAYS-1:0] rank_after_p3;
  wire [NUM_WAYS-1:0] lasthit_differs_p3;
  wire [NUM_WAYS-1:0] fill_nonzero_p3;
  wire [NUM_WAYS-1:0] epoch_is_cur_p3;
  wire [NUM_WAYS-1:0] epoch_is_next_p3;
  wire [3*NUM_WAYS-1:0] qualify_cur_p3;
  wire [3*NUM_WAYS-1:0] qualify_next_p3;
  wire [5:0] set_low_p3 = pipe_rp_set_p3[5:0];
  wire leader_p3 = (set_low_p3 == LEADER_P0) || (set_low_p3 == LEADER_P1) ||
      (set_low_p3 == LEADER_P2) || (set_low_p3 == LEADER_LRU);
  reg [POLICY_W-1:0] leader_policy_p3;

  // P4 registers
  reg valid_p4;
  reg [SET_W-1:0] set_p4;
  reg [RS_SET_W-1:0] rs_p4;
  reg parity_bad_p4;
  reg [WAY_W-1:0] bad_way_p4;
  reg [NUM_WAYS-1:0] valid_ways_p4;
  reg [NUM_WAYS-1:0] cand_p4;
  reg hit_p4;
  reg [WAY_W-1:0] hit_way_p4;
  reg [CLS_W-1:0] cls_p4;
  reg demand_p4;
  reg [NUM_WAYS*NUM_WAYS-1:0] fill_before_p4;
  reg [NUM_WAYS*NUM_WAYS-1:0] rank_after_p4;
  reg [3*NUM_WAYS-1:0] qualify_cur_p4;
  reg [3*NUM_WAYS-1:0] qualify_next_p4;
  reg leader_p4;
  reg [POLICY_W-1:0] leader_policy_p4;

  // P4 choice
  wire [EPOCH_W-1:0] epoch;
  wire [NUM_WAYS-1:0] epoch_bumped;
  wire [3*NUM_WAYS-1:0] escape_mask;
  wire [3*NUM_WAYS-1:0] escape_mask_next;
  wire [NUM_CLASSES*POLICY_W-1:0] winners;
  wire [3*NUM_WAYS-1:0] qualify_p4;
  wire [POLICY_W-1:0] policy_p4;
  wire victim_valid_p4;
  wire [WAY_W-1:0] victim_way_p4;
  wire alloc_p4 = valid_p4 & pipe_rp_commit_p4 & ~hit_p4;
  wire hit_update_p4 = valid_p4 & pipe_rp_commit_p4 & hit_p4 & demand_p4;
  wire [POS_W-1:0] hit_fill_p4 = rs_p4[hit_way_p4*RS_WAY_W+RS_FILL_LSB+:POS_W];
  wire [POS_W-1:0] hit_lasthit_p4 = rs_p4[hit_way_p4*RS_WAY_W+RS_LASTHIT_LSB+:POS_W];
  wire [EPOCH_W-1:0] hit_epoch_p4 = rs_p4[hit_way_p4*RS_WAY_W+RS_EPOCH_LSB+:EPOCH_W];
  wire [POS_W-1:0] hit_from_p4 = (hit_epoch_p4 == epoch) ? hit_lasthit_p4 : {POS_W{1'b0}};
  wire [NUM_WAYS-1:0] hist_range_p4 = ({NUM_WAYS{1'b1}} << hit_from_p4) &
      ~({NUM_WAYS{1'b1}} << hit_fill_p4);

  // Release register
  reg [REPL_RELEASE_W-1:0] release_lfsr;
  wire release_draw_p4 = ~|release_lfsr[REPL_RELEASE_DRAW_W-1:0];

  // P5 registers
  reg valid_p5;
  reg [SET_W-1:0] set_p5;
  reg [RS_SET_W-1:0] rs_p5;
  reg parity_bad_p5;
  reg [WAY_W-1:0] bad_way_p5;
  reg alloc_p5;
  reg hit_p5;
  reg [WAY_W-1:0] hit_way_p5;
  reg [WAY_W-1:0] victim_way_p5;
  reg [EPOCH_W-1:0] epoch_p5;
  reg hist_en_p5;
  reg [NUM_WAYS-1:0] hist_range_p5;

  genvar w;

  // Look up the leader policy of the set
  always @(*) begin
    case (set_low_p3)
      LEADER_P0: leader_policy_p3 = POLICY_P0;
      LEADER_P1: leader_policy_p3 = POLICY_P1;
      LEADER_P2: leader_policy_p3 = POLICY_P2;
      default:   leader_policy_p3 = POLICY_LRU;
    endcase
  end

  // Check the state and precompute per-way qualifiers
  kl_repl_qual #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_qual (
      .rs_in(pipe_rp_rs_p3),
      .epoch(epoch),
      .rs_fixed(rs_fixed_p3),
      .parity_bad(parity_bad_p3),
      .bad_way(bad_way_p3),
      .fill_onehot(fill_onehot_p3),
      .fill_before(fill_before_p3),
      .rank_after(rank_after_p3),
      .lasthit_differs(lasthit_differs_p3),
      .fill_nonzero(fill_nonzero_p3),
      .epoch_is_cur(epoch_is_cur_p3),
      .epoch_is_next(epoch_is_next_p3)
  );

  // Register the P3 inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p4 <= 1'b0;
    end else begin
      valid_p4 <= pipe_rp_valid_p3;
    end
  end

  always @(posedge clk) begin
    set_p4 <= pipe_rp_set_p3;
    rs_p4 <= rs_fixed_p3;
    parity_bad_p4 <= parity_bad_p3;
    bad_way_p4 <= bad_way_p3;
    valid_ways_p4 <= pipe_rp_valid_ways_p3;
    cand_p4 <= pipe_rp_cand_p3;
    hit_p4 <= pipe_rp_hit_p3;
    hit_way_p4 <= pipe_rp_hit_way_p3;
    cls_p4 <= pipe_rp_cls_p3;
    demand_p4 <= pipe_rp_demand_p3;
    fill_before_p4 <= fill_before_p3;
    rank_after_p4 <= rank_after_p3;
    qualify_cur_p4 <= qualify_cur_p3;
    qualify_next_p4 <= qualify_next_p3;
    leader_p4 <= leader_p3;
    leader_policy_p4 <= leader_policy_p3;
  end

  // Take the qualifiers of the epoch in force at P4
  assign qualify_p4 = ({3{epoch_bumped}} & qualify_next_p4) | ({3{~epoch_bumped}} & qualify_cur_p4);

  // Qualify each way under the three escape points at P3, once for the
  // epoch in force and once for the epoch that an end in this cycle starts.
  // The end is known only at P4, where it picks one, so the escape masks
  // stay off the victim choice.
  generate
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_qualify
      wire [NUM_WAYS-1:0] fill_at = fill_onehot_p3[w*NUM_WAYS+:NUM_WAYS];
      wire escape_ok_cur = epoch_is_cur_p3[w] ? lasthit_differs_p3[w] : fill_nonzero_p3[w];
      wire escape_ok_next = epoch_is_next_p3[w] ? lasthit_differs_p3[w] : fill_nonzero_p3[w];

      assign qualify_cur_p3[w] = escape_ok_cur & |(fill_at & escape_mask[0+:NUM_WAYS]);
      assign qualify_cur_p3[NUM_WAYS+w] = escape_ok_cur &
          |(fill_at & escape_mask[NUM_WAYS+:NUM_WAYS]);
      assign qualify_cur_p3[2*NUM_WAYS+w] = escape_ok_cur &
          |(fill_at & escape_mask[2*NUM_WAYS+:NUM_WAYS]);

      assign qualify_next_p3[w] = escape_ok_next & |(fill_at & escape_mask_next[0+:NUM_WAYS]);
      assign qualify_next_p3[NUM_WAYS+w] = escape_ok_next &
          |(fill_at & escape_mask_next[NUM_WAYS+:NUM_WAYS]);
      assign qualify_next_p3[2*NUM_WAYS+w] = escape_ok_next &
          |(fill_at & escape_mask_next[2*NUM_WAYS+:NUM_WAYS]);
    end
  endgenerate

  // Pick the policy in force
  assign policy_p4 = leader_p4 ? leader_policy_p4 : winners[cls_p4*POLICY_W+:POLICY_W];

  kl_repl_victim #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_victim (
      .fill_before(fill_before_p4),
      .rank_after(rank_after_p4),
      .cand(cand_p4),
      .valid_ways(valid_ways_p4),
      .qualify(qualify_p4),
      .policy(policy_p4),
      .release_draw(release_draw_p4),
      .victim_valid(victim_valid_p4),
      .victim_way(victim_way_p4)
  );

  assign repl_victim_valid_p4 = valid_p4 & victim_valid_p4;
  assign repl_victim_way_p4   = victim_way_p4;

  // Step the release register on each allocation. The step lands after the
  // allocation's own victim choice, and the next lookup at P4 draws from it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_lfsr <= REPL_RELEASE_SEED;
    end else if (alloc_p4) begin
      release_lfsr <= (release_lfsr >> 1) ^ ({REPL_RELEASE_W{release_lfsr[0]}} & REPL_RELEASE_TAPS);
    end
  end

  // Keep the selectors, epochs and escape points
  kl_repl_duel #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_duel (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_p4(alloc_p4),
      .cls_p4(cls_p4),
      .leader_p4(leader_p4),
      .leader_policy_p4(leader_policy_p4),
      .winners(winners)
  );

  kl_repl_epoch #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_epoch_log2(cfg_epoch_log2),
      .fill_p4(alloc_p4),
      .hist_en_p5(hist_en_p5),
      .hist_range_p5(hist_range_p5),
      .epoch(epoch),
      .epoch_bumped(epoch_bumped),
      .escape_mask(escape_mask),
      .escape_mask_next(escape_mask_next),
      .escape_points(repl_escape_points)
  );

  assign repl_winners = winners;

  // Carry the update to P5. A set that failed parity is written back reset
  // even when the lookup does not commit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p5   <= 1'b0;
      hist_en_p5 <= 1'b0;
    end else begin
      valid_p5   <= alloc_p4 | hit_update_p4 | (valid_p4 & parity_bad_p4);
      hist_en_p5 <= hit_update_p4;
    end
  end

  always @(posedge clk) begin
    set_p5 <= set_p4;
    rs_p5 <= rs_p4;
    parity_bad_p5 <= parity_bad_p4;
    bad_way_p5 <= bad_way_p4;
    alloc_p5 <= alloc_p4;
    hit_p5 <= hit_update_p4;
    hit_way_p5 <= hit_way_p4;
    victim_way_p5 <= victim_way_p4;
    epoch_p5 <= epoch;
    hist_range_p5 <= hist_range_p4;
  end

  // Build the new set state
  kl_repl_update #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_update (
      .rs(rs_p5),
      .alloc(alloc_p5),
      .hit(hit_p5),
      .hit_way(hit_way_p5),
      .victim_way(victim_way_p5),
      .epoch(epoch_p5),
      .rs_new(repl_rs_wr_data_p5)
  );

  assign repl_rs_wr_valid_p5 = valid_p5;
  assign repl_rs_wr_set_p5 = set_p5;

  // Report a parity error
  assign repl_err_valid = valid_p5 & parity_bad_p5;
  assign repl_err_type = ERR_REPL_PARITY;
  assign repl_err_set = set_p5;
  assign repl_err_way = bad_way_p5;
  assign repl_err_line = {LINE_W{1'b0}};
  assign repl_err_syn = {ERR_SYN_W{1'b0}};

endmodule

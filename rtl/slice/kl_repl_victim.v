// Victim choice at P4

module kl_repl_victim #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    fill_before,
    rank_after,
    cand,
    valid_ways,
    qualify,
    policy,
    release_draw,
    victim_valid,
    victim_way
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  input wire [NUM_WAYS*NUM_WAYS-1:0] fill_before;
  input wire [NUM_WAYS*NUM_WAYS-1:0] rank_after;
  input wire [NUM_WAYS-1:0] cand;
  input wire [NUM_WAYS-1:0] valid_ways;
  input wire [3*NUM_WAYS-1:0] qualify;
  input wire [POLICY_W-1:0] policy;
  input wire release_draw;
  output wire victim_valid;
  output wire [WAY_W-1:0] victim_way;

  wire [NUM_WAYS-1:0] cand_invalid = cand & ~valid_ways;
  wire [NUM_WAYS-1:0] cand_valid = cand & valid_ways;
  wire invalid_found;
  wire [WAY_W-1:0] invalid_way;
  wire [NUM_WAYS-1:0] unused_onehot;
  wire [2:0] escape_found;
  wire [3*NUM_WAYS-1:0] escape_pick;
  wire [NUM_WAYS-1:0] oldest_pick;
  reg [WAY_W-1:0] escape_way[0:2];
  reg [WAY_W-1:0] oldest_way;
  reg escape_taken;
  reg [WAY_W-1:0] escape_choice;
  wire [WAY_W-1:0] policy_way;

  genvar g;
  genvar w;
  integer i;
  integer k;

  // Take an invalid candidate first
  kl_lib_ffs #(
      .N(NUM_WAYS)
  ) u_invalid (
      .req(cand_invalid),
      .found(invalid_found),
      .idx(invalid_way),
      .onehot(unused_onehot)
  );

  // Keep the qualifying candidate that no other one precedes in fill order
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_escape
      wire [NUM_WAYS-1:0] pool = cand_valid & qualify[g*NUM_WAYS+:NUM_WAYS];
      assign escape_found[g] = |pool;
      for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_way
        assign escape_pick[g*NUM_WAYS+w] = pool[w] & ~|(pool & fill_before[w*NUM_WAYS+:NUM_WAYS]);
      end
    end

    // Keep the candidate that no other one outranks in age
    for (w = 0; w < NUM_WAYS; w = w + 1) begin : g_oldest
      assign oldest_pick[w] = cand_valid[w] & ~|(cand_valid & rank_after[w*NUM_WAYS+:NUM_WAYS]);
    end
  endgenerate

  // Encode the one-hot picks
  always @(*) begin
    oldest_way = {WAY_W{1'b0}};
    for (k = 0; k < 3; k = k + 1) escape_way[k] = {WAY_W{1'b0}};
    for (i = 0; i < NUM_WAYS; i = i + 1) begin
      if (oldest_pick[i]) oldest_way = oldest_way | i[WAY_W-1:0];
      for (k = 0; k < 3; k = k + 1) begin
        if (escape_pick[k*NUM_WAYS+i]) escape_way[k] = escape_way[k] | i[WAY_W-1:0];
      end
    end
  end

  // Select the escape pick of the policy in force
  always @(*) begin
    case (policy)
      POLICY_P0: begin
        escape_taken  = escape_found[0];
        escape_choice = escape_way[0];
      end
      POLICY_P1: begin
        escape_taken  = escape_found[1];
        escape_choice = escape_way[1];
      end
      POLICY_P2: begin
        escape_taken  = escape_found[2];
        escape_choice = escape_way[2];
      end
      default: begin
        escape_taken  = 1'b0;
        escape_choice = {WAY_W{1'b0}};
      end
    endcase
  end

  // Apply the release draw in the last select only. The escape and age
  // searches set the P4 path, and the draw comes straight from a flop.
  assign policy_way   = (escape_taken & ~release_draw) ? escape_choice : oldest_way;

  assign victim_valid = |cand;
  assign victim_way   = invalid_found ? invalid_way : policy_way;

endmodule

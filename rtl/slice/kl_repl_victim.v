// Victim choice at P4

module kl_repl_victim #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    fill,
    rank,
    cand,
    valid_ways,
    qualify,
    policy,
    victim_valid,
    victim_way
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  input wire [NUM_WAYS*POS_W-1:0] fill;
  input wire [NUM_WAYS*POS_W-1:0] rank;
  input wire [NUM_WAYS-1:0] cand;
  input wire [NUM_WAYS-1:0] valid_ways;
  input wire [3*NUM_WAYS-1:0] qualify;
  input wire [POLICY_W-1:0] policy;
  output wire victim_valid;
  output wire [WAY_W-1:0] victim_way;

  wire [NUM_WAYS-1:0] cand_invalid = cand & ~valid_ways;
  wire [NUM_WAYS-1:0] cand_valid = cand & valid_ways;
  wire invalid_found;
  wire [WAY_W-1:0] invalid_way;
  wire [2:0] escape_found;
  wire [3*WAY_W-1:0] escape_way;
  wire oldest_found;
  wire [WAY_W-1:0] oldest_way;
  reg [WAY_W-1:0] policy_way;
  wire [NUM_WAYS-1:0] unused_onehot;

  genvar g;

  // Take an invalid candidate first
  kl_lib_ffs #(
      .N(NUM_WAYS)
  ) u_invalid (
      .req(cand_invalid),
      .found(invalid_found),
      .idx(invalid_way),
      .onehot(unused_onehot)
  );

  // Find the lowest qualifying fill position per escape policy
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_escape
      kl_repl_tree #(
          .N(NUM_WAYS),
          .KEY_W(POS_W),
          .IDX_W(WAY_W),
          .FIND_MAX(0)
      ) u_tree (
          .valid(cand_valid & qualify[g*NUM_WAYS+:NUM_WAYS]),
          .key  (fill),
          .found(escape_found[g]),
          .idx  (escape_way[g*WAY_W+:WAY_W])
      );
    end
  endgenerate

  // Find the oldest candidate
  kl_repl_tree #(
      .N(NUM_WAYS),
      .KEY_W(POS_W),
      .IDX_W(WAY_W),
      .FIND_MAX(1)
  ) u_oldest (
      .valid(cand_valid),
      .key  (rank),
      .found(oldest_found),
      .idx  (oldest_way)
  );

  // Apply the policy in force
  always @(*) begin
    case (policy)
      POLICY_P0: policy_way = escape_found[0] ? escape_way[0+:WAY_W] : oldest_way;
      POLICY_P1: policy_way = escape_found[1] ? escape_way[WAY_W+:WAY_W] : oldest_way;
      POLICY_P2: policy_way = escape_found[2] ? escape_way[2*WAY_W+:WAY_W] : oldest_way;
      default:   policy_way = oldest_way;
    endcase
  end

  assign victim_valid = invalid_found | oldest_found;
  assign victim_way   = invalid_found ? invalid_way : policy_way;

endmodule

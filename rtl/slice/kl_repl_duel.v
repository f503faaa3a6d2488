// Set dueling selectors per class

module kl_repl_duel #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    alloc_p4,
    cls_p4,
    leader_p4,
    leader_policy_p4,
    winners
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  localparam SEL_W = 10;
  localparam [SEL_W-1:0] SEL_MID = 10'd512;
  localparam [SEL_W-1:0] SEL_MAX = 10'd1023;
  localparam [SEL_W-1:0] SEL_MIN = 10'd0;

  input wire clk;
  input wire rst_n;
  input wire alloc_p4;
  input wire [CLS_W-1:0] cls_p4;
  input wire leader_p4;
  input wire [POLICY_W-1:0] leader_policy_p4;
  output wire [NUM_CLASSES*POLICY_W-1:0] winners;

  genvar c;

  // Count A, B and R per class, whose top bit is the test against 512
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_class
      localparam [CLS_W-1:0] CLS = c;
      reg  [   SEL_W-1:0] count_a;
      reg  [   SEL_W-1:0] count_b;
      reg  [   SEL_W-1:0] count_r;
      wire [POLICY_W-1:0] winner_a = count_a[SEL_W-1] ? POLICY_P1 : POLICY_P0;
      wire [POLICY_W-1:0] winner_b = count_b[SEL_W-1] ? POLICY_LRU : POLICY_P2;
      wire                update = alloc_p4 && leader_p4 && (cls_p4 == CLS);
      wire                a_up = leader_policy_p4 == POLICY_P0;
      wire                a_down = leader_policy_p4 == POLICY_P1;
      wire                b_up = leader_policy_p4 == POLICY_P2;
      wire                b_down = leader_policy_p4 == POLICY_LRU;
      wire                r_up = leader_policy_p4 == winner_a;
      wire                r_down = leader_policy_p4 == winner_b;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_a <= SEL_MID;
          count_b <= SEL_MID;
          count_r <= SEL_MID;
        end else if (update) begin
          if (a_up && count_a != SEL_MAX) begin
            count_a <= count_a + 1'b1;
          end else if (a_down && count_a != SEL_MIN) begin
            count_a <= count_a - 1'b1;
          end
          if (b_up && count_b != SEL_MAX) begin
            count_b <= count_b + 1'b1;
          end else if (b_down && count_b != SEL_MIN) begin
            count_b <= count_b - 1'b1;
          end
          if (r_up && count_r != SEL_MAX) begin
            count_r <= count_r + 1'b1;
          end else if (r_down && count_r != SEL_MIN) begin
            count_r <= count_r - 1'b1;
          end
        end
      end

      assign winners[c*POLICY_W+:POLICY_W] = count_r[SEL_W-1] ? winner_b : winner_a;
    end
  endgenerate

endmodule

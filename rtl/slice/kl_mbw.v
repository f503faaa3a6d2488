// Memory bandwidth balances

module kl_mbw #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    cfg_mbw,
    mbw_gnt_valid,
    mbw_gnt_cls,
    mbw_gnt_rd,
    mbw_gnt_wr,
    mbw_allow
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_regmap.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_CLASSES*MBW_CFG_W-1:0] cfg_mbw;
  input wire mbw_gnt_valid;
  input wire [CLS_W-1:0] mbw_gnt_cls;
  input wire mbw_gnt_rd;
  input wire mbw_gnt_wr;
  output wire [NUM_CLASSES-1:0] mbw_allow;

  // Settings of one class as packed at the slice input
  localparam CFG_RATE_LSB = 0;
  localparam CFG_BURST_LSB = CFG_RATE_LSB + MBW_RATE_W;
  localparam CFG_EN_BIT = CFG_BURST_LSB + MBW_BURST_W;

  // Balance steps in 1/256 of a line
  localparam CAP_PAD_W = MBW_BAL_W - MBW_BURST_W - 1 - MBW_FRAC_W;
  localparam [MBW_BAL_W-1:0] ONE_LINE = 1 << MBW_FRAC_W;
  localparam [MBW_BAL_W-1:0] TWO_LINES = 2 << MBW_FRAC_W;
  localparam [MBW_BURST_W:0] RESET_LINES = {1'b0, MBW_RESET[MBW_BURST_LSB+:MBW_BURST_W]} + 1'b1;
  localparam [MBW_BAL_W-1:0] BAL_RESET = {{CAP_PAD_W{1'b0}}, RESET_LINES, {MBW_FRAC_W{1'b0}}};

  reg  [NUM_CLASSES*MBW_BAL_W-1:0] bal_q;
  wire [NUM_CLASSES*MBW_BAL_W-1:0] bal_d;

  genvar c;
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_cls
      wire [MBW_CFG_W-1:0] cfg = cfg_mbw[c*MBW_CFG_W+:MBW_CFG_W];
      wire en = cfg[CFG_EN_BIT];
      wire [MBW_RATE_W-1:0] rate = cfg[CFG_RATE_LSB+:MBW_RATE_W];
      wire [MBW_BURST_W:0] burst_lines = {1'b0, cfg[CFG_BURST_LSB+:MBW_BURST_W]} + 1'b1;
      wire [MBW_BAL_W-1:0] cap = {{CAP_PAD_W{1'b0}}, burst_lines, {MBW_FRAC_W{1'b0}}};
      wire [MBW_BAL_W-1:0] bal = bal_q[c*MBW_BAL_W+:MBW_BAL_W];

      // Form the refill with a charge of zero, one and two lines
      wire [MBW_BAL_W-1:0] refill = {{(MBW_BAL_W - MBW_RATE_W) {1'b0}}, rate} + 1'b1;
      wire [MBW_BAL_W-1:0] step_one = refill - ONE_LINE;
      wire [MBW_BAL_W-1:0] step_two = refill - TWO_LINES;

      // Add each step to the balance and clamp at the burst
      wire [MBW_BAL_W-1:0] sum_zero = bal + refill;
      wire [MBW_BAL_W-1:0] sum_one = bal + step_one;
      wire [MBW_BAL_W-1:0] sum_two = bal + step_two;
      wire [MBW_BAL_W-1:0] next_zero = (!en || $signed(sum_zero) > $signed(cap)) ? cap : sum_zero;
      wire [MBW_BAL_W-1:0] next_one = (!en || $signed(sum_one) > $signed(cap)) ? cap : sum_one;
      wire [MBW_BAL_W-1:0] next_two = (!en || $signed(sum_two) > $signed(cap)) ? cap : sum_two;

      // Let the grant select one of them
      wire charged = mbw_gnt_valid && (mbw_gnt_cls == c);
      wire [1:0] lines = charged ? {1'b0, mbw_gnt_rd} + {1'b0, mbw_gnt_wr} : 2'd0;

      assign bal_d[c*MBW_BAL_W+:MBW_BAL_W] = lines[1] ? next_two : lines[0] ? next_one : next_zero;

      // Allow the class from its balance and enable flops
      assign mbw_allow[c] = !en || !bal[MBW_BAL_W-1];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bal_q <= {NUM_CLASSES{BAL_RESET}};
    end else begin
      bal_q <= bal_d;
    end
  end

endmodule

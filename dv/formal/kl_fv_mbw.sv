// Bandwidth balance properties

module kl_fv_mbw #(
    parameter WAIT_CLASSES = 16'hFFFF
) (
    clk,
    rst_n,
    cfg_mbw,
    mbw_gnt_valid,
    mbw_gnt_cls,
    mbw_gnt_rd,
    mbw_gnt_wr,
    mbw_allow,
    bal_q
);

  `include "kl_regmap.vh"

  localparam CLASSES = 16;
  localparam BAL_W = 16;
  localparam MODEL_W = 18;
  localparam HELD_W = 10;
  localparam EN_BIT = MBW_CFG_W - 1;

  input logic clk;
  input logic rst_n;
  input logic [CLASSES*MBW_CFG_W-1:0] cfg_mbw;
  input logic mbw_gnt_valid;
  input logic [3:0] mbw_gnt_cls;
  input logic mbw_gnt_rd;
  input logic mbw_gnt_wr;
  input logic [CLASSES-1:0] mbw_allow;
  input logic [CLASSES*BAL_W-1:0] bal_q;

  for (genvar c = 0; c < CLASSES; c++) begin : g_cls
    logic signed [MODEL_W-1:0] model;
    logic signed [MODEL_W-1:0] cap_seen;
    logic [MBW_RATE_W-1:0] rate_q;
    logic en_q;
    logic allow_q;
    logic charged_q;
    logic [HELD_W-1:0] held_q;
    logic signed [MODEL_W-1:0] base_q;

    wire [MBW_RATE_W-1:0] rate = cfg_mbw[c*MBW_CFG_W+MBW_RATE_LSB+:MBW_RATE_W];
    wire [MBW_BURST_W-1:0] burst = cfg_mbw[c*MBW_CFG_W+MBW_BURST_LSB+:MBW_BURST_W];
    wire en = cfg_mbw[c*MBW_CFG_W+EN_BIT];
    wire signed [MODEL_W-1:0] balance = $signed(bal_q[c*BAL_W+:BAL_W]);
    wire signed [MODEL_W-1:0] cap = MODEL_W'(burst + 1) <<< 8;
    wire signed [MODEL_W-1:0] refill = MODEL_W'(rate) + 1;

    // Apply the balance rule of the specification to the grants
    wire charged = mbw_gnt_valid && (mbw_gnt_cls == c);
    wire [1:0] lines = charged ? 2'(mbw_gnt_rd) + 2'(mbw_gnt_wr) : 2'd0;
    wire signed [MODEL_W-1:0] spent = model + refill - (MODEL_W'(lines) <<< 8);
    wire signed [MODEL_W-1:0] model_next = !en ? cap : (spent > cap) ? cap : spent;

    // Count the cycles in which the class is held under one RATE and EN
    wire same = (rate == rate_q) && (en == en_q);
    wire [HELD_W-1:0] held = mbw_allow[c] ? '0 : (same && held_q != '0) ? held_q + 1'b1 : HELD_W'(1);
    wire signed [MODEL_W-1:0] base = (held == HELD_W'(1)) ? model : base_q;
    wire [HELD_W-1:0] limit = HELD_W'(2 * ((256 + rate) / (rate + 1)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model     <= MODEL_W'(16384);
        cap_seen  <= MODEL_W'(16384);
        rate_q    <= '0;
        en_q      <= 1'b0;
        allow_q   <= 1'b1;
        charged_q <= 1'b0;
        held_q    <= '0;
        base_q    <= '0;
      end else begin
        model     <= model_next;
        cap_seen  <= cap;
        rate_q    <= rate;
        en_q      <= en;
        allow_q   <= mbw_allow[c];
        charged_q <= charged;
        held_q    <= (held == '1) ? held_q : held;
        base_q    <= base;
      end
    end

    // Keep the balance within two lines of debt and the CAP of its last update
    a_mbw_bal_low :
    assert property (@(posedge clk) disable iff (!rst_n) balance >= -MODEL_W'(512));

    a_mbw_bal_cap :
    assert property (@(posedge clk) disable iff (!rst_n) balance <= cap_seen);

    a_mbw_bal_high :
    assert property (@(posedge clk) disable iff (!rst_n) cap_seen <= MODEL_W'(16384));

    // Allow from EN and the sign of the balance
    a_mbw_allow :
    assert property (@(posedge clk) disable iff (!rst_n) mbw_allow[c] == (!en || balance >= 0));

    // Charge each grant once, beside the refill and under the clamp
    a_mbw_charge :
    assert property (@(posedge clk) disable iff (!rst_n) balance == model);

    // Withdraw the allow only in the cycle after a grant of the class
    a_mbw_allow_fall :
    assert property (@(posedge clk) disable iff (!rst_n) mbw_allow[c] || !allow_q || charged_q);

    // Allow a held class again within 2 * ceil(256 / (RATE + 1)) cycles. The
    // second and third properties are the induction's own steps: each held
    // cycle adds RATE + 1 to a balance that started at -512 or more.
    if (WAIT_CLASSES[c]) begin : g_wait
      a_mbw_wait :
      assert property (@(posedge clk) disable iff (!rst_n) held <= limit);

      a_mbw_wait_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          held == '0 || model == base + MODEL_W'(held - 1'b1) * refill);

      a_mbw_wait_base :
      assert property (@(posedge clk) disable iff (!rst_n) held == '0 || base >= -MODEL_W'(512));
    end
  end

endmodule

// Memory-grant arbiter proof environment

module kl_fv_mgnt_env #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16,
    parameter CLASSES    = 16,
    parameter LINE_FREE  = 38,
    parameter ALLOW_FALL = 0
) (
    clk,
    rst_n,
    rq_mem,
    mem_rd_all,
    mem_wr_all,
    cls_all,
    line_all,
    mbw_allow,
    gnt_mem,
    mbw_gnt_valid,
    mbw_gnt_cls
);

  `include "kl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [TRK_NUM-1:0] rq_mem;
  input logic [TRK_NUM-1:0] mem_rd_all;
  input logic [TRK_NUM-1:0] mem_wr_all;
  input logic [TRK_NUM*CLS_W-1:0] cls_all;
  input logic [TRK_NUM*LINE_W-1:0] line_all;
  input logic [NUM_CLASSES-1:0] mbw_allow;
  input logic [TRK_NUM-1:0] gnt_mem;
  input logic mbw_gnt_valid;
  input logic [CLS_W-1:0] mbw_gnt_cls;

  logic reset_done = 1'b0;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Keep each ask unchanged until its grant, and drop it after the grant
  logic [TRK_NUM-1:0] rq_q;
  logic [TRK_NUM-1:0] gnt_q;
  logic [TRK_NUM-1:0] rd_q;
  logic [TRK_NUM-1:0] wr_q;
  logic [TRK_NUM*CLS_W-1:0] cls_q;
  logic [TRK_NUM*LINE_W-1:0] line_q;
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      rq_q   <= '0;
      gnt_q  <= '0;
      rd_q   <= '0;
      wr_q   <= '0;
      cls_q  <= '0;
      line_q <= '0;
    end else begin
      run_q  <= 1'b1;
      rq_q   <= rq_mem;
      gnt_q  <= gnt_mem;
      rd_q   <= mem_rd_all;
      wr_q   <= mem_wr_all;
      cls_q  <= cls_all;
      line_q <= line_all;
    end
  end

  for (genvar t = 0; t < TRK_NUM; t++) begin : g_trk
    m_ask_held :
    assume property (@(posedge clk) disable iff (!rst_n) !(rq_q[t] && !gnt_q[t]) ||
        (rq_mem[t] && mem_rd_all[t] == rd_q[t] && mem_wr_all[t] == wr_q[t] &&
         cls_all[t*CLS_W+:CLS_W] == cls_q[t*CLS_W+:CLS_W] &&
         line_all[t*LINE_W+:LINE_W] == line_q[t*LINE_W+:LINE_W]));

    // Settle the class a cycle before the ask, as a tracker does at its
    // allocation
    m_ask_class :
    assume property (@(posedge clk) disable iff (!rst_n) !(run_q && rq_mem[t] && !rq_q[t]) ||
        cls_all[t*CLS_W+:CLS_W] == cls_q[t*CLS_W+:CLS_W]);

    m_ask_dropped :
    assume property (@(posedge clk) disable iff (!rst_n) !gnt_q[t] || !rq_mem[t]);

    // Use only the first CLASSES classes and the low LINE_FREE line bits
    m_class :
    assume property (@(posedge clk) cls_all[t*CLS_W+:CLS_W] < CLASSES);

    m_line :
    assume property (@(posedge clk) (line_all[t*LINE_W+:LINE_W] >> LINE_FREE) == '0);
  end

  // Withdraw an allow only after a grant of its class, as the balances do
  if (ALLOW_FALL != 0) begin : g_allow_fall
    logic [NUM_CLASSES-1:0] allow_q;
    logic gnt_valid_q;
    logic [CLS_W-1:0] gnt_cls_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        allow_q     <= '1;
        gnt_valid_q <= 1'b0;
        gnt_cls_q   <= '0;
      end else begin
        allow_q     <= mbw_allow;
        gnt_valid_q <= mbw_gnt_valid;
        gnt_cls_q   <= mbw_gnt_cls;
      end
    end

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      m_allow_fall :
      assume property (@(posedge clk) disable iff (!rst_n)
          mbw_allow[c] || !allow_q[c] || (gnt_valid_q && gnt_cls_q == c));
    end
  end

endmodule

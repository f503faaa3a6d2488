// Memory-grant arbiter properties

module kl_fv_mgnt #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16,
    parameter CLASSES    = 16,
    parameter CHECKS     = 7,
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
    axim_ar_ready,
    gnt_mem,
    trk_ar_valid,
    trk_ar_id,
    trk_ar_line,
    mbw_gnt_valid,
    mbw_gnt_cls,
    mbw_gnt_rd,
    mbw_gnt_wr,
    mbw_gnt_trk,
    mbw_ask_cls
);

  `include "kl_params.vh"

  localparam COUNT_W = $clog2(TRK_NUM + CLASSES) + 1;

  input logic clk;
  input logic rst_n;
  input logic [TRK_NUM-1:0] rq_mem;
  input logic [TRK_NUM-1:0] mem_rd_all;
  input logic [TRK_NUM-1:0] mem_wr_all;
  input logic [TRK_NUM*CLS_W-1:0] cls_all;
  input logic [TRK_NUM*LINE_W-1:0] line_all;
  input logic [NUM_CLASSES-1:0] mbw_allow;
  input logic axim_ar_ready;
  input logic [TRK_NUM-1:0] gnt_mem;
  input logic trk_ar_valid;
  input logic [TRK_W-1:0] trk_ar_id;
  input logic [LINE_W-1:0] trk_ar_line;
  input logic mbw_gnt_valid;
  input logic [CLS_W-1:0] mbw_gnt_cls;
  input logic mbw_gnt_rd;
  input logic mbw_gnt_wr;
  input logic [TRK_W-1:0] mbw_gnt_trk;
  input logic [NUM_CLASSES-1:0] mbw_ask_cls;

  // Collect the classes with asks
  logic [NUM_CLASSES-1:0] cls_ask;
  logic [NUM_CLASSES-1:0] cls_ask_q;
  logic [TRK_NUM-1:0] ask_allowed;

  always_comb begin
    cls_ask = '0;
    for (int t = 0; t < TRK_NUM; t++) begin
      if (rq_mem[t]) cls_ask[cls_all[t*CLS_W+:CLS_W]] = 1'b1;
      ask_allowed[t] = rq_mem[t] && mbw_allow[cls_all[t*CLS_W+:CLS_W]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cls_ask_q <= '0;
    else cls_ask_q <= cls_ask;
  end

  // Grant at most one ask per cycle, and report it on the grant outputs
  if (CHECKS[0]) begin : g_grant
    a_mgnt_one :
    assert property (@(posedge clk) disable iff (!rst_n) (gnt_mem & (gnt_mem - 1'b1)) == '0);

    a_mgnt_asked :
    assert property (@(posedge clk) disable iff (!rst_n) (gnt_mem & ~rq_mem) == '0);

    a_mgnt_valid :
    assert property (@(posedge clk) disable iff (!rst_n) mbw_gnt_valid == (gnt_mem != '0));

    a_mgnt_fields :
    assert property (@(posedge clk) disable iff (!rst_n) !mbw_gnt_valid ||
      (gnt_mem[mbw_gnt_trk] && mbw_gnt_cls == cls_all[mbw_gnt_trk*CLS_W+:CLS_W] &&
       mbw_gnt_rd == mem_rd_all[mbw_gnt_trk] && mbw_gnt_wr == mem_wr_all[mbw_gnt_trk]));

    // Grant only an allowed class, and a read only with AR ready
    a_mgnt_allowed :
    assert property (@(posedge clk) disable iff (!rst_n) !mbw_gnt_valid || mbw_allow[mbw_gnt_cls]);

    a_mgnt_ready :
    assert property (@(posedge clk) disable iff (!rst_n) !mbw_gnt_valid || !mbw_gnt_rd || axim_ar_ready);

    // Make the AR handshake exactly the read grant, with its tracker and line
    a_mgnt_ar :
    assert property (@(posedge clk) disable iff (!rst_n)
      (trk_ar_valid && axim_ar_ready) == (mbw_gnt_valid && mbw_gnt_rd));

    a_mgnt_ar_fields :
    assert property (@(posedge clk) disable iff (!rst_n) !(trk_ar_valid && axim_ar_ready) ||
      (trk_ar_id == mbw_gnt_trk && trk_ar_line == line_all[trk_ar_id*LINE_W+:LINE_W]));

    // Report the classes with asks one cycle late
    a_mgnt_ask_cls :
    assert property (@(posedge clk) disable iff (!rst_n) mbw_ask_cls == cls_ask_q);
  end

  // Pass a waiting ask by each other tracker of its class at most once, so
  // it waits behind at most Q - 1 grants of its class, where Q counts the
  // trackers of the class that asked while it waited, itself included
  for (genvar t = 0; t < TRK_NUM; t++) begin : g_trk
    if (CHECKS[1] || CHECKS[3]) begin : g_check
      wire [CLS_W-1:0] cls = cls_all[t*CLS_W+:CLS_W];
      wire waiting = rq_mem[t] && !gnt_mem[t];
      logic [TRK_NUM-1:0] same;
      logic [TRK_NUM-1:0] passed_q;
      logic [TRK_NUM-1:0] asked_q;
      logic [COUNT_W-1:0] behind_q;

      always_comb begin
        for (int u = 0; u < TRK_NUM; u++) same[u] = (u != t) && cls_all[u*CLS_W+:CLS_W] == cls;
      end

      wire [TRK_NUM-1:0] passing = gnt_mem & same;
      wire [TRK_NUM-1:0] asked = rq_mem[t] ? asked_q | (rq_mem & same) : '0;
      wire [COUNT_W-1:0] behind = rq_mem[t] ? behind_q + COUNT_W'(passing != '0) : '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed_q <= '0;
          asked_q  <= '0;
          behind_q <= '0;
        end else begin
          passed_q <= waiting ? passed_q | passing : '0;
          asked_q  <= waiting ? asked : '0;
          behind_q <= waiting ? behind : '0;
        end
      end

      if (CHECKS[1]) begin : g_once
        a_mgnt_pass_once :
        assert property (@(posedge clk) disable iff (!rst_n) !rq_mem[t] || (passed_q & passing) == '0);
      end

      // Count the grants themselves, which the check above bounds too
      if (CHECKS[3]) begin : g_behind
        a_mgnt_behind :
        assert property (@(posedge clk) disable iff (!rst_n) behind <= COUNT_W'($countones(asked)));
      end
    end
  end

  // Between two grants of a class that asks and is allowed throughout, grant
  // each other class at most once
  for (genvar c = 0; c < CLASSES; c++) begin : g_cls
    if (CHECKS[2]) begin : g_check
      logic armed_q;
      logic [COUNT_W-1:0] others_q;

      wire own = mbw_gnt_valid && mbw_gnt_cls == c;
      wire waiting = armed_q && cls_ask[c] && mbw_allow[c] && !own;
      wire [COUNT_W-1:0] others = waiting ? others_q + COUNT_W'(mbw_gnt_valid) : '0;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          armed_q  <= 1'b0;
          others_q <= '0;
        end else begin
          armed_q  <= own || waiting;
          others_q <= others;
        end
      end

      a_mgnt_classes :
      assert property (@(posedge clk) disable iff (!rst_n) others <= COUNT_W'(CLASSES - 1));
    end
  end

  // With allows that fall only after a grant of their class, hold the AR
  // until its handshake, and grant at least every fourth cycle while an
  // allowed ask waits and AR is ready
  if (ALLOW_FALL != 0) begin : g_allow_fall
    logic ar_wait_q;
    logic [TRK_W-1:0] ar_id_q;
    logic [LINE_W-1:0] ar_line_q;
    logic [1:0] stall_q;

    wire stall = (ask_allowed != '0) && axim_ar_ready && !mbw_gnt_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ar_wait_q <= 1'b0;
        ar_id_q   <= '0;
        ar_line_q <= '0;
        stall_q   <= '0;
      end else begin
        ar_wait_q <= trk_ar_valid && !axim_ar_ready;
        ar_id_q   <= trk_ar_id;
        ar_line_q <= trk_ar_line;
        stall_q   <= stall ? ((stall_q == 2'd3) ? stall_q : stall_q + 1'b1) : '0;
      end
    end

    a_mgnt_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ar_wait_q || (trk_ar_valid && trk_ar_id == ar_id_q && trk_ar_line == ar_line_q));

    a_mgnt_progress :
    assert property (@(posedge clk) disable iff (!rst_n) !(stall && stall_q == 2'd3));
  end

endmodule

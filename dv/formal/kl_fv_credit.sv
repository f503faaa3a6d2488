// Credit and delivery properties of one up channel

module kl_fv_credit #(
    parameter NUM_CORES     = 4,
    parameter FLIT_W        = 50,
    parameter TAG_W         = 50,
    parameter CREDITS       = 4,
    parameter RETURN_BOUND  = 2,
    parameter DELIVER_BOUND = 0,
    parameter DELIVER_MIN   = 1,
    parameter ALONE_BIT     = -1,
    parameter ALONE_BOUND   = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        init_done,
    input logic [       NUM_CORES-1:0] up_valid,
    input logic [NUM_CORES*FLIT_W-1:0] up_flit,
    input logic [       NUM_CORES-1:0] credit,
    input logic [       NUM_CORES-1:0] out_valid,
    input logic [NUM_CORES*FLIT_W-1:0] out_flit
);

  localparam CNT_W = $clog2(2 * CREDITS + 2);
  localparam WAIT_W = $clog2(RETURN_BOUND + 2);
  localparam HOLD_W = $clog2(DELIVER_BOUND + 2);
  localparam ALONE_W = $clog2(ALONE_BOUND + 2);

  logic init_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_seen <= 1'b0;
    else if (init_done) init_seen <= 1'b1;
  end

  // No credit before the initialization sweep has finished
  a_credit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) credit == '0 || init_seen || init_done);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [  TAG_W-1:0]            up_tag;
    logic [  TAG_W-1:0]            out_tag;
    logic [  CNT_W-1:0]            held;
    logic [  CNT_W-1:0]            inflight;
    logic [  CNT_W-1:0]            owed;
    logic [ WAIT_W-1:0]            wait_cycles;
    logic [ HOLD_W-1:0]            hold_cycles;
    logic [CREDITS-1:0][TAG_W-1:0] shadow;
    logic                          take_out;
    logic [  TAG_W-1:0]            head_tag;

    assign up_tag   = up_flit[c*FLIT_W+:TAG_W];
    assign out_tag  = out_flit[c*FLIT_W+:TAG_W];
    assign take_out = out_valid[c] && (inflight != '0 || up_valid[c]);
    assign head_tag = (inflight != '0) ? shadow[0] : up_tag;
    assign owed     = init_seen ? CNT_W'(CREDITS) - held - inflight : '0;

    // Follow the sender's counter and the flits sent but not yet delivered
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held     <= '0;
        inflight <= '0;
      end else begin
        held     <= held + CNT_W'(credit[c]) - CNT_W'(up_valid[c]);
        inflight <= inflight + CNT_W'(up_valid[c]) - CNT_W'(take_out);
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < CREDITS; i++) begin
        if (take_out && inflight != '0 && i + 1 < CREDITS) shadow[i] <= shadow[i+1];
        if (up_valid[c] && CNT_W'(i) == inflight - CNT_W'(take_out && inflight != '0)) begin
          shadow[i] <= up_tag;
        end
      end
    end

    // Count cycles in which a credit is owed and none is returned
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_cycles <= '0;
      else if (owed == '0 || credit[c]) wait_cycles <= '0;
      else if (wait_cycles != WAIT_W'(RETURN_BOUND + 1)) wait_cycles <= wait_cycles + 1'b1;
    end

    // Count cycles in which enough flits wait and none is delivered
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) hold_cycles <= '0;
      else if (inflight < CNT_W'(DELIVER_MIN) || take_out) hold_cycles <= '0;
      else if (hold_cycles != HOLD_W'(DELIVER_BOUND + 1)) hold_cycles <= hold_cycles + 1'b1;
    end

    // Deliver a waiting flit within the bound, where the channel always sinks
    if (DELIVER_BOUND > 0) begin : g_deliver
      a_deliver_bound :
      assert property (@(posedge clk) disable iff (!rst_n) hold_cycles <= HOLD_W'(DELIVER_BOUND));
    end

    // Deliver a flit marked as a whole message within the bound, even alone
    if (ALONE_BOUND > 0 && ALONE_BIT >= 0) begin : g_alone
      logic [ALONE_W-1:0] alone_cycles;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) alone_cycles <= '0;
        else if (inflight == '0 || !shadow[0][ALONE_BIT] || take_out) alone_cycles <= '0;
        else if (alone_cycles != ALONE_W'(ALONE_BOUND + 1)) alone_cycles <= alone_cycles + 1'b1;
      end

      a_deliver_alone :
      assert property (@(posedge clk) disable iff (!rst_n) alone_cycles <= ALONE_W'(ALONE_BOUND));
    end

    // Never grant more credits than the buffers that are free
    a_credit_limit :
    assert property (@(posedge clk) disable iff (!rst_n) held + inflight <= CNT_W'(CREDITS));

    // Deliver each flit once, in the order sent
    a_deliver_known :
    assert property (@(posedge clk) disable iff (!rst_n) !out_valid[c] || inflight != '0 || up_valid[c]);

    a_deliver_order :
    assert property (@(posedge clk) disable iff (!rst_n) !out_valid[c] || out_tag == head_tag);

    // Return every freed buffer within the bound
    a_credit_return :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= WAIT_W'(RETURN_BOUND));
  end

endmodule

// Tracker request port

module kl_trk_port #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS = 2048,
    parameter NUM_WAYS = 16,
    parameter NUM_CORES = 16,
    parameter WIDTH = 8
) (
    clk,
    rst_n,
    req,
    req_data,
    ready,
    valid,
    trk,
    data,
    grant
);

  `include "kl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [TRK_NUM-1:0] req;
  input wire [TRK_NUM*WIDTH-1:0] req_data;
  input wire ready;
  output reg valid;
  output reg [TRK_W-1:0] trk;
  output reg [WIDTH-1:0] data;
  output wire [TRK_NUM-1:0] grant;

  wire accept = valid & ready;
  wire load = ~valid | ready;

  // Keep the held tracker out of the next choice
  reg [TRK_NUM-1:0] held;
  wire [TRK_NUM-1:0] arb_req = req & ~held;

  // Search from the pointer first, then from zero
  reg [TRK_NUM-1:0] prio_mask;
  wire [TRK_NUM-1:0] masked_req = arb_req & prio_mask;
  wire masked_found;
  wire [TRK_W-1:0] masked_idx;
  wire [TRK_NUM-1:0] masked_onehot;
  wire arb_valid;
  wire [TRK_W-1:0] plain_idx;
  wire [TRK_NUM-1:0] plain_onehot;

  kl_lib_ffs #(
      .N(TRK_NUM)
  ) u_masked_ffs (
      .req(masked_req),
      .found(masked_found),
      .idx(masked_idx),
      .onehot(masked_onehot)
  );

  kl_lib_ffs #(
      .N(TRK_NUM)
  ) u_plain_ffs (
      .req(arb_req),
      .found(arb_valid),
      .idx(plain_idx),
      .onehot(plain_onehot)
  );

  wire [TRK_NUM-1:0] arb_grant = masked_found ? masked_onehot : plain_onehot;
  wire [  TRK_W-1:0] arb_idx = masked_found ? masked_idx : plain_idx;

  // Mark the requests above the first one of a vector
  function [TRK_NUM-1:0] above_first;
    input [TRK_NUM-1:0] vector;
    integer step;
    reg [TRK_NUM-1:0] seen;
    begin
      seen = vector;
      for (step = 1; step < TRK_NUM; step = step * 2) seen = seen | (seen << step);
      above_first = seen << 1;
    end
  endfunction

  // Move the pointer past the granted request. The new mask comes from
  // prefix ORs of the requests, which run beside the search, so the grant
  // does not feed a 64-bit decrement.
  wire [TRK_NUM-1:0] mask_next = masked_found ? above_first(masked_req) : above_first(arb_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_mask <= {TRK_NUM{1'b1}};
    end else if (load && arb_valid) begin
      prio_mask <= mask_next;
    end
  end

  assign grant = accept ? held : {TRK_NUM{1'b0}};

  // Select the payload through the one-hot grant, so that the index bits
  // do not each steer a 64-to-1 mux of the whole payload
  reg [WIDTH-1:0] arb_data;
  integer t;

  always @* begin
    arb_data = {WIDTH{1'b0}};
    for (t = 0; t < TRK_NUM; t = t + 1) begin
      arb_data = arb_data | ({WIDTH{arb_grant[t]}} & req_data[t*WIDTH+:WIDTH]);
    end
  end

  // Hold the chosen request until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      held  <= {TRK_NUM{1'b0}};
      trk   <= {TRK_W{1'b0}};
      data  <= {WIDTH{1'b0}};
    end else if (load) begin
      valid <= arb_valid;
      held  <= arb_grant;
      trk   <= arb_idx;
      data  <= arb_data;
    end
  end

endmodule

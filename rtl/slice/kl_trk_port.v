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

  wire [TRK_NUM-1:0] arb_grant;
  wire [TRK_W-1:0] arb_idx;
  wire arb_valid;

  kl_lib_rr_arb #(
      .N(TRK_NUM)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req),
      .advance(load),
      .grant(arb_grant),
      .grant_idx(arb_idx),
      .grant_valid(arb_valid)
  );

  assign grant = accept ? held : {TRK_NUM{1'b0}};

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
      data  <= req_data[arb_idx*WIDTH+:WIDTH];
    end
  end

endmodule

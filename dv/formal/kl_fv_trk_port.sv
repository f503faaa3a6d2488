// Tracker request port grant properties

module kl_fv_trk_port #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    req,
    valid,
    trk,
    grant
);

  `include "kl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [TRK_NUM-1:0] req;
  input logic valid;
  input logic [TRK_W-1:0] trk;
  input logic [TRK_NUM-1:0] grant;

  logic [TRK_NUM-1:0] asked;

  // Note the trackers that have requested since their last grant. A grant
  // takes the request of its own cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) asked <= '0;
    else asked <= (asked | req) & ~grant;
  end

  // Grant one tracker at a time, only one that has requested since its last
  // grant, and name it on the output
  a_port_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~(asked | req)) == '0);

  a_port_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0);

  a_port_grant_named :
  assert property (@(posedge clk) disable iff (!rst_n) grant == '0 || (valid && grant[trk]));

endmodule

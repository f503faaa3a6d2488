// Fabric credit return

module kl_fab_credit #(
    parameter INIT_CREDITS = 4
) (
    input  wire clk,
    input  wire rst_n,
    input  wire fab_init_done,
    input  wire buf_freed,
    output reg  credit
);

  localparam OWED_W = $clog2(INIT_CREDITS + 1) + 1;
  localparam [OWED_W-1:0] OWED_INIT = INIT_CREDITS;

  reg  [OWED_W-1:0] owed_q;
  wire              send;

  // Send one owed credit per cycle once the slices are initialized
  assign send = fab_init_done && (owed_q != {OWED_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= OWED_INIT;
      credit <= 1'b0;
    end else begin
      owed_q <= owed_q + {{(OWED_W - 1) {1'b0}}, buf_freed} - {{(OWED_W - 1) {1'b0}}, send};
      credit <= send;
    end
  end

endmodule

// Find first set bit

module kl_lib_ffs #(
    parameter N = 8
) (
    input  wire [                        N-1:0] req,
    output wire                                 found,
    output reg  [((N > 1) ? $clog2(N) : 1)-1:0] idx,
    output wire [                        N-1:0] onehot
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  integer i;

  // Isolate the lowest set bit
  assign onehot = req & (~req + 1'b1);
  assign found  = |req;

  // Encode its position
  always @(*) begin
    idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (onehot[i]) begin
        idx = idx | i[IDX_W-1:0];
      end
    end
  end

endmodule

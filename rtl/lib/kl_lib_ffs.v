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
  integer step;
  reg [N-1:0] seen;

  // Isolate the lowest set bit. The bits at and below each position are
  // ORed by a prefix tree, because synthesis builds the usual two's
  // complement form as a ripple chain on wide requests.
  always @(*) begin
    seen = req;
    for (step = 1; step < N; step = step * 2) seen = seen | (seen << step);
  end

  generate
    if (N > 1) begin : g_wide
      assign onehot = req & ~{seen[N-2:0], 1'b0};
    end else begin : g_single
      assign onehot = req;
    end
  endgenerate
  assign found = |req;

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

// Slice hash

module kl_hash #(
    parameter NUM_SLICES = 8
) (
    line,
    slice
);

  `include "kl_msg.vh"

  input wire [MSG_LINE_W-1:0] line;
  output wire [MSG_SLICE_W-1:0] slice;

  localparam SLICE_BITS = $clog2(NUM_SLICES);
  localparam FOLD_W = (SLICE_BITS > 0) ? SLICE_BITS : 1;

  reg [FOLD_W-1:0] fold;

  integer i;

  // Fold every line bit onto its position modulo the slice bits
  always @(*) begin
    fold = {FOLD_W{1'b0}};
    for (i = 0; i < MSG_LINE_W; i = i + 1) begin
      fold[i%FOLD_W] = fold[i%FOLD_W] ^ line[i];
    end
  end

  // Map every line to slice 0 in a one-slice build
  generate
    if (SLICE_BITS > 0) begin : g_fold
      assign slice = {{(MSG_SLICE_W - FOLD_W) {1'b0}}, fold};
    end else begin : g_single
      assign slice = {MSG_SLICE_W{1'b0}};
    end
  endgenerate

endmodule

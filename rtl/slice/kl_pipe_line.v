// Line address rebuild

module kl_pipe_line #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    line_tag,
    line_set,
    line_slice,
    line_addr
);

  `include "kl_params.vh"

  input wire [TAG_W-1:0] line_tag;
  input wire [SET_W-1:0] line_set;
  // verilator lint_off UNUSEDSIGNAL
  // A one-slice build has no slice bits to fold
  input wire [SLICE_W-1:0] line_slice;
  // verilator lint_on UNUSEDSIGNAL
  output reg [LINE_W-1:0] line_addr;

  wire [LINE_W-SLICE_BITS-1:0] upper = {line_tag, line_set};
  reg [SLICE_W-1:0] fold;
  integer i;

  // Fold tag and set into the slice number, as the slice hash does
  always @* begin
    fold = line_slice;
    for (i = 0; i < LINE_W - SLICE_BITS; i = i + 1) begin
      fold[i%SLICE_W] = fold[i%SLICE_W] ^ upper[i];
    end
    line_addr = {LINE_W{1'b0}};
    for (i = 0; i < LINE_W - SLICE_BITS; i = i + 1) begin
      line_addr[i+SLICE_BITS] = upper[i];
    end
    for (i = 0; i < SLICE_BITS; i = i + 1) begin
      line_addr[i] = fold[i];
    end
  end

endmodule

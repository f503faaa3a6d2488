// SECDED encoder

module kl_lib_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  localparam HAM_W = CHECK_W - 1;

  `include "kl_lib_secded_fn.vh"

  wire [HAM_W-1:0] ham;

  genvar j;

  // Form Hamming bits
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_ham
      localparam [DATA_W-1:0] MASK = cover_mask(j);
      assign ham[j] = ^(data & MASK);
    end
  endgenerate

  // Add overall parity on top
  assign check = {^{data, ham}, ham};

endmodule

// SECDED encoder

module kl_lib_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  localparam HAM_W = CHECK_W - 1;

  // Codeword position of a data bit, skipping powers of two
  function integer data_pos;
    input integer bit_idx;
    integer pos;
    integer seen;
    begin
      data_pos = 0;
      seen = 0;
      for (pos = 3; pos < (1 << HAM_W); pos = pos + 1) begin
        if ((pos & (pos - 1)) != 0) begin
          if (seen == bit_idx) begin
            data_pos = pos;
          end
          seen = seen + 1;
        end
      end
    end
  endfunction

  // Data bits covered by one Hamming bit
  function [DATA_W-1:0] cover_mask;
    input integer ham_idx;
    integer i;
    begin
      for (i = 0; i < DATA_W; i = i + 1) begin
        cover_mask[i] = ((data_pos(i) >> ham_idx) & 1) != 0;
      end
    end
  endfunction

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

// SECDED decoder

module kl_lib_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    input  wire [CHECK_W-1:0] check,
    output wire [ DATA_W-1:0] data_fixed,
    output wire [CHECK_W-1:0] check_fixed,
    output wire               err_single,
    output wire               err_double,
    output wire [CHECK_W-1:0] syndrome
);

  localparam HAM_W = CHECK_W - 1;

  `include "kl_lib_secded_fn.vh"

  localparam integer MAX_POS = data_pos(DATA_W - 1);

  wire [HAM_W-1:0] ham_calc;
  wire [HAM_W-1:0] ham_syn;
  wire             parity_odd;
  wire             syn_zero;
  wire             syn_pow2;
  wire             syn_in_range;

  genvar i;
  genvar j;

  // Recompute Hamming bits
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_ham
      localparam [DATA_W-1:0] MASK = cover_mask(j);
      assign ham_calc[j] = ^(data & MASK);
    end
  endgenerate

  assign ham_syn = ham_calc ^ check[HAM_W-1:0];
  assign parity_odd = ^{data, check};
  assign syndrome = {parity_odd, ham_syn};

  // Classify the syndrome
  assign syn_zero = (ham_syn == {HAM_W{1'b0}});
  assign syn_pow2 = ((ham_syn & (ham_syn - 1'b1)) == {HAM_W{1'b0}});
  assign syn_in_range = ({{(32 - HAM_W) {1'b0}}, ham_syn} <= MAX_POS) | syn_pow2;
  assign err_single = parity_odd & syn_in_range;
  assign err_double = (~parity_odd & ~syn_zero) | (parity_odd & ~syn_in_range);

  // Flip the bit the syndrome points at
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : g_fix_data
      localparam integer POS_INT = data_pos(i);
      localparam [HAM_W-1:0] POS = POS_INT[HAM_W-1:0];
      assign data_fixed[i] = data[i] ^ (err_single & (ham_syn == POS));
    end
    for (j = 0; j < HAM_W; j = j + 1) begin : g_fix_check
      localparam [HAM_W-1:0] POS = 1 << j;
      assign check_fixed[j] = check[j] ^ (err_single & (ham_syn == POS));
    end
  endgenerate

  assign check_fixed[HAM_W] = check[HAM_W] ^ (err_single & syn_zero);

endmodule

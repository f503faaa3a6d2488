// Tag check of one way

module kl_pipe_way #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    way_code_p3,
    way_tag_p3,
    way_cmp_state_p3,
    way_cmp_tag_p3,
    way_entry_p3,
    way_match_p3,
    way_used_p3,
    way_single_p3,
    way_double_p3,
    way_syndrome_p3
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire [TE_W-1:0] way_code_p3;
  input wire [TAG_W-1:0] way_tag_p3;
  input wire [ST_W-1:0] way_cmp_state_p3;
  input wire [TAG_W-1:0] way_cmp_tag_p3;
  output wire [TE_DATA_W-1:0] way_entry_p3;
  output wire way_match_p3;
  output wire way_used_p3;
  output wire way_single_p3;
  output wire way_double_p3;
  output wire [TE_ECC_W-1:0] way_syndrome_p3;

  wire [TE_DATA_W-1:0] raw = way_code_p3[TE_DATA_W-1:0];
  wire [ TE_ECC_W-1:0] check = way_code_p3[TE_DATA_W+:TE_ECC_W];
  wire [ TE_ECC_W-1:0] check_fixed;

  // Syndrome check beside the raw compare
  kl_lib_secded_dec #(
      .DATA_W (TE_DATA_W),
      .CHECK_W(TE_ECC_W)
  ) u_dec (
      .data(raw),
      .check(check),
      .data_fixed(way_entry_p3),
      .check_fixed(check_fixed),
      .err_single(way_single_p3),
      .err_double(way_double_p3),
      .syndrome(way_syndrome_p3)
  );

  // Compare on the entry that P2 chose, corrected for a replay and raw otherwise
  assign way_used_p3  = (way_cmp_state_p3 != ST_INVALID) & ~way_double_p3;
  assign way_match_p3 = way_used_p3 & (way_cmp_tag_p3 == way_tag_p3);

  // The check bits are rewritten from the data on every tag write
  wire unused_check = ^check_fixed;

endmodule

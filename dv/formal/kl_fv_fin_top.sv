// Tracker finish write with free state

module kl_fv_fin_top #(
    parameter NUM_SLICES = 1,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4
) (
    clk,
    rst_n,
    check,
    act,
    entry,
    line_tag,
    cls,
    core,
    stash,
    r_err,
    snp_data,
    snp_keep,
    snp_mask,
    st_fail,
    data_bad,
    at_wrote,
    refetch
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire check;
  input wire [ACT_W-1:0] act;
  input wire [TE_DATA_W-1:0] entry;
  input wire [TAG_W-1:0] line_tag;
  input wire [CLS_W-1:0] cls;
  input wire [CORE_W-1:0] core;
  input wire stash;
  input wire r_err;
  input wire snp_data;
  input wire [NUM_CORES-1:0] snp_keep;
  input wire [NUM_CORES-1:0] snp_mask;
  input wire st_fail;
  input wire data_bad;
  input wire at_wrote;
  input wire refetch;

  wire [TE_DATA_W-1:0] fin_entry;

  kl_trk_fin #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fin (
      .*
  );

  kl_fv_fin #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fv_fin (
      .*
  );

  kl_fv_fin_env #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_fv_env (
      .*
  );

  kl_fv_start u_fv_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule

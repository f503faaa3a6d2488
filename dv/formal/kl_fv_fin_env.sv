// Tracker state at its finish write

module kl_fv_fin_env #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    act,
    entry,
    core,
    snp_mask
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic [ACT_W-1:0] act;
  input logic [TE_DATA_W-1:0] entry;
  input logic [CORE_W-1:0] core;
  input logic [NUM_CORES-1:0] snp_mask;

  logic [NUM_CORES-1:0] me;
  logic [NUM_CORES-1:0] old_cv;

  assign me = NUM_CORES'(1) << core;
  assign old_cv = entry[TE_CV_LSB+:NUM_CORES];

  // Start from an entry that keeps the directory rule
  m_entry_ok :
  assume property (@(posedge clk) !entry[TE_EXCL_BIT] || (old_cv & (old_cv - 1'b1)) == '0);

  // Snoop masks as the lookup result gives them
  m_snoop_others :
  assume property (@(posedge clk)
      !(act == ACT_SNP_SHARED || act == ACT_SNP_INV) || snp_mask == (old_cv & ~me));

  m_snoop_holders :
  assume property (@(posedge clk)
      !(act == ACT_DEV_RD || act == ACT_MNT_CLEAN) || snp_mask == '0 || snp_mask == old_cv);

endmodule

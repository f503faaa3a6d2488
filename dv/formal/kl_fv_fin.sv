// Tracker finish write properties

module kl_fv_fin #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    check,
    act,
    entry,
    core,
    r_err,
    snp_keep,
    snp_mask,
    data_bad,
    at_wrote,
    refetch,
    fin_entry
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic check;
  input logic [ACT_W-1:0] act;
  input logic [TE_DATA_W-1:0] entry;
  input logic [CORE_W-1:0] core;
  input logic r_err;
  input logic [NUM_CORES-1:0] snp_keep;
  input logic [NUM_CORES-1:0] snp_mask;
  input logic data_bad;
  input logic at_wrote;
  input logic refetch;
  input logic [TE_DATA_W-1:0] fin_entry;

  logic [NUM_CORES-1:0] me;
  logic [NUM_CORES-1:0] old_cv;
  logic [NUM_CORES-1:0] new_cv;
  logic [NUM_CORES-1:0] still_held;
  logic new_excl;
  logic snoop;
  logic grant;
  logic atomic;

  assign me = NUM_CORES'(1) << core;
  assign old_cv = entry[TE_CV_LSB+:NUM_CORES];
  assign new_cv = fin_entry[TE_CV_LSB+:NUM_CORES];
  assign new_excl = fin_entry[TE_EXCL_BIT];
  assign still_held = (old_cv & ~snp_mask) | (snp_keep & snp_mask);
  assign snoop = act == ACT_SNP_SHARED || act == ACT_SNP_INV;
  assign grant = (act == ACT_FILL && !r_err) || snoop;
  assign atomic = act == ACT_AT_HIT || act == ACT_AT_FILL;

  // Write an exclusive entry with at most one holder
  a_fin_entry_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check || !new_excl || (new_cv & (new_cv - 1'b1)) == '0);

  // Leave no other holder after a fill or an invalidating snoop
  a_fin_e_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check || !(act == ACT_FILL || act == ACT_SNP_INV) || (new_cv & ~me) == '0);

  // Record the requester of every grant that carries good data
  a_fin_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check || !grant || data_bad || refetch || (new_cv & me) != '0);

  // Keep every core that was not snooped or that kept its copy
  a_fin_keep_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check || refetch ||
      !(act == ACT_SNP_SHARED || act == ACT_DEV_RD || act == ACT_MNT_CLEAN) ||
      (still_held & ~me & ~new_cv) == '0);

  // Drop only the core whose write-back is taken
  a_fin_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check || refetch || act != ACT_WB_GO || new_cv == (old_cv & ~me));

  // Invalidate a way that is fetched again, with no holder and no dirty data
  a_fin_refetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check || !refetch ||
      (fin_entry[TE_STATE_LSB+:ST_W] == ST_INVALID && new_cv == '0 &&
       !fin_entry[TE_DIRTY_BIT]));

  // Leave the line of an atomic with no holder
  a_fin_at_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check || !atomic || (new_cv == '0 && !new_excl));

  // Make a filled atomic line dirty exactly when the atomic wrote it
  a_fin_at_fill_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check || refetch || act != ACT_AT_FILL ||
      fin_entry[TE_DIRTY_BIT] == (!r_err && at_wrote));

endmodule

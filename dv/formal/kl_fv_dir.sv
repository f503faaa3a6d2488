// Directory result properties

module kl_fv_dir #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    core_p3,
    pipe_res_valid_p4,
    pipe_res_kind_p4,
    pipe_res_act_p4,
    pipe_res_way_p4,
    pipe_res_entry_p4,
    pipe_res_data_op_p4,
    pipe_res_snp_mask_p4,
    pipe_tag_wr_valid_p4,
    pipe_tag_wr_way_p4,
    pipe_tag_wr_entry_p4
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CORE_W-1:0] core_p3;
  input logic pipe_res_valid_p4;
  input logic [RES_W-1:0] pipe_res_kind_p4;
  input logic [ACT_W-1:0] pipe_res_act_p4;
  input logic [WAY_W-1:0] pipe_res_way_p4;
  input logic [TE_DATA_W-1:0] pipe_res_entry_p4;
  input logic [DDAT_OP_W-1:0] pipe_res_data_op_p4;
  input logic [NUM_CORES-1:0] pipe_res_snp_mask_p4;
  input logic pipe_tag_wr_valid_p4;
  input logic [WAY_W-1:0] pipe_tag_wr_way_p4;
  input logic [TE_DATA_W-1:0] pipe_tag_wr_entry_p4;

  // Keep the requester of the lookup now in P4
  logic [CORE_W-1:0] core_q;

  always_ff @(posedge clk) core_q <= core_p3;

  logic [NUM_CORES-1:0] me;
  logic [NUM_CORES-1:0] old_cv;
  logic [NUM_CORES-1:0] new_cv;
  logic old_excl;
  logic new_excl;
  logic hit;
  logic grant_e;
  logic grant_s;
  logic snoop;
  logic wr_same;

  assign me = NUM_CORES'(1) << core_q;
  assign old_cv = pipe_res_entry_p4[TE_CV_LSB+:NUM_CORES];
  assign new_cv = pipe_tag_wr_entry_p4[TE_CV_LSB+:NUM_CORES];
  assign old_excl = pipe_res_entry_p4[TE_EXCL_BIT];
  assign new_excl = pipe_tag_wr_entry_p4[TE_EXCL_BIT];
  assign hit = pipe_res_valid_p4 && pipe_res_kind_p4 == RES_HIT;
  assign grant_e = hit && ((pipe_res_act_p4 == ACT_DATA && pipe_res_data_op_p4 == DDAT_DATA_E) ||
                           pipe_res_act_p4 == ACT_COMP);
  assign grant_s = hit && pipe_res_act_p4 == ACT_DATA && pipe_res_data_op_p4 == DDAT_DATA_S;
  assign snoop = hit && (pipe_res_act_p4 == ACT_SNP_SHARED || pipe_res_act_p4 == ACT_SNP_INV);
  assign wr_same = pipe_tag_wr_valid_p4 && pipe_tag_wr_way_p4 == pipe_res_way_p4;

  // Write an exclusive entry with at most one holder
  a_dir_entry_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pipe_tag_wr_valid_p4 || !new_excl || (new_cv & (new_cv - 1'b1)) == '0);

  // Grant E or M only to a sole holder, and record it
  a_dir_e_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !grant_e || (wr_same && new_excl && new_cv == me));

  // Grant S only beside other S holders, and add the requester
  a_dir_s_added :
  assert property (@(posedge clk) disable iff (!rst_n)
      !grant_s || (wr_same && !old_excl && !new_excl && new_cv == (old_cv | me) &&
                   (old_cv & ~me) != '0));

  // Snoop every other holder before a grant that needs it
  a_dir_snoop_others :
  assert property (@(posedge clk) disable iff (!rst_n)
      !snoop || (pipe_res_snp_mask_p4 == (old_cv & ~me) && pipe_res_snp_mask_p4 != '0));

  a_dir_snoop_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(snoop && pipe_res_act_p4 == ACT_SNP_SHARED) ||
      (old_excl && pipe_res_data_op_p4 == DDAT_DATA_S));

  // Snoop an exclusive holder on a device read, and every holder on a stash hit
  a_dir_dev_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pipe_res_valid_p4 && pipe_res_act_p4 == ACT_DEV_RD) ||
      pipe_res_snp_mask_p4 == ((pipe_res_kind_p4 == RES_HIT && old_excl) ? old_cv : '0));

  a_dir_stash_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pipe_res_valid_p4 && pipe_res_act_p4 == ACT_STASH_HIT) || pipe_res_snp_mask_p4 == old_cv);

  // Snoop the holders of a line that maintenance takes
  a_dir_mnt_holders :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pipe_res_valid_p4 && pipe_res_kind_p4 == RES_MNT && (pipe_res_act_p4 == ACT_MNT_CLEAN ||
        pipe_res_act_p4 == ACT_MNT_INV || pipe_res_act_p4 == ACT_MNT_FLUSH)) ||
      pipe_res_snp_mask_p4 == old_cv ||
      (pipe_res_act_p4 == ACT_MNT_CLEAN && pipe_res_snp_mask_p4 == '0));

  // Drop only the evicting core, and take a write-back only from the sole holder
  a_dir_evict :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hit && pipe_res_act_p4 == ACT_EVICT) || (wr_same && new_cv == (old_cv & ~me)));

  a_dir_wb_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pipe_res_valid_p4 && pipe_res_act_p4 == ACT_WB_GO) || (old_excl && old_cv == me));

  // Enter a fill as pending with no holder
  a_dir_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pipe_res_valid_p4 && pipe_res_act_p4 == ACT_FILL) ||
      (wr_same && new_cv == '0 && pipe_tag_wr_entry_p4[TE_STATE_LSB+:ST_W] == ST_PENDING));

  // Show that the grants and snoops are reached
  c_dir_grant_e :
  cover property (@(posedge clk) disable iff (!rst_n) grant_e && old_cv != '0);

  c_dir_grant_s :
  cover property (@(posedge clk) disable iff (!rst_n) grant_s);

  c_dir_snoop_inv :
  cover property (@(posedge clk) disable iff (!rst_n)
      snoop && pipe_res_act_p4 == ACT_SNP_INV &&
      (pipe_res_snp_mask_p4 & (pipe_res_snp_mask_p4 - 1'b1)) != '0);

endmodule

// Tracker and snoop engine under test

module kl_trk_tb_dut
  import kl_trk_tb_pkg::*;
(
    input logic clk,
    kl_trk_tb_if tif,

    // Stash ports
    input logic [STQ_HANDLE_W-1:0] stq_adm_handle,
    input logic stq_adm_full,
    input logic [LINE_BYTES-1:0] stq_adm_strb,
    input logic [LINE_BITS-1:0] stq_adm_data,
    output logic slice_stc_valid,
    output logic [STC_W-1:0] slice_stc_flit,
    output logic trk_mrg_valid,
    output logic [SET_W-1:0] trk_mrg_set,
    output logic [WAY_W-1:0] trk_mrg_way,
    output logic [TRK_W-1:0] trk_mrg_trk,
    output logic trk_mrg_full,
    output logic [LINE_BYTES-1:0] trk_mrg_strb,
    output logic [LINE_BITS-1:0] trk_mrg_data,
    input logic dat_mrg_ready,
    input logic dat_mrg_done_valid,
    input logic [TRK_W-1:0] dat_mrg_done_trk,
    output logic [LINE_BYTES-1:0] trk_evb_wr_strb,
    input logic evb_free_err
);

  // Snoop jobs pass between the two units
  logic trk_snp_job_valid;
  logic [TRK_W-1:0] trk_snp_job_trk;
  logic [SNP_OP_W-1:0] trk_snp_job_op;
  logic [LINE_W-1:0] trk_snp_job_line;
  logic [NUM_CORES-1:0] trk_snp_job_mask;
  logic trk_snp_job_backinv;
  logic snp_job_ready;
  logic snp_done_valid;
  logic [TRK_W-1:0] snp_done_trk;
  logic snp_done_data;
  logic [NUM_CORES-1:0] snp_done_keep;
  logic [SET_W-1:0] snp_err_set;
  logic [WAY_W-1:0] snp_err_way;

  wire ursp_is_ack = tif.fab_ursp_flit[URSP_OP_LSB] == URSP_COMP_ACK;
  wire ursp_ack_valid = tif.fab_ursp_valid & ursp_is_ack;
  wire ursp_snp_valid = tif.fab_ursp_valid & ~ursp_is_ack;

  // Data out takes a forwarded line only in a cycle without a buffered one
  assign tif.dout_fwd_take = tif.trk_fwd_valid & tif.fwd_ready &
      ~(tif.trk_dout_valid & tif.dout_trk_ready);

  // The forwarded line depends on the memory inputs of this cycle, so it is
  // recorded at the edge that takes it and checked at the next falling edge
  always @(posedge clk) begin
    tif.fwd_seen <= tif.dout_fwd_take;
    tif.fwd_seen_tag <= tif.trk_fwd_tag;
    tif.fwd_seen_data <= tif.trk_fwd_data;
    tif.fwd_seen_err <= tif.trk_fwd_err;
  end

  kl_trk #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_trk (
      .clk                  (clk),
      .rst_n                (tif.rst_n),
      .cfg_slice_id         (3'd1),
      .cfg_quota            (tif.cfg_quota),
      .trk_free_valid       (tif.trk_free_valid),
      .trk_free_idx         (tif.trk_free_idx),
      .trk_cls_open         (tif.trk_cls_open),
      .ing_alloc_valid      (tif.ing_alloc_valid),
      .ing_alloc_trk        (tif.ing_alloc_trk),
      .ing_alloc_pool       (tif.ing_alloc_pool),
      .ing_alloc_op         (tif.ing_alloc_op),
      .ing_alloc_src        (tif.ing_alloc_src),
      .ing_alloc_line       (tif.ing_alloc_line),
      .ing_alloc_cls        (tif.ing_alloc_cls),
      .ing_alloc_core       (tif.ing_alloc_core),
      .ing_alloc_rid        (tif.ing_alloc_rid),
      .ing_alloc_way        (tif.ing_alloc_way),
      .trk_reent_valid      (tif.trk_reent_valid),
      .trk_reent_trk        (tif.trk_reent_trk),
      .trk_reent_op         (tif.trk_reent_op),
      .trk_reent_src        (tif.trk_reent_src),
      .trk_reent_line       (tif.trk_reent_line),
      .trk_reent_cls        (tif.trk_reent_cls),
      .trk_reent_core       (tif.trk_reent_core),
      .trk_reent_rid        (tif.trk_reent_rid),
      .trk_reent_way        (tif.trk_reent_way),
      .trk_reent_replay     (tif.trk_reent_replay),
      .ing_reent_take       (tif.ing_reent_take),
      .trk_set_block_valid  (tif.trk_set_block_valid),
      .trk_set_block_set    (tif.trk_set_block_set),
      .trk_set_block_trk    (tif.trk_set_block_trk),
      .pipe_cmp_valid_p1    (tif.pipe_cmp_valid_p1),
      .pipe_cmp_line_p1     (tif.pipe_cmp_line_p1),
      .pipe_cmp_trk_p1      (tif.pipe_cmp_trk_p1),
      .trk_cmp_hit_p2       (tif.trk_cmp_hit_p2),
      .trk_cmp_pred_p2      (tif.trk_cmp_pred_p2),
      .trk_own_valid        (tif.trk_own_valid),
      .trk_own_set          (tif.trk_own_set),
      .trk_own_way          (tif.trk_own_way),
      .pipe_res_valid_p4    (tif.pipe_res_valid_p4),
      .pipe_res_trk_p4      (tif.pipe_res_trk_p4),
      .pipe_res_kind_p4     (tif.pipe_res_kind_p4),
      .pipe_res_act_p4      (tif.pipe_res_act_p4),
      .pipe_res_way_p4      (tif.pipe_res_way_p4),
      .pipe_res_entry_p4    (tif.pipe_res_entry_p4),
      .pipe_res_data_op_p4  (tif.pipe_res_data_op_p4),
      .pipe_res_snp_mask_p4 (tif.pipe_res_snp_mask_p4),
      .pipe_res_vic_valid_p4(tif.pipe_res_vic_valid_p4),
      .pipe_res_vic_line_p4 (tif.pipe_res_vic_line_p4),
      .pipe_res_vic_dirty_p4(tif.pipe_res_vic_dirty_p4),
      .pipe_res_vic_evb_p4  (tif.pipe_res_vic_evb_p4),
      .pipe_res_vic_mask_p4 (tif.pipe_res_vic_mask_p4),
      .pipe_res_vic_cls_p4  (tif.pipe_res_vic_cls_p4),
      .pipe_res_pred_p4     (tif.pipe_res_pred_p4),
      .pipe_res_evb_p4      (tif.pipe_res_evb_p4),
      .ursp_ack_valid       (ursp_ack_valid),
      .ursp_flit            (tif.fab_ursp_flit),
      .ursp_core            (tif.fab_ursp_core),
      .fab_udat_valid       (tif.fab_udat_valid),
      .fab_udat_flit        (tif.fab_udat_flit),
      .fab_udat_core        (tif.fab_udat_core),
      .slice_drsp_valid     (tif.slice_drsp_valid),
      .slice_drsp_core      (tif.slice_drsp_core),
      .slice_drsp_flit      (tif.slice_drsp_flit),
      .fab_drsp_ready       (tif.fab_drsp_ready),
      .trk_tag_wr_valid     (tif.trk_tag_wr_valid),
      .trk_tag_wr_set       (tif.trk_tag_wr_set),
      .trk_tag_wr_way       (tif.trk_tag_wr_way),
      .trk_tag_wr_entry     (tif.trk_tag_wr_entry),
      .tag_trk_wr_ready     (tif.tag_trk_wr_ready),
      .trk_dat_rd_valid     (tif.trk_dat_rd_valid),
      .trk_dat_rd_set       (tif.trk_dat_rd_set),
      .trk_dat_rd_way       (tif.trk_dat_rd_way),
      .trk_dat_rd_tag       (tif.trk_dat_rd_tag),
      .dat_trk_rd_ready     (tif.dat_trk_rd_ready),
      .trk_dat_wr_valid     (tif.trk_dat_wr_valid),
      .trk_dat_wr_set       (tif.trk_dat_wr_set),
      .trk_dat_wr_way       (tif.trk_dat_wr_way),
      .trk_dat_wr_trk       (tif.trk_dat_wr_trk),
      .trk_dat_wr_data      (tif.trk_dat_wr_data),
      .dat_trk_wr_ready     (tif.dat_trk_wr_ready),
      .dat_wr_done_valid    (tif.dat_wr_done_valid),
      .dat_wr_done_trk      (tif.dat_wr_done_trk),
      .trk_mrg_valid        (trk_mrg_valid),
      .trk_mrg_set          (trk_mrg_set),
      .trk_mrg_way          (trk_mrg_way),
      .trk_mrg_trk          (trk_mrg_trk),
      .trk_mrg_full         (trk_mrg_full),
      .trk_mrg_strb         (trk_mrg_strb),
      .trk_mrg_data         (trk_mrg_data),
      .dat_mrg_ready        (dat_mrg_ready),
      .dat_mrg_done_valid   (dat_mrg_done_valid),
      .dat_mrg_done_trk     (dat_mrg_done_trk),
      .dat_rsp_valid_d4     (tif.dat_rsp_valid_d4),
      .dat_rsp_tag_d4       (tif.dat_rsp_tag_d4),
      .dat_rsp_ue_d4        (tif.dat_rsp_ue_d4),
      .dat_rsp_ce_d4        (1'b0),
      .trk_d4_line          (tif.trk_d4_line),
      .trk_mnt_active       (),
      .trk_scrub_active     (),
      .trk_dout_valid       (tif.trk_dout_valid),
      .trk_dout_tag         (tif.trk_dout_tag),
      .trk_dout_data        (tif.trk_dout_data),
      .trk_dout_err         (tif.trk_dout_err),
      .dout_trk_ready       (tif.dout_trk_ready),
      .trk_fwd_pre          (),
      .trk_fwd_valid        (tif.trk_fwd_valid),
      .trk_fwd_tag          (tif.trk_fwd_tag),
      .trk_fwd_data         (tif.trk_fwd_data),
      .trk_fwd_err          (tif.trk_fwd_err),
      .dout_fwd_take        (tif.dout_fwd_take),
      .trk_rb_release       (tif.trk_rb_release),
      .trk_snp_job_valid    (trk_snp_job_valid),
      .trk_snp_job_trk      (trk_snp_job_trk),
      .trk_snp_job_op       (trk_snp_job_op),
      .trk_snp_job_line     (trk_snp_job_line),
      .trk_snp_job_mask     (trk_snp_job_mask),
      .trk_snp_job_backinv  (trk_snp_job_backinv),
      .snp_job_ready        (snp_job_ready),
      .snp_done_valid       (snp_done_valid),
      .snp_done_trk         (snp_done_trk),
      .snp_done_data        (snp_done_data),
      .snp_done_keep        (snp_done_keep),
      .trk_ar_valid         (tif.trk_ar_valid),
      .trk_ar_id            (tif.trk_ar_id),
      .trk_ar_line          (tif.trk_ar_line),
      .axim_ar_ready        (tif.axim_ar_ready),
      .axim_r_valid         (tif.axim_r_valid),
      .axim_r_id            (tif.axim_r_id),
      .axim_r_beat          (tif.axim_r_beat),
      .axim_r_data          (tif.axim_r_data),
      .axim_r_err           (tif.axim_r_err),
      .axim_r_resp          (tif.axim_r_resp),
      .trk_evb_alloc_valid  (tif.trk_evb_alloc_valid),
      .trk_evb_alloc_line   (tif.trk_evb_alloc_line),
      .evb_alloc_ready      (tif.evb_alloc_ready),
      .evb_alloc_idx        (tif.evb_alloc_idx),
      .trk_evb_wr_valid     (tif.trk_evb_wr_valid),
      .trk_evb_wr_idx       (tif.trk_evb_wr_idx),
      .trk_evb_wr_data      (tif.trk_evb_wr_data),
      .trk_evb_wr_strb      (trk_evb_wr_strb),
      .evb_trk_wr_ready     (tif.evb_trk_wr_ready),
      .trk_evb_commit_valid (tif.trk_evb_commit_valid),
      .trk_evb_commit_idx   (tif.trk_evb_commit_idx),
      .trk_evb_commit_drop  (tif.trk_evb_commit_drop),
      .evb_free_valid       (tif.evb_free_valid),
      .evb_free_idx         (tif.evb_free_idx),
      .evb_free_err         (evb_free_err),
      .stq_adm_handle       (stq_adm_handle),
      .stq_adm_full         (stq_adm_full),
      .stq_adm_strb         (stq_adm_strb),
      .stq_adm_data         (stq_adm_data),
      .slice_stc_valid      (slice_stc_valid),
      .slice_stc_flit       (slice_stc_flit),
      .trk_occ_dec_valid    (tif.trk_occ_dec_valid),
      .trk_occ_dec_cls      (tif.trk_occ_dec_cls),
      .trk_retire_valid     (tif.trk_retire_valid),
      .trk_retire_idx       (tif.trk_retire_idx),
      .trk_err_valid        (tif.trk_err_valid),
      .trk_err_type         (tif.trk_err_type),
      .trk_err_set          (tif.trk_err_set),
      .trk_err_way          (tif.trk_err_way),
      .trk_err_line         (tif.trk_err_line),
      .trk_err_syn          (tif.trk_err_syn)
  );

  kl_snp #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_snp (
      .clk                (clk),
      .rst_n              (tif.rst_n),
      .cfg_slice_id       (3'd1),
      .trk_snp_job_valid  (trk_snp_job_valid),
      .trk_snp_job_trk    (trk_snp_job_trk),
      .trk_snp_job_op     (trk_snp_job_op),
      .trk_snp_job_line   (trk_snp_job_line),
      .trk_snp_job_mask   (trk_snp_job_mask),
      .trk_snp_job_backinv(trk_snp_job_backinv),
      .snp_job_ready      (snp_job_ready),
      .slice_snp_valid    (tif.slice_snp_valid),
      .slice_snp_core     (tif.slice_snp_core),
      .slice_snp_flit     (tif.slice_snp_flit),
      .fab_snp_ready      (tif.fab_snp_ready),
      .ursp_snp_valid     (ursp_snp_valid),
      .ursp_flit          (tif.fab_ursp_flit),
      .ursp_core          (tif.fab_ursp_core),
      .snp_done_valid     (snp_done_valid),
      .snp_done_trk       (snp_done_trk),
      .snp_done_data      (snp_done_data),
      .snp_done_keep      (snp_done_keep),
      .snp_ev_snoop       (tif.snp_ev_snoop),
      .snp_ev_backinv     (tif.snp_ev_backinv),
      .snp_err_valid      (tif.snp_err_valid),
      .snp_err_type       (tif.snp_err_type),
      .snp_err_set        (snp_err_set),
      .snp_err_way        (snp_err_way),
      .snp_err_line       (tif.snp_err_line),
      .snp_err_syn        (tif.snp_err_syn)
  );

endmodule

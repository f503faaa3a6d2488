// Proof properties bound for simulation

bind kl_lib_fifo kl_fv_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .full     (full),
    .empty    (empty),
    .count    (count)
);

bind kl_lib_rr_arb kl_fv_rr_arb #(
    .N(N)
) u_fv_rr_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_valid(grant_valid)
);

bind kl_fab_req kl_fv_fab_req #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_CORES (NUM_CORES),
    .TAG_W     (REQ_W)
) u_fv_fab_req (
    .clk            (clk),
    .rst_n          (rst_n),
    .fab_init_done  (fab_init_done),
    .core_req_valid (core_req_valid),
    .core_req_flit  (core_req_flit),
    .core_req_credit(core_req_credit),
    .fab_req_valid  (fab_req_valid),
    .fab_req_flit   (fab_req_flit),
    .slice_req_ready(slice_req_ready)
);

bind kl_fab_ursp kl_fv_fab_up #(
    .NUM_SLICES   (NUM_SLICES),
    .NUM_CORES    (NUM_CORES),
    .FLIT_W       (URSP_W),
    .SLICE_LSB    (URSP_SLICE_LSB),
    .TAG_W        (URSP_W),
    .CREDITS      (CREDITS_URSP),
    .DELIVER_BOUND(2 * NUM_CORES)
) u_fv_fab_up (
    .clk          (clk),
    .rst_n        (rst_n),
    .fab_init_done(fab_init_done),
    .core_valid   (core_ursp_valid),
    .core_flit    (core_ursp_flit),
    .core_credit  (core_ursp_credit),
    .fab_valid    (fab_ursp_valid),
    .fab_flit     (fab_ursp_flit),
    .fab_core     (fab_ursp_core),
    .fab_bad_slice(fab_ursp_bad_slice)
);

bind kl_fab_udat kl_fv_fab_up #(
    .NUM_SLICES   (NUM_SLICES),
    .NUM_CORES    (NUM_CORES),
    .FLIT_W       (UDAT_W),
    .SLICE_LSB    (UDAT_SLICE_LSB),
    .TAG_W        (UDAT_W),
    .CREDITS      (CREDITS_UDAT),
    .DELIVER_BOUND(4 * NUM_CORES),
    .DELIVER_MIN  (2),
    .LINE_BEATS   (1),
    .KIND_BIT     (UDAT_KIND_BIT),
    .ALONE_BOUND  (2 * NUM_CORES)
) u_fv_fab_up (
    .clk          (clk),
    .rst_n        (rst_n),
    .fab_init_done(fab_init_done),
    .core_valid   (core_udat_valid),
    .core_flit    (core_udat_flit),
    .core_credit  (core_udat_credit),
    .fab_valid    (fab_udat_valid),
    .fab_flit     (fab_udat_flit),
    .fab_core     (fab_udat_core),
    .fab_bad_slice(fab_udat_bad_slice)
);

bind kl_regs kl_fv_apb #(
    .NUM_SLICES(NUM_SLICES)
) u_fv_apb (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_paddr  (apb_paddr),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr)
);

bind kl_stash kl_fv_stash_map #(
    .NUM_SLICES(NUM_SLICES)
) u_fv_stash_map (
    .clk            (clk),
    .rst_n          (rst_n),
    .stash_awvalid  (stash_awvalid),
    .stash_awready  (stash_awready),
    .stash_awid     (stash_awid),
    .stash_awaddr   (stash_awaddr),
    .stash_awlen    (stash_awlen),
    .stash_awburst  (stash_awburst),
    .stash_bvalid   (stash_bvalid),
    .stash_bready   (stash_bready),
    .stash_bid      (stash_bid),
    .stq_valid      (stq_valid),
    .stq_flit       (stq_flit),
    .slice_stc_valid(slice_stc_valid),
    .slice_stc_flit (slice_stc_flit)
);

// Watch the first line that each of cores 0 to 3 requests after reset
bind kl_llc kl_fv_own #(
    .NUM_CORES(NUM_CORES),
    .PICK_CORE(0)
) u_fv_own_0 (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick           (1'b1),
    .core_req_valid (core_req_valid),
    .core_req_flit  (core_req_flit),
    .core_ursp_valid(core_ursp_valid),
    .core_ursp_flit (core_ursp_flit),
    .core_snp_valid (core_snp_valid),
    .core_snp_flit  (core_snp_flit),
    .core_drsp_valid(core_drsp_valid),
    .core_drsp_flit (core_drsp_flit),
    .core_ddat_valid(core_ddat_valid),
    .core_ddat_flit (core_ddat_flit)
);

bind kl_llc kl_fv_own #(
    .NUM_CORES(NUM_CORES),
    .PICK_CORE(1)
) u_fv_own_1 (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick           (1'b1),
    .core_req_valid (core_req_valid),
    .core_req_flit  (core_req_flit),
    .core_ursp_valid(core_ursp_valid),
    .core_ursp_flit (core_ursp_flit),
    .core_snp_valid (core_snp_valid),
    .core_snp_flit  (core_snp_flit),
    .core_drsp_valid(core_drsp_valid),
    .core_drsp_flit (core_drsp_flit),
    .core_ddat_valid(core_ddat_valid),
    .core_ddat_flit (core_ddat_flit)
);

bind kl_llc kl_fv_own #(
    .NUM_CORES(NUM_CORES),
    .PICK_CORE(2)
) u_fv_own_2 (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick           (1'b1),
    .core_req_valid (core_req_valid),
    .core_req_flit  (core_req_flit),
    .core_ursp_valid(core_ursp_valid),
    .core_ursp_flit (core_ursp_flit),
    .core_snp_valid (core_snp_valid),
    .core_snp_flit  (core_snp_flit),
    .core_drsp_valid(core_drsp_valid),
    .core_drsp_flit (core_drsp_flit),
    .core_ddat_valid(core_ddat_valid),
    .core_ddat_flit (core_ddat_flit)
);

bind kl_llc kl_fv_own #(
    .NUM_CORES(NUM_CORES),
    .PICK_CORE(3)
) u_fv_own_3 (
    .clk            (clk),
    .rst_n          (rst_n),
    .pick           (1'b1),
    .core_req_valid (core_req_valid),
    .core_req_flit  (core_req_flit),
    .core_ursp_valid(core_ursp_valid),
    .core_ursp_flit (core_ursp_flit),
    .core_snp_valid (core_snp_valid),
    .core_snp_flit  (core_snp_flit),
    .core_drsp_valid(core_drsp_valid),
    .core_drsp_flit (core_drsp_flit),
    .core_ddat_valid(core_ddat_valid),
    .core_ddat_flit (core_ddat_flit)
);

bind kl_pipe_res kl_fv_dir #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_dir (
    .clk                 (clk),
    .rst_n               (rst_n),
    .core_p3             (core_p3),
    .pipe_res_valid_p4   (pipe_res_valid_p4),
    .pipe_res_kind_p4    (pipe_res_kind_p4),
    .pipe_res_act_p4     (pipe_res_act_p4),
    .pipe_res_way_p4     (pipe_res_way_p4),
    .pipe_res_entry_p4   (pipe_res_entry_p4),
    .pipe_res_data_op_p4 (pipe_res_data_op_p4),
    .pipe_res_snp_mask_p4(pipe_res_snp_mask_p4),
    .pipe_tag_wr_valid_p4(pipe_tag_wr_valid_p4),
    .pipe_tag_wr_way_p4  (pipe_tag_wr_way_p4),
    .pipe_tag_wr_entry_p4(pipe_tag_wr_entry_p4)
);

// Check the finish entry of every tracker when its tag write is granted
bind kl_trk_flow kl_fv_fin #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_fin (
    .clk      (clk),
    .rst_n    (rst_n),
    .check    (gnt_tag),
    .act      (u_fin.act),
    .entry    (u_fin.entry),
    .core     (u_fin.core),
    .r_err    (u_fin.r_err),
    .snp_keep (u_fin.snp_keep),
    .snp_mask (u_fin.snp_mask),
    .data_bad (u_fin.data_bad),
    .at_wrote (u_fin.at_wrote),
    .refetch  (u_fin.refetch),
    .fin_entry(u_fin.fin_entry)
);

bind kl_evb kl_fv_evb #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_evb (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trk_evb_alloc_valid (trk_evb_alloc_valid),
    .evb_alloc_ready     (evb_alloc_ready),
    .evb_alloc_idx       (evb_alloc_idx),
    .trk_evb_wr_valid    (trk_evb_wr_valid),
    .trk_evb_wr_idx      (trk_evb_wr_idx),
    .evb_trk_wr_ready    (evb_trk_wr_ready),
    .dat_rsp_valid_d4    (dat_rsp_valid_d4),
    .dat_rsp_tag_d4      (dat_rsp_tag_d4),
    .trk_evb_commit_valid(trk_evb_commit_valid),
    .trk_evb_commit_idx  (trk_evb_commit_idx),
    .trk_evb_commit_drop (trk_evb_commit_drop),
    .evb_free_valid      (evb_free_valid),
    .evb_free_idx        (evb_free_idx),
    .evb_aw_valid        (evb_aw_valid),
    .evb_aw_idx          (evb_aw_idx),
    .axim_aw_ready       (axim_aw_ready),
    .axim_b_valid        (axim_b_valid),
    .axim_b_id           (axim_b_id),
    .own                 (),
    .data                (),
    .commit              (),
    .drop                (),
    .sent                (),
    .resp                ()
);

bind kl_trk kl_fv_trk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_trk (
    .clk              (clk),
    .rst_n            (rst_n),
    .trk_free_valid   (trk_free_valid),
    .trk_free_idx     (trk_free_idx),
    .ing_alloc_valid  (ing_alloc_valid),
    .ing_alloc_trk    (ing_alloc_trk),
    .ing_alloc_pool   (ing_alloc_pool),
    .pipe_cmp_valid_p1(pipe_cmp_valid_p1),
    .pipe_cmp_trk_p1  (pipe_cmp_trk_p1),
    .trk_cmp_hit_p2   (trk_cmp_hit_p2),
    .trk_cmp_pred_p2  (trk_cmp_pred_p2),
    .pipe_res_valid_p4(pipe_res_valid_p4),
    .pipe_res_trk_p4  (pipe_res_trk_p4),
    .pipe_res_kind_p4 (pipe_res_kind_p4),
    .res_vic_chain    (u_table.res_vic_chain),
    .vic_gone         (u_table.vic_gone),
    .trk_reent_valid  (trk_reent_valid),
    .trk_reent_trk    (trk_reent_trk),
    .ing_reent_take   (ing_reent_take),
    .trk_retire_valid (trk_retire_valid),
    .trk_retire_idx   (trk_retire_idx),
    .busy             (),
    .wait_pred        ()
);

bind kl_trk_chain kl_fv_pool #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_pool (
    .clk            (clk),
    .rst_n          (rst_n),
    .active         (active),
    .ing_alloc_valid(ing_alloc_valid),
    .ing_alloc_pool (ing_alloc_pool),
    .alloc_bit      (alloc_bit),
    .trk_free_valid (trk_free_valid),
    .trk_free_idx   (trk_free_idx)
);

bind kl_trk_port kl_fv_trk_port #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_port (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .valid(valid),
    .trk  (trk),
    .grant(grant)
);

bind kl_trk_chain kl_fv_chain #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_chain (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_quota            (cfg_quota),
    .active               (active),
    .cls_all              (cls_all),
    .op_all               (op_all),
    .line_all             (line_all),
    .retiring             (retiring),
    .retire_valid         (retire_valid),
    .retire_idx           (retire_idx),
    .ing_alloc_valid      (ing_alloc_valid),
    .ing_alloc_pool       (ing_alloc_pool),
    .ing_alloc_cls        (ing_alloc_cls),
    .alloc_bit            (alloc_bit),
    .trk_free_valid       (trk_free_valid),
    .trk_free_idx         (trk_free_idx),
    .trk_cls_open         (trk_cls_open),
    .pipe_cmp_valid_p1    (pipe_cmp_valid_p1),
    .pipe_cmp_line_p1     (pipe_cmp_line_p1),
    .pipe_cmp_trk_p1      (pipe_cmp_trk_p1),
    .trk_cmp_hit_p2       (trk_cmp_hit_p2),
    .trk_cmp_pred_p2      (trk_cmp_pred_p2),
    .pipe_res_valid_p4    (pipe_res_valid_p4),
    .pipe_res_trk_p4      (pipe_res_trk_p4),
    .pipe_res_kind_p4     (pipe_res_kind_p4),
    .pipe_res_vic_valid_p4(pipe_res_vic_valid_p4),
    .pipe_res_vic_line_p4 (pipe_res_vic_line_p4),
    .res_now              (res_now),
    .res_vic_chain        (res_vic_chain),
    .vic_gone             (vic_gone),
    .rechain              (rechain),
    .rechain_trk          (rechain_trk),
    .trk_reent_valid      (trk_reent_valid),
    .trk_reent_trk        (trk_reent_trk),
    .ing_reent_take       (ing_reent_take)
);

// A ready tracker is passed over only by older ones, each of which can come
// back a few times, so the bound here is far looser than the proved one
bind kl_trk_chain kl_fv_wake #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES),
    .TAKE_BOUND(16),
    .WAKE_BOUND(1024)
) u_fv_wake (
    .clk                (clk),
    .rst_n              (rst_n),
    .alloc_bit          (alloc_bit),
    .retiring           (retiring),
    .reent_ready        (reent_ready),
    .rechain            (rechain),
    .trk_reent_valid    (trk_reent_valid),
    .trk_reent_trk      (trk_reent_trk),
    .ing_reent_take     (ing_reent_take),
    .trk_set_block_valid(trk_set_block_valid)
);

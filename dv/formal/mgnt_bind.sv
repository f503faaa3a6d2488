// Memory-grant arbiter proof bindings

bind kl_trk_mgnt kl_fv_mgnt #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES),
    .CLASSES   (`KL_FV_CLASSES),
    .CHECKS    (`KL_FV_CHECKS),
    .ALLOW_FALL(`KL_FV_ALLOW_FALL)
) u_fv_mgnt (
    .clk          (clk),
    .rst_n        (rst_n),
    .rq_mem       (rq_mem),
    .mem_rd_all   (mem_rd_all),
    .mem_wr_all   (mem_wr_all),
    .cls_all      (cls_all),
    .line_all     (line_all),
    .mbw_allow    (mbw_allow),
    .axim_ar_ready(axim_ar_ready),
    .gnt_mem      (gnt_mem),
    .trk_ar_valid (trk_ar_valid),
    .trk_ar_id    (trk_ar_id),
    .trk_ar_line  (trk_ar_line),
    .mbw_gnt_valid(mbw_gnt_valid),
    .mbw_gnt_cls  (mbw_gnt_cls),
    .mbw_gnt_rd   (mbw_gnt_rd),
    .mbw_gnt_wr   (mbw_gnt_wr),
    .mbw_gnt_trk  (mbw_gnt_trk),
    .mbw_ask_cls  (mbw_ask_cls)
);

bind kl_trk_mgnt kl_fv_mgnt_env #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES),
    .CLASSES   (`KL_FV_CLASSES),
    .LINE_FREE (`KL_FV_LINE_FREE),
    .ALLOW_FALL(`KL_FV_ALLOW_FALL)
) u_fv_env (
    .clk          (clk),
    .rst_n        (rst_n),
    .rq_mem       (rq_mem),
    .mem_rd_all   (mem_rd_all),
    .mem_wr_all   (mem_wr_all),
    .cls_all      (cls_all),
    .line_all     (line_all),
    .mbw_allow    (mbw_allow),
    .gnt_mem      (gnt_mem),
    .mbw_gnt_valid(mbw_gnt_valid),
    .mbw_gnt_cls  (mbw_gnt_cls)
);

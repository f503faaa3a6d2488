// Bandwidth balance proof bindings

bind kl_mbw kl_fv_mbw #(
    .WAIT_CLASSES(`KL_FV_WAIT_CLASSES)
) u_fv_mbw (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_mbw      (cfg_mbw),
    .mbw_gnt_valid(mbw_gnt_valid),
    .mbw_gnt_cls  (mbw_gnt_cls),
    .mbw_gnt_rd   (mbw_gnt_rd),
    .mbw_gnt_wr   (mbw_gnt_wr),
    .mbw_allow    (mbw_allow),
    .bal_q        (bal_q)
);

bind kl_mbw kl_fv_mbw_env u_fv_env (
    .clk          (clk),
    .rst_n        (rst_n),
    .mbw_gnt_valid(mbw_gnt_valid),
    .mbw_gnt_cls  (mbw_gnt_cls),
    .mbw_allow    (mbw_allow)
);

// DAT up proof bindings

bind kl_fab_udat kl_fv_fab_up #(
    .NUM_SLICES   (NUM_SLICES),
    .NUM_CORES    (NUM_CORES),
    .FLIT_W       (UDAT_W),
    .SLICE_LSB    (UDAT_SLICE_LSB),
    .TAG_W        (4),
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

bind kl_fab_udat kl_fv_start u_fv_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind kl_fab_udat kl_fv_core_env #(
    .NUM_CORES(NUM_CORES),
    .CREDITS  (CREDITS_UDAT)
) u_fv_env (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_done(fab_init_done),
    .up_valid (core_udat_valid),
    .credit   (core_udat_credit)
);

bind kl_fab_udat kl_fv_slice_env #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_CORES (NUM_CORES),
    .FLIT_W    (UDAT_W),
    .SLICE_LSB (UDAT_SLICE_LSB)
) u_fv_slice_env (
    .clk       (clk),
    .core_valid(core_udat_valid),
    .core_flit (core_udat_flit)
);

bind kl_fab_udat kl_fv_beat_env #(
    .NUM_CORES(NUM_CORES)
) u_fv_beat_env (
    .clk       (clk),
    .rst_n     (rst_n),
    .core_valid(core_udat_valid),
    .core_flit (core_udat_flit)
);

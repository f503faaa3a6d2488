// RSP up proof bindings

bind kl_fab_ursp kl_fv_fab_up #(
    .NUM_SLICES   (NUM_SLICES),
    .NUM_CORES    (NUM_CORES),
    .FLIT_W       (URSP_W),
    .SLICE_LSB    (URSP_SLICE_LSB),
    .TAG_W        (4),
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

bind kl_fab_ursp kl_fv_start u_fv_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind kl_fab_ursp kl_fv_core_env #(
    .NUM_CORES(NUM_CORES),
    .CREDITS  (CREDITS_URSP)
) u_fv_env (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_done(fab_init_done),
    .up_valid (core_ursp_valid),
    .credit   (core_ursp_credit)
);

bind kl_fab_ursp kl_fv_slice_env #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_CORES (NUM_CORES),
    .FLIT_W    (URSP_W),
    .SLICE_LSB (URSP_SLICE_LSB)
) u_fv_slice_env (
    .clk       (clk),
    .core_valid(core_ursp_valid),
    .core_flit (core_ursp_flit)
);

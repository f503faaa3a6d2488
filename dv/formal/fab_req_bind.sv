// REQ up proof bindings

bind kl_fab_req kl_fv_fab_req #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_CORES (NUM_CORES),
    .TAG_W     (4),
    .HASH_ROUTE(0)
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

bind kl_fab_req kl_fv_start u_fv_start (
    .clk  (clk),
    .rst_n(rst_n)
);

bind kl_fab_req kl_fv_core_env #(
    .NUM_CORES(NUM_CORES),
    .CREDITS  (CREDITS_REQ)
) u_fv_env (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_done(fab_init_done),
    .up_valid (core_req_valid),
    .credit   (core_req_credit)
);

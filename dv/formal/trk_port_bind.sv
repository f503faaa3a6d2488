// Tracker port proof bindings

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

bind kl_trk_port kl_fv_start u_fv_start (
    .clk  (clk),
    .rst_n(rst_n)
);

// Arbiter proof bindings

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

bind kl_lib_rr_arb kl_fv_start u_fv_start (
    .clk  (clk),
    .rst_n(rst_n)
);

// Register proof bindings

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

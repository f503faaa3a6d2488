// Library checker bindings

bind kl_lib_fifo kl_chk_lib_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk_lib_fifo (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);

bind kl_lib_rr_arb kl_chk_lib_rr_arb #(
    .N(N)
) u_chk_lib_rr_arb (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_valid(grant_valid)
);

bind kl_lib_ram_sp kl_chk_lib_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk_lib_ram_sp (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind kl_lib_ram_1r1w kl_chk_lib_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_chk_lib_ram_1r1w (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

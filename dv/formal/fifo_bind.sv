// FIFO proof bindings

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

bind kl_lib_fifo kl_fv_fifo_env u_fv_env (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty)
);

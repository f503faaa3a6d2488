// Stash proof bindings

bind kl_stash kl_fv_stash_line u_fv_stash (
    .clk            (clk),
    .rst_n          (rst_n),
    .stq_valid      (stq_valid),
    .stq_flit       (stq_flit),
    .slice_stc_valid(slice_stc_valid),
    .slice_stc_flit (slice_stc_flit)
);

bind kl_stash kl_fv_stash_env u_fv_env (
    .clk             (clk),
    .rst_n           (rst_n),
    .slice_init_done (slice_init_done),
    .stash_awvalid   (stash_awvalid),
    .stash_awready   (stash_awready),
    .stash_awid      (stash_awid),
    .stash_awaddr    (stash_awaddr),
    .stash_awlen     (stash_awlen),
    .stash_awsize    (stash_awsize),
    .stash_awburst   (stash_awburst),
    .stash_awuser    (stash_awuser),
    .stash_wvalid    (stash_wvalid),
    .stash_wready    (stash_wready),
    .stash_wstrb     (stash_wstrb),
    .stash_arvalid   (stash_arvalid),
    .stq_valid       (stq_valid),
    .stq_flit        (stq_flit),
    .slice_stq_credit(slice_stq_credit),
    .slice_stc_valid (slice_stc_valid),
    .slice_stc_flit  (slice_stc_flit),
    .stash_ddat_valid(stash_ddat_valid)
);

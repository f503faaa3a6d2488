// Directory proof bindings

bind kl_pipe_res kl_fv_dir #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_dir (
    .clk                 (clk),
    .rst_n               (rst_n),
    .core_p3             (core_p3),
    .pipe_res_valid_p4   (pipe_res_valid_p4),
    .pipe_res_kind_p4    (pipe_res_kind_p4),
    .pipe_res_act_p4     (pipe_res_act_p4),
    .pipe_res_way_p4     (pipe_res_way_p4),
    .pipe_res_entry_p4   (pipe_res_entry_p4),
    .pipe_res_data_op_p4 (pipe_res_data_op_p4),
    .pipe_res_snp_mask_p4(pipe_res_snp_mask_p4),
    .pipe_tag_wr_valid_p4(pipe_tag_wr_valid_p4),
    .pipe_tag_wr_way_p4  (pipe_tag_wr_way_p4),
    .pipe_tag_wr_entry_p4(pipe_tag_wr_entry_p4)
);

bind kl_pipe_res kl_fv_dir_env #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_fv_env (
    .clk         (clk),
    .rst_n       (rst_n),
    .hit_entry_p3(hit_entry_p3),
    .entry_p3    (entry_p3)
);

bind kl_fv_pipe_top kl_fv_start u_fv_start (
    .clk  (clk),
    .rst_n(rst_n)
);

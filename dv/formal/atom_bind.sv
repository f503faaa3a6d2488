// Far atomic proof bindings

bind kl_atom kl_fv_atom u_fv_atom (
    .clk                (clk),
    .rst_n              (rst_n),
    .dat_atom_valid     (dat_atom_valid),
    .dat_atom_word      (dat_atom_word),
    .dat_atom_func      (dat_atom_func),
    .dat_atom_size      (dat_atom_size),
    .dat_atom_offset    (dat_atom_offset),
    .dat_atom_field     (dat_atom_field),
    .dat_atom_operand   (dat_atom_operand),
    .dat_atom_compare   (dat_atom_compare),
    .dat_atom_order_flip(dat_atom_order_flip),
    .atom_valid_a2      (atom_valid_a2),
    .atom_word_a2       (atom_word_a2),
    .atom_old_a2        (atom_old_a2),
    .atom_write_a2      (atom_write_a2)
);

bind kl_atom kl_fv_start u_fv_start (
    .clk  (clk),
    .rst_n(rst_n)
);

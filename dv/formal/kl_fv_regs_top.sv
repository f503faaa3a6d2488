// Register block with one slice register file

module kl_fv_regs_top (
    input logic              clk,
    input logic              rst_n,
    input logic              apb_psel,
    input logic              apb_penable,
    input logic              apb_pwrite,
    input logic [      15:0] apb_paddr,
    input logic [      31:0] apb_pwdata,
    input logic [       3:0] apb_pstrb,
    input logic [       2:0] apb_pprot,
    input logic              slice_init_done,
    input logic              mnt_refuse,
    input logic              mnt_busy,
    input logic              mnt_done,
    input logic              mnt_done_event,
    input logic [      15:0] ev_cls,
    input logic [       7:0] ev_flags,
    input logic [16*16-1:0]  occ_count,
    input logic [      11:0] repl_escape_points,
    input logic [      31:0] repl_winners,
    input logic [       1:0] ev_atom,
    input logic              mbw_gnt_valid,
    input logic [       3:0] mbw_gnt_cls,
    input logic              mbw_gnt_rd,
    input logic              mbw_gnt_wr,
    input logic [      15:0] mbw_ask_cls,
    input logic [      15:0] mbw_allow,
    input logic [       8:0] err_valid,
    input logic [      35:0] err_type,
    input logic [      53:0] err_set,
    input logic [      26:0] err_way,
    input logic [     341:0] err_line,
    input logic [      71:0] err_syn
);

  logic        apb_pready;
  logic        regs_req_valid;
  logic        regs_req_write;
  logic [ 7:0] regs_req_addr;
  logic [31:0] regs_req_wdata;
  logic        slice_regs_ack;
  logic [31:0] slice_regs_rdata;
  logic        slice_regs_err;
  logic        slice_err_event;

  kl_regs #(
      .NUM_SLICES(1),
      .NUM_SETS  (64),
      .NUM_WAYS  (8),
      .NUM_CORES (4)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_pready         (apb_pready),
      .apb_prdata         (),
      .apb_pslverr        (),
      .irq                (),
      .cfg_way_mask       (),
      .cfg_quota          (),
      .cfg_stash_class    (),
      .cfg_epoch_log2     (),
      .cfg_scrub_enable   (),
      .cfg_scrub_interval (),
      .cfg_mbw            (),
      .regs_req_valid     (regs_req_valid),
      .regs_req_write     (regs_req_write),
      .regs_req_addr      (regs_req_addr),
      .regs_req_wdata     (regs_req_wdata),
      .slice_regs_ack     (slice_regs_ack),
      .slice_regs_rdata   (slice_regs_rdata),
      .slice_regs_err     (slice_regs_err),
      .slice_init_done    (slice_init_done),
      .slice_err_event    (slice_err_event),
      .regs_mnt_op        (),
      .regs_mnt_scope     (),
      .regs_mnt_set       (),
      .regs_mnt_way       (),
      .regs_mnt_slice     (),
      .regs_mnt_first     (),
      .regs_mnt_last      (),
      .regs_mnt_start     (),
      .regs_mnt_done_clear(),
      .regs_init_done     (),
      .mnt_refuse         (mnt_refuse),
      .mnt_busy           (mnt_busy),
      .mnt_done           (mnt_done),
      .mnt_done_event     (mnt_done_event)
  );

  kl_sregs #(
      .NUM_SLICES(1),
      .NUM_SETS  (64),
      .NUM_WAYS  (8),
      .NUM_CORES (4)
  ) u_sregs (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_req_valid    (regs_req_valid),
      .regs_req_write    (regs_req_write),
      .regs_req_addr     (regs_req_addr),
      .regs_req_wdata    (regs_req_wdata),
      .slice_regs_ack    (slice_regs_ack),
      .slice_regs_rdata  (slice_regs_rdata),
      .slice_regs_err    (slice_regs_err),
      .ev_lookup         (ev_flags[0]),
      .ev_hit            (ev_flags[1]),
      .ev_miss           (ev_flags[2]),
      .ev_fill           (ev_flags[3]),
      .ev_evict          (ev_flags[4]),
      .ev_writeback      (ev_flags[5]),
      .ev_snoop          (ev_flags[6]),
      .ev_backinv        (ev_flags[7]),
      .ev_cls_hit        (ev_cls),
      .ev_cls_miss       (ev_cls),
      .occ_count         (occ_count),
      .repl_escape_points(repl_escape_points),
      .repl_winners      (repl_winners),
      .trk_atom_done     (ev_atom[0]),
      .trk_atom_err      (ev_atom[1]),
      .mbw_gnt_valid     (mbw_gnt_valid),
      .mbw_gnt_cls       (mbw_gnt_cls),
      .mbw_gnt_rd        (mbw_gnt_rd),
      .mbw_gnt_wr        (mbw_gnt_wr),
      .mbw_ask_cls       (mbw_ask_cls),
      .mbw_allow         (mbw_allow),
      .err_valid         (err_valid),
      .err_type          (err_type),
      .err_set           (err_set),
      .err_way           (err_way),
      .err_line          (err_line),
      .err_syn           (err_syn),
      .slice_err_event   (slice_err_event)
  );

  kl_fv_apb_env #(
      .NUM_SLICES(1)
  ) u_env (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pready     (apb_pready),
      .slice_init_done(slice_init_done)
  );

endmodule

// Epoch size range of the register block

module epoch_range (
    input wire clk,
    input wire rst_n,
    input wire apb_psel,
    input wire apb_penable,
    input wire apb_pwrite,
    input wire [15:0] apb_paddr,
    input wire [31:0] apb_pwdata,
    input wire [3:0] apb_pstrb,
    input wire [2:0] apb_pprot,
    input wire slice_regs_ack,
    input wire [31:0] slice_regs_rdata,
    input wire slice_regs_err,
    input wire slice_init_done,
    input wire slice_err_event
);

  wire [4:0] cfg_epoch_log2;
  wire apb_pready;
  reg reset_done = 1'b0;
  reg past_valid = 1'b0;

  kl_regs #(
      .NUM_SLICES(1),
      .NUM_SETS  (64),
      .NUM_WAYS  (8),
      .NUM_CORES (4)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_pready        (apb_pready),
      .apb_prdata        (),
      .apb_pslverr       (),
      .irq               (),
      .cfg_way_mask      (),
      .cfg_quota         (),
      .cfg_stash_class   (),
      .cfg_epoch_log2    (cfg_epoch_log2),
      .cfg_scrub_enable  (),
      .cfg_scrub_interval(),
      .cfg_mbw           (),
      .regs_req_valid    (),
      .regs_req_write    (),
      .regs_req_addr     (),
      .regs_req_wdata    (),
      .slice_regs_ack    (slice_regs_ack),
      .slice_regs_rdata  (slice_regs_rdata),
      .slice_regs_err    (slice_regs_err),
      .slice_init_done   (slice_init_done),
      .slice_err_event   (slice_err_event)
  );

  // Start in reset, then let every input run free
  always @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always @(*) begin
    if (!reset_done) assume (!rst_n);
  end

  // Keep to the APB protocol: a transfer holds its address and data until it ends
  reg prev_rst_n;
  reg prev_psel;
  reg prev_penable;
  reg prev_pready;
  reg prev_pwrite;
  reg [15:0] prev_paddr;
  reg [31:0] prev_pwdata;

  always @(posedge clk) begin
    past_valid <= 1'b1;
    prev_rst_n <= rst_n;
    prev_psel <= apb_psel;
    prev_penable <= apb_penable;
    prev_pready <= apb_pready;
    prev_pwrite <= apb_pwrite;
    prev_paddr <= apb_paddr;
    prev_pwdata <= apb_pwdata;
  end

  always @(*) begin
    if (past_valid && rst_n && prev_rst_n && prev_psel && !(prev_penable && prev_pready)) begin
      assume (apb_psel);
      assume (apb_penable);
      assume (apb_pwrite == prev_pwrite);
      assume (apb_paddr == prev_paddr);
      assume (apb_pwdata == prev_pwdata);
    end
    if (apb_penable) assume (past_valid && prev_psel && prev_rst_n);
  end

  // The slices never see an epoch size outside 10 to 16
  always @(posedge clk) begin
    if (reset_done) assert (cfg_epoch_log2 >= 5'd10 && cfg_epoch_log2 <= 5'd16);
  end

endmodule

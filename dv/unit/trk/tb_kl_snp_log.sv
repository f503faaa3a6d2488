// Snoop engine error log monitor

module kl_snp_log_mon #(
    parameter CORE_W = 4,
    parameter SYN_W  = 8,
    parameter SET_W  = 11,
    parameter WAY_W  = 4,
    parameter LINE_W = 38
) (
    input wire clk,
    input wire rst_n,
    input wire ursp_snp_valid,
    input wire [CORE_W-1:0] ursp_core,
    input wire snp_err_valid,
    input wire [SYN_W-1:0] snp_err_syn,
    input wire [SET_W-1:0] snp_err_set,
    input wire [WAY_W-1:0] snp_err_way,
    input wire [LINE_W-1:0] snp_err_line
);

  // Protocol error kind of a stray SNP_RESP in the error log
  localparam [3:0] KIND_SNP_RESP = 4'd3;

  // The engine registers each response and logs it in the cycle after
  reg [CORE_W-1:0] held_core;
  reg [CORE_W-1:0] last_core;
  reg held_valid = 1'b0;
  reg last_valid = 1'b0;
  int logged = 0;

  always @(posedge clk) begin
    held_valid <= ursp_snp_valid;
    held_core  <= ursp_core;
    last_valid <= held_valid;
    last_core  <= held_core;
  end

  // Compare each logged stray response with the error log format
  always @(posedge clk) begin
    if (rst_n && snp_err_valid) begin
      logged <= logged + 1;
      if (!last_valid) begin
        $error("[snp log] protocol error logged with no response two cycles before");
      end else if (snp_err_syn !== {4'(last_core), KIND_SNP_RESP}) begin
        $error("[snp log] syndrome %02x for a stray SNP_RESP of core %0d, expected %02x",
               snp_err_syn, last_core, {4'(last_core), KIND_SNP_RESP});
      end
      if (snp_err_set !== '0 || snp_err_way !== '0 || snp_err_line !== '0) begin
        $error("[snp log] protocol error with set %0d, way %0d, line %0x, expected all 0",
               snp_err_set, snp_err_way, snp_err_line);
      end
    end
  end

  final $display("[snp log] %0d protocol errors checked", logged);

endmodule

bind kl_snp kl_snp_log_mon #(
    .CORE_W(CORE_W),
    .SYN_W (ERR_SYN_W),
    .SET_W (SET_W),
    .WAY_W (WAY_W),
    .LINE_W(LINE_W)
) u_snp_log_mon (
    .clk(clk),
    .rst_n(rst_n),
    .ursp_snp_valid(ursp_snp_valid),
    .ursp_core(ursp_core),
    .snp_err_valid(snp_err_valid),
    .snp_err_syn(snp_err_syn),
    .snp_err_set(snp_err_set),
    .snp_err_way(snp_err_way),
    .snp_err_line(snp_err_line)
);

// Data array event monitor

module kl_data_event_mon (
    input wire clk,
    input wire rst_n,
    input wire dat_rsp_valid_d4,
    input wire rd_mrg_d4,
    input wire dat_err_valid
);

  int responses = 0;
  int error_events = 0;

  // An error event belongs to the read response or merge read of the same cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (dat_rsp_valid_d4) responses <= responses + 1;
      if (dat_err_valid) error_events <= error_events + 1;
      if (dat_err_valid && !dat_rsp_valid_d4 && !rd_mrg_d4) begin
        $error("[data events] error event without a read response");
      end
    end
  end

  final $display("[data events] %0d responses, %0d error events", responses, error_events);

endmodule

bind kl_data kl_data_event_mon u_data_event_mon (
    .clk(clk),
    .rst_n(rst_n),
    .dat_rsp_valid_d4(dat_rsp_valid_d4),
    .rd_mrg_d4(rd_mrg_d4),
    .dat_err_valid(dat_err_valid)
);

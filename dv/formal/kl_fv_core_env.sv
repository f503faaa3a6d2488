// Core sender on one up channel

module kl_fv_core_env #(
    parameter NUM_CORES = 4,
    parameter CREDITS   = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_done,
    input logic [NUM_CORES-1:0] up_valid,
    input logic [NUM_CORES-1:0] credit
);

  localparam CNT_W = $clog2(2 * CREDITS + 2);

  logic init_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_prev <= 1'b0;
    else init_prev <= init_done;
  end

  // Finish the sweep once and stay finished
  m_init_stays :
  assume property (@(posedge clk) disable iff (!rst_n) !init_prev || init_done);

  // Send only while a credit is held
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [CNT_W-1:0] held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held <= '0;
      else held <= held + CNT_W'(credit[c]) - CNT_W'(up_valid[c]);
    end

    m_send_with_credit :
    assume property (@(posedge clk) !up_valid[c] || (rst_n && held != '0));
  end

endmodule

// DAT up beats in line order

module kl_fv_beat_env #(
    parameter NUM_CORES = 4
) (
    clk,
    rst_n,
    core_valid,
    core_flit
);

  `include "kl_msg.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_CORES-1:0] core_valid;
  input logic [NUM_CORES*UDAT_W-1:0] core_flit;

  localparam TAG_W = MSG_SLICE_W + MSG_TRK_W;

  // Send beat 0 first and beat 1 next, with the same slice and tracker. An
  // AT_DATA flit stands alone between lines.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [UDAT_W-1:0] flit;
    logic              second;
    logic [ TAG_W-1:0] line_tag;

    assign flit = core_flit[c*UDAT_W+:UDAT_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second   <= 1'b0;
        line_tag <= '0;
      end else if (core_valid[c]) begin
        second   <= !flit[UDAT_BEAT_BIT] && (flit[UDAT_KIND_BIT] == UDAT_KIND_LINE);
        line_tag <= flit[UDAT_SLICE_LSB+:TAG_W];
      end
    end

    m_beat_order :
    assume property (@(posedge clk)
        !core_valid[c] || (flit[UDAT_BEAT_BIT] == second && (!second ||
        (flit[UDAT_KIND_BIT] == UDAT_KIND_LINE && flit[UDAT_SLICE_LSB+:TAG_W] == line_tag))));
  end

endmodule

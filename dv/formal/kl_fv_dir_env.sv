// Directory entries read at P3

module kl_fv_dir_env #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    hit_entry_p3,
    entry_p3
);

  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [TE_DATA_W-1:0] hit_entry_p3;
  input logic [NUM_WAYS*TE_DATA_W-1:0] entry_p3;

  logic [NUM_CORES-1:0] hit_cv;

  assign hit_cv = hit_entry_p3[TE_CV_LSB+:NUM_CORES];

  // Read only entries that keep the directory rule
  m_hit_entry_ok :
  assume property (@(posedge clk) !hit_entry_p3[TE_EXCL_BIT] || (hit_cv & (hit_cv - 1'b1)) == '0);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    logic [NUM_CORES-1:0] way_cv;

    assign way_cv = entry_p3[w*TE_DATA_W+TE_CV_LSB+:NUM_CORES];

    m_entry_ok :
    assume property (@(posedge clk)
        !entry_p3[w*TE_DATA_W+TE_EXCL_BIT] || (way_cv & (way_cv - 1'b1)) == '0);
  end

endmodule

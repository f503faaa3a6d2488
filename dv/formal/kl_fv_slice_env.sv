// Up flits that name a slice of the build

module kl_fv_slice_env #(
    parameter NUM_SLICES = 1,
    parameter NUM_CORES  = 4,
    parameter FLIT_W     = 12,
    parameter SLICE_LSB  = 1
) (
    input logic                        clk,
    input logic [       NUM_CORES-1:0] core_valid,
    input logic [NUM_CORES*FLIT_W-1:0] core_flit
);

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    m_slice_in_build :
    assume property (@(posedge clk)
        !core_valid[c] || core_flit[c*FLIT_W+SLICE_LSB+:3] < 3'(NUM_SLICES));
  end

endmodule

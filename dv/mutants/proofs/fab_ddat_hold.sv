// Fabric data-down hold flag never blocks an accept

module fab_ddat_hold_chk #(
    parameter NUM_SLICES = 2,
    parameter NUM_DEST   = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_SLICES-1:0] valid,
    input logic [NUM_SLICES-1:0] beat,
    input logic [  NUM_DEST-1:0] blocked
);

  logic reset_done = 1'b0;
  logic [NUM_SLICES-1:0] beat0_q;

  // Start in reset, then let every input run free within the slice protocol
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  // Follow each beat 0 with beat 1 in the next cycle, and send no lone beat 1,
  // as the data-out unit of every slice does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat0_q <= '0;
    else beat0_q <= valid & ~beat;
  end

  always_comb begin
    if (reset_done && rst_n) begin
      assume ((beat0_q & ~(valid & beat)) == '0);
      assume (((valid & beat) & ~beat0_q) == '0);
    end
  end

  // The hold flag is set only while the granted slice sends beat 1, so it
  // never meets a beat 0 that it would refuse
  always_comb begin
    if (reset_done && rst_n) assert (blocked == '0);
  end

endmodule

bind kl_fab_ddat fab_ddat_hold_chk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_DEST  (NUM_DEST)
) u_proof (
    .clk(clk),
    .rst_n(rst_n),
    .valid(slice_dout_valid),
    .beat({slice_dout_flit[DDAT_W+DDAT_BEAT_BIT], slice_dout_flit[DDAT_BEAT_BIT]}),
    .blocked({
      g_dest[4].hold_q && |(g_dest[4].sending & slice_first),
      g_dest[3].hold_q && |(g_dest[3].sending & slice_first),
      g_dest[2].hold_q && |(g_dest[2].sending & slice_first),
      g_dest[1].hold_q && |(g_dest[1].sending & slice_first),
      g_dest[0].hold_q && |(g_dest[0].sending & slice_first)
    })
);

// RSP up and DAT up path properties of the fabric

module kl_fv_fab_up #(
    parameter NUM_SLICES    = 8,
    parameter NUM_CORES     = 16,
    parameter FLIT_W        = 12,
    parameter SLICE_LSB     = 1,
    parameter TAG_W         = 12,
    parameter CREDITS       = 4,
    parameter DELIVER_BOUND = 32,
    parameter DELIVER_MIN   = 1,
    parameter LINE_BEATS    = 0,
    parameter KIND_BIT      = 1,
    parameter ALONE_BOUND   = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         fab_init_done,
    input logic [        NUM_CORES-1:0] core_valid,
    input logic [ NUM_CORES*FLIT_W-1:0] core_flit,
    input logic [        NUM_CORES-1:0] core_credit,
    input logic [       NUM_SLICES-1:0] fab_valid,
    input logic [NUM_SLICES*FLIT_W-1:0] fab_flit,
    input logic [     NUM_SLICES*4-1:0] fab_core,
    input logic [       NUM_SLICES-1:0] fab_bad_slice
);

  logic [       NUM_CORES-1:0] taken;
  logic [NUM_CORES*FLIT_W-1:0] taken_flit;

  // Gather what each slice takes or drops as an error, by the core it names
  always_comb begin
    taken      = '0;
    taken_flit = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if ((fab_valid[s] || fab_bad_slice[s]) && fab_core[s*4+:4] == 4'(c)) begin
          taken[c] = 1'b1;
          taken_flit[c*FLIT_W+:FLIT_W] = fab_flit[s*FLIT_W+:FLIT_W];
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [FLIT_W-1:0] flit;
    logic [       3:0] core;

    assign flit = fab_flit[s*FLIT_W+:FLIT_W];
    assign core = fab_core[s*4+:4];

    // Deliver to the slice that the flit names, from a core of the build
    a_up_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        !fab_valid[s] || (flit[SLICE_LSB+:3] == 3'(s) && {1'b0, core} < 5'(NUM_CORES)));

    // Flag a flit whose slice ID is out of range, and never deliver it. Only
    // slice 0 flags it, except beat 1 of a line (bit 0 set), which the slice
    // of its beat 0 flags.
    a_up_bad_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        !fab_bad_slice[s] || ((s == 0 || (LINE_BEATS != 0 && flit[0])) && !fab_valid[s] &&
        {1'b0, flit[SLICE_LSB+:3]} >= 4'(NUM_SLICES) && {1'b0, core} < 5'(NUM_CORES)));

    // Hold the slice for beat 1 of a line from the same core, and never for
    // a flit of the other kind (AT_DATA), which stands alone
    if (LINE_BEATS != 0) begin : g_line
      logic       line_open_q;
      logic [3:0] line_core_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line_open_q <= 1'b0;
          line_core_q <= '0;
        end else begin
          line_open_q <= (fab_valid[s] || fab_bad_slice[s]) && !flit[0] && !flit[KIND_BIT];
          line_core_q <= core;
        end
      end

      a_up_line_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          !line_open_q || ((fab_valid[s] || fab_bad_slice[s]) && core == line_core_q && flit[0]));
    end

    // Take one flit of a core per cycle over all slices
    for (genvar t = s + 1; t < NUM_SLICES; t++) begin : g_other
      a_up_one_slice :
      assert property (@(posedge clk) disable iff (!rst_n)
          !((fab_valid[s] || fab_bad_slice[s]) && (fab_valid[t] || fab_bad_slice[t]) &&
          core == fab_core[t*4+:4]));
    end
  end

  kl_fv_credit #(
      .NUM_CORES    (NUM_CORES),
      .FLIT_W       (FLIT_W),
      .TAG_W        (TAG_W),
      .CREDITS      (CREDITS),
      .RETURN_BOUND (2),
      .DELIVER_BOUND(DELIVER_BOUND),
      .DELIVER_MIN  (DELIVER_MIN),
      .ALONE_BIT    ((LINE_BEATS != 0) ? KIND_BIT : -1),
      .ALONE_BOUND  (ALONE_BOUND)
  ) u_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(fab_init_done),
      .up_valid (core_valid),
      .up_flit  (core_flit),
      .credit   (core_credit),
      .out_valid(taken),
      .out_flit (taken_flit)
  );

endmodule

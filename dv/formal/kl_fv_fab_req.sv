// REQ up path properties of the fabric

module kl_fv_fab_req #(
    parameter NUM_SLICES = 8,
    parameter NUM_CORES  = 16,
    parameter TAG_W      = 50
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             fab_init_done,
    input logic [            NUM_CORES-1:0] core_req_valid,
    input logic [         NUM_CORES*50-1:0] core_req_flit,
    input logic [            NUM_CORES-1:0] core_req_credit,
    input logic [NUM_SLICES*NUM_CORES-1:0] fab_req_valid,
    input logic [         NUM_CORES*50-1:0] fab_req_flit,
    input logic [NUM_SLICES*NUM_CORES-1:0] slice_req_ready
);

  `include "kl_msg.vh"

  logic [NUM_CORES-1:0] taken;

  // Note a flit taken by any slice
  always_comb begin
    taken = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      taken = taken | (fab_req_valid[s*NUM_CORES+:NUM_CORES] & slice_req_ready[s*NUM_CORES+:NUM_CORES]);
    end
  end

  // Offer a core's head to one slice at a time
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [NUM_SLICES-1:0] offered;

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      assign offered[s] = fab_req_valid[s*NUM_CORES+c];
    end

    a_req_one_slice :
    assert property (@(posedge clk) disable iff (!rst_n) (offered & (offered - 1'b1)) == '0);
  end

  kl_fv_credit #(
      .NUM_CORES   (NUM_CORES),
      .FLIT_W      (REQ_W),
      .TAG_W       (TAG_W),
      .CREDITS     (CREDITS_REQ),
      .RETURN_BOUND(2)
  ) u_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(fab_init_done),
      .up_valid (core_req_valid),
      .up_flit  (core_req_flit),
      .credit   (core_req_credit),
      .out_valid(taken),
      .out_flit (fab_req_flit)
  );

endmodule
